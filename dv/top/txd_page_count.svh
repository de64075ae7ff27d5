// Free pages of the payload buffer

// Kept by the monitors bound to the ingress free-list ports, because no register reads the count
class txd_page_count;
  static bit bound;
  static bit taken[NUM_PAGES];
  static int unsigned free_pages = NUM_PAGES;
  static int unsigned fewest = NUM_PAGES;
  static longint unsigned takes;
  static longint unsigned gives;
  static int unsigned faults;

  static function void reset();
    bound = 1'b1;
    foreach (taken[p]) taken[p] = 1'b0;
    free_pages = NUM_PAGES;
    fewest = NUM_PAGES;
  endfunction

  static function void take(page_t page);
    if (taken[page]) fault($sformatf("page %0d taken from the free list while it is in use", page));
    taken[page] = 1'b1;
    takes++;
    if (free_pages > 0) free_pages--;
    if (free_pages < fewest) fewest = free_pages;
  endfunction

  static function void give(page_t page);
    if (!taken[page]) begin
      fault($sformatf("page %0d returned to the free list while it is free", page));
      return;
    end
    taken[page] = 1'b0;
    gives++;
    free_pages++;
  endfunction

  static function void fault(string text);
    if (faults++ < 8) tb_error({"free list: ", text});
  endfunction

  static function string describe();
    return $sformatf("free pages %0d of %0d, fewest %0d, %0d taken and %0d returned since the start",
                     free_pages, NUM_PAGES, fewest, takes, gives);
  endfunction
endclass
