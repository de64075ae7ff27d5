// AXI4 DRAM slave model

class txd_axi_dram;

  typedef struct {
    logic [6:0]   id;
    logic [39:0]  addr;
    longint       due;
    logic [511:0] data;
    bit           err;
  } read_t;

  typedef struct {
    logic [6:0]   id;
    logic [39:0]  addr;
    logic [511:0] data;
    logic [63:0]  strb;
    longint       due;
    bit           err;
  } write_t;

  typedef struct {
    longint lo_line;
    longint hi_line;
    bit     on_read;
    bit     on_write;
    int     remaining;
  } err_range_t;

  virtual txd_axi_if vif;
  txd_mem mem;

  // Timing knobs
  int unsigned read_latency = 200;
  int unsigned read_jitter = 0;
  int unsigned write_latency = 50;
  int unsigned beats_per_window = 1;
  int unsigned window_cycles = 1;
  int unsigned ar_stall_pct = 10;
  int unsigned aw_stall_pct = 10;
  int unsigned w_stall_pct = 10;
  int unsigned r_gap_pct = 5;
  int unsigned b_gap_pct = 5;
  bit reorder = 1'b1;

  err_range_t err_ranges[$];
  read_t reads[$];
  logic [6:0] aw_ids[$];
  logic [39:0] aw_addrs[$];
  logic [511:0] w_datas[$];
  logic [63:0] w_strbs[$];
  write_t writes[$];
  bit read_busy[128];
  bit r_active;
  read_t r_cur;
  bit b_active;
  write_t b_cur;
  int credit;
  longint now;

  // Previous-cycle handshake state for the hold checks
  bit ar_waiting;
  logic [6:0] ar_id_prev;
  logic [39:0] ar_addr_prev;
  bit aw_waiting;
  logic [39:0] aw_addr_prev;
  logic [6:0] aw_id_prev;
  bit w_waiting;
  logic [511:0] w_data_prev;
  logic [63:0] w_strb_prev;

  // Statistics
  longint unsigned read_count;
  longint unsigned write_count;
  longint unsigned read_errors;
  longint unsigned write_errors;
  int unsigned max_outstanding;
  int unsigned line_reads[longint];
  longint ctx_lo_line = -1;
  longint ctx_hi_line = -1;
  longint unsigned fill_reads;
  // Cycles of the first failed write to each 32-byte context, by address >> 5
  longint unsigned write_err_issued[longint];
  longint unsigned write_err_answered[longint];
  longint unsigned last_activity;

  function new(virtual txd_axi_if vif, txd_mem mem);
    this.vif = vif;
    this.mem = mem;
  endfunction

  function void add_error(longint lo_line, longint hi_line, bit on_read, bit on_write,
                          int count = -1);
    err_range_t range;
    range.lo_line = lo_line;
    range.hi_line = hi_line;
    range.on_read = on_read;
    range.on_write = on_write;
    range.remaining = count;
    err_ranges.push_back(range);
  endfunction

  function bit take_error(longint line, bit is_write);
    foreach (err_ranges[i]) begin
      if (line >= err_ranges[i].lo_line && line <= err_ranges[i].hi_line &&
          (is_write ? err_ranges[i].on_write : err_ranges[i].on_read) &&
          err_ranges[i].remaining != 0) begin
        if (err_ranges[i].remaining > 0) err_ranges[i].remaining--;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function int unsigned outstanding();
    return reads.size() + int'(r_active) + writes.size() + int'(b_active) + aw_ids.size();
  endfunction

  virtual function void clear();
    reads.delete();
    aw_ids.delete();
    aw_addrs.delete();
    w_datas.delete();
    w_strbs.delete();
    writes.delete();
    foreach (read_busy[i]) read_busy[i] = 1'b0;
    r_active = 1'b0;
    b_active = 1'b0;
    ar_waiting = 1'b0;
    aw_waiting = 1'b0;
    w_waiting = 1'b0;
    credit = 0;
    fill_reads = 0;
  endfunction

  function bit chance(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  task run();
    clear();
    vif.awready <= 1'b0;
    vif.wready <= 1'b0;
    vif.arready <= 1'b0;
    vif.rvalid <= 1'b0;
    vif.bvalid <= 1'b0;
    vif.rlast <= 1'b1;
    vif.rid <= '0;
    vif.rdata <= '0;
    vif.rresp <= '0;
    vif.bid <= '0;
    vif.bresp <= '0;
    forever begin
      @(posedge vif.clk);
      now++;
      if (!vif.rst_n) begin
        clear();
        vif.awready <= 1'b0;
        vif.wready <= 1'b0;
        vif.arready <= 1'b0;
        vif.rvalid <= 1'b0;
        vif.bvalid <= 1'b0;
        continue;
      end
      // Retire the R transfer first, so an ID may be issued again at the same edge
      if (r_active && vif.rvalid && vif.rready) begin
        read_busy[r_cur.id] = 1'b0;
        r_active = 1'b0;
        last_activity = now;
      end
      sample_read_address();
      sample_write();
      drive_read_data();
      drive_write_response();
      vif.arready <= !chance(ar_stall_pct);
      vif.awready <= !chance(aw_stall_pct);
      vif.wready <= !chance(w_stall_pct);
    end
  endtask

  // Check and take a read request
  virtual function void sample_read_address();
    read_t read;
    longint line;
    if (ar_waiting && !(vif.arvalid && vif.arid == ar_id_prev && vif.araddr == ar_addr_prev)) begin
      tb_error("DRAM: AR dropped or changed before ARREADY");
    end
    ar_waiting = vif.arvalid && !vif.arready;
    ar_id_prev = vif.arid;
    ar_addr_prev = vif.araddr;
    if (!(vif.arvalid && vif.arready)) return;
    if ($isunknown({vif.arid, vif.araddr, vif.arlen, vif.arsize, vif.arburst})) begin
      tb_error("DRAM: AR fields unknown");
      return;
    end
    if (vif.arlen != 0 || vif.arsize != 3'd6 || vif.arburst != 2'd1 || vif.araddr[5:0] != 0) begin
      tb_error($sformatf("DRAM: read 0x%0h len %0d size %0d burst %0d is not one aligned 64-byte beat",
                         vif.araddr, vif.arlen, vif.arsize, vif.arburst));
    end
    if (read_busy[vif.arid]) begin
      tb_error($sformatf("DRAM: read ID %0d reused while outstanding", vif.arid));
    end
    read_busy[vif.arid] = 1'b1;
    line = longint'(vif.araddr >> 6);
    read.id = vif.arid;
    read.addr = vif.araddr;
    read.due = now + read_latency + (read_jitter > 0 ? $urandom_range(read_jitter) : 0);
    read.err = take_error(line, 1'b0) || mem.is_error(line_addr_t'(line));
    read.data = mem.read_line(line);
    reads.push_back(read);
    read_count++;
    if (line < ctx_lo_line || line > ctx_hi_line) fill_reads++;
    if (read.err) read_errors++;
    if (line_reads.exists(line)) line_reads[line]++;
    else line_reads[line] = 1;
    if (reads.size() > max_outstanding) max_outstanding = reads.size();
    last_activity = now;
  endfunction

  // Pair write addresses with write data in order
  virtual function void sample_write();
    write_t write;
    if (aw_waiting && !(vif.awvalid && vif.awid == aw_id_prev && vif.awaddr == aw_addr_prev)) begin
      tb_error("DRAM: AW dropped or changed before AWREADY");
    end
    aw_waiting = vif.awvalid && !vif.awready;
    aw_id_prev = vif.awid;
    aw_addr_prev = vif.awaddr;
    if (w_waiting && !(vif.wvalid && vif.wdata == w_data_prev && vif.wstrb == w_strb_prev)) begin
      tb_error("DRAM: W dropped or changed before WREADY");
    end
    w_waiting = vif.wvalid && !vif.wready;
    w_data_prev = vif.wdata;
    w_strb_prev = vif.wstrb;
    if (vif.awvalid && vif.awready) begin
      if (vif.awlen != 0 || vif.awsize != 3'd6 || vif.awburst != 2'd1 || vif.awaddr[5:0] != 0) begin
        tb_error($sformatf("DRAM: write 0x%0h len %0d size %0d burst %0d is not one aligned 64-byte beat",
                           vif.awaddr, vif.awlen, vif.awsize, vif.awburst));
      end
      aw_ids.push_back(vif.awid);
      aw_addrs.push_back(vif.awaddr);
    end
    if (vif.wvalid && vif.wready) begin
      if (!vif.wlast) tb_error("DRAM: WLAST low on a single-beat write");
      w_datas.push_back(vif.wdata);
      w_strbs.push_back(vif.wstrb);
    end
    while (aw_ids.size() > 0 && w_datas.size() > 0) begin
      write.id = aw_ids.pop_front();
      write.addr = aw_addrs.pop_front();
      write.data = w_datas.pop_front();
      write.strb = w_strbs.pop_front();
      write.due = now + write_latency;
      write.err = take_error(longint'(write.addr >> 6), 1'b1);
      writes.push_back(write);
      write_count++;
      if (write.err) begin
        write_errors++;
        if (!write_err_issued.exists(context_unit(write))) begin
          write_err_issued[context_unit(write)] = tb_cycle;
          tb_note($sformatf("DRAM: write 0x%0h strobes 0x%016h answered with SLVERR", write.addr, write.strb));
        end
      end
      last_activity = now;
    end
  endfunction

  // Return read data, out of order across IDs, at most the programmed bandwidth
  virtual function void drive_read_data();
    int ready_index[$];
    int pick;
    if (credit < int'(window_cycles) * 2) credit += beats_per_window;
    if (!r_active && credit >= int'(window_cycles) && !chance(r_gap_pct)) begin
      foreach (reads[i]) begin
        if (reads[i].due <= now) begin
          ready_index.push_back(i);
          if (!reorder) break;
        end
      end
      if (ready_index.size() > 0) begin
        pick = ready_index[$urandom_range(ready_index.size() - 1)];
        r_cur = reads[pick];
        reads.delete(pick);
        r_active = 1'b1;
        credit -= window_cycles;
      end
    end
    vif.rvalid <= r_active;
    if (r_active) begin
      vif.rid <= r_cur.id;
      vif.rdata <= r_cur.err ? {16{32'hDEAD_BEEF}} : r_cur.data;
      vif.rresp <= r_cur.err ? 2'b10 : 2'b00;
      vif.rlast <= 1'b1;
    end
  endfunction

  // Apply a write when its response is sent, so a read that passes it sees the old line
  virtual function void drive_write_response();
    if (b_active && vif.bvalid && vif.bready) begin
      b_active = 1'b0;
      if (b_cur.err && !write_err_answered.exists(context_unit(b_cur))) begin
        write_err_answered[context_unit(b_cur)] = tb_cycle;
      end
      last_activity = now;
    end
    if (!b_active && writes.size() > 0 && writes[0].due <= now && !chance(b_gap_pct)) begin
      b_cur = writes.pop_front();
      b_active = 1'b1;
      if (!b_cur.err) apply_write(b_cur);
    end
    vif.bvalid <= b_active;
    if (b_active) begin
      vif.bid <= b_cur.id;
      vif.bresp <= b_cur.err ? 2'b10 : 2'b00;
    end
  endfunction

  // A context write enables one half of the line
  function longint context_unit(write_t write);
    return longint'(write.addr >> 5) + ((write.strb[31:0] == 0) ? 1 : 0);
  endfunction

  function void apply_write(write_t write);
    logic [511:0] line_data;
    longint line;
    line = longint'(write.addr >> 6);
    line_data = mem.read_line(line);
    for (int b = 0; b < 64; b++) begin
      if (write.strb[b]) line_data[8*b+:8] = write.data[8*b+:8];
    end
    mem.write_line(line, line_data);
  endfunction

endclass
