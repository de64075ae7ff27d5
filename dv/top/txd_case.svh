// Case folder reader

class txd_case;

  typedef struct {
    logic [15:0] addr;
    logic [31:0] data;
  } reg_write_t;

  string dir;
  reg_write_t reg_writes[$];
  txd_seg segments[$];
  string expect_re[$];
  longint error_lo[$];
  longint error_hi[$];
  int unsigned mem_lines;

  function new(string dir);
    this.dir = dir;
  endfunction

  function automatic int nibble(byte c);
    if (c >= "0" && c <= "9") return c - "0";
    if (c >= "a" && c <= "f") return c - "a" + 10;
    if (c >= "A" && c <= "F") return c - "A" + 10;
    return -1;
  endfunction

  function int open(string name, bit required = 1'b1);
    int fd = $fopen({dir, "/", name}, "r");
    if (fd == 0 && required) tb_error({"cannot open ", dir, "/", name});
    return fd;
  endfunction

  // Read every file of the folder into the memory and the lists
  function bit load(txd_mem mem);
    int fd;
    string text;
    int count;
    logic [15:0] addr;
    logic [31:0] data;
    longint lo;
    longint hi;

    count = mem.load_file({dir, "/mem.txt"});
    if (count <= 0) begin
      tb_error({"no lines in ", dir, "/mem.txt"});
      return 1'b0;
    end
    mem_lines = count;

    fd = open("regs.txt");
    if (fd == 0) return 1'b0;
    while ($fgets(text, fd)) begin
      if ($sscanf(text, "%h %h", addr, data) == 2) reg_writes.push_back('{addr, data});
    end
    $fclose(fd);

    fd = open("traffic.txt");
    if (fd == 0) return 1'b0;
    while ($fgets(text, fd)) begin
      txd_seg seg = parse_segment(text);
      if (seg != null) segments.push_back(seg);
    end
    $fclose(fd);

    fd = open("expect_re.txt");
    if (fd == 0) return 1'b0;
    while ($fgets(text, fd)) begin
      int flow;
      int group;
      int rule;
      longint offset;
      if ($sscanf(text, "%d %d %d %d", flow, group, rule, offset) == 4) begin
        expect_re.push_back($sformatf("%0d %0d %0d %0d", flow, group, rule, offset));
      end
    end
    $fclose(fd);

    fd = open("errors.txt", 1'b0);
    if (fd != 0) begin
      while ($fgets(text, fd)) begin
        if ($sscanf(text, "%h %h", lo, hi) == 2) begin
          error_lo.push_back(lo);
          error_hi.push_back(hi);
          mem.add_error_range(line_addr_t'(lo), line_addr_t'(hi));
        end
      end
      $fclose(fd);
    end
    tb_note($sformatf("case %s: %0d memory lines, %0d register writes, %0d segments, %0d expected matches, %0d error ranges",
                      dir, mem_lines, reg_writes.size(), segments.size(), expect_re.size(),
                      error_lo.size()));
    return 1'b1;
  endfunction

  // FLOW SVC START END LEN HEXBYTES|- [M]
  function txd_seg parse_segment(string text);
    int unsigned flow;
    int unsigned svc;
    int unsigned flow_start;
    int unsigned flow_end;
    int unsigned length;
    string hex;
    txd_seg seg;
    int last = text.len() - 1;
    int fields = $sscanf(text, "%h %h %h %h %h %s", flow, svc, flow_start, flow_end, length, hex);
    if (fields != 6) return null;
    seg = new(flow, svc, flow_start[0], flow_end[0]);
    seg.from_case = 1'b1;
    while (last > 0 && (text[last] == "\n" || text[last] == " " || text[last] == "\r")) last--;
    seg.malformed = last > 0 && text[last] == "M" && text[last-1] == " ";
    if (hex != "-") begin
      for (int i = 0; i + 1 < hex.len(); i += 2) begin
        seg.payload.push_back(byte'(nibble(hex[i]) * 16 + nibble(hex[i+1])));
      end
    end
    if (seg.length() != length) begin
      tb_error($sformatf("traffic.txt: flow %0d length %0d but %0d bytes", flow, length, seg.length()));
    end
    return seg;
  endfunction

  // Run the reference model alone over the case traffic and compare with the re matches
  function void check_expect_re(txd_mem mem);
    txd_ref_model model = new(mem);
    int unsigned model_count[string];
    int unsigned re_count[string];
    int mismatches = 0;
    foreach (reg_writes[i]) void'(model.reg_write(reg_writes[i].addr, reg_writes[i].data));
    if (!model.commit(1'b0)) begin
      tb_error("reference model refused the case COMMIT");
      return;
    end
    foreach (segments[i]) begin
      ref_event_t events[$];
      ref_verdict_t verdict;
      model.segment(flow_id_t'(segments[i].flow_id), svc_t'(segments[i].svc),
                    segments[i].flow_start, segments[i].flow_end, segments[i].payload,
                    segments[i].malformed, 1'b0, events, verdict);
      foreach (events[j]) begin
        string key = $sformatf("%0d %0d %0d %0d", segments[i].flow_id, events[j].group,
                               events[j].rule, events[j].flow_offset);
        if (model_count.exists(key)) model_count[key]++;
        else model_count[key] = 1;
      end
    end
    foreach (expect_re[i]) begin
      if (re_count.exists(expect_re[i])) re_count[expect_re[i]]++;
      else re_count[expect_re[i]] = 1;
    end
    foreach (model_count[key]) begin
      if (!re_count.exists(key) || re_count[key] != model_count[key]) begin
        if (mismatches++ < 5) tb_error({"reference model match not in expect_re.txt: ", key});
      end
    end
    foreach (re_count[key]) begin
      if (!model_count.exists(key)) begin
        if (mismatches++ < 10) tb_error({"expect_re.txt match missed by the reference model: ", key});
      end
    end
    if (mismatches == 0) begin
      tb_note($sformatf("reference model agrees with expect_re.txt on %0d matches", expect_re.size()));
    end
  endfunction

endclass
