// Host memory model for the DMA master

class txd_host_burst;
  logic [6:0] id;
  logic [39:0] addr;
  int unsigned beats;
  int unsigned sent;
  bit err;
  longint due;
  line_t data[$];
  logic [63:0] strb[$];
endclass

// One beat seen on the DMA port, for the lookaside agent
typedef struct {
  logic [6:0]  id;
  longint      line;
  bit          write;
  bit          err;
  logic [63:0] strb;
  line_t       data;
} txd_host_beat_t;

class txd_axi_host extends txd_axi_dram;

  // Limits of the DMA master by ID
  int unsigned max_beats = 4;
  int unsigned boundary = 256;
  int unsigned read_limit[int unsigned];
  int unsigned read_beat_limit[int unsigned];
  int unsigned write_limit = 16;
  bit read_ids[int unsigned];
  bit write_ids[int unsigned];
  int unsigned interleave_pct = 30;

  txd_host_burst read_q[int unsigned][$];
  txd_host_burst aw_q[$];
  txd_host_burst b_q[$];
  txd_host_burst b_burst;
  line_t w_data_q[$];
  logic [63:0] w_strb_q[$];
  bit w_last_q[$];
  int unsigned read_outstanding[int unsigned];
  int unsigned beats_outstanding[int unsigned];
  int unsigned writes_outstanding;
  int unsigned r_pick;
  bit r_pick_active;

  // Beats taken by the agent each cycle
  txd_host_beat_t read_beats[$];
  txd_host_beat_t write_beats[$];
  longint unsigned read_beat_count;
  longint unsigned write_beat_count;

  function new(virtual txd_axi_if vif, txd_mem mem);
    super.new(vif, mem);
    read_latency = 100;
    write_latency = 20;
    read_ids[0] = 1'b1;
    read_ids[1] = 1'b1;
    write_ids[2] = 1'b1;
    read_limit[0] = 8;
    read_limit[1] = 128;
    read_beat_limit[0] = 32;
    read_beat_limit[1] = 256;
  endfunction

  virtual function void clear();
    super.clear();
    read_q.delete();
    aw_q.delete();
    b_q.delete();
    b_burst = null;
    w_data_q.delete();
    w_strb_q.delete();
    w_last_q.delete();
    read_outstanding.delete();
    beats_outstanding.delete();
    writes_outstanding = 0;
    r_pick_active = 1'b0;
    read_beats.delete();
    write_beats.delete();
  endfunction

  // Check a burst against the master's rules
  function void check_burst(string what, logic [6:0] id, logic [39:0] addr, logic [7:0] len,
                            logic [2:0] size, logic [1:0] burst);
    longint first = longint'(addr);
    longint last = first + 64 * (longint'(len) + 1) - 1;
    if (size != 3'd6 || burst != 2'd1 || addr[5:0] != 0) begin
      tb_error($sformatf("DMA: %s 0x%0h size %0d burst %0d is not INCR of aligned 64-byte beats", what,
                         addr, size, burst));
    end
    if (int'(len) + 1 > int'(max_beats)) begin
      tb_error($sformatf("DMA: %s 0x%0h of %0d beats, more than %0d", what, addr, len + 1, max_beats));
    end
    if (first / boundary != last / boundary) begin
      tb_error($sformatf("DMA: %s 0x%0h of %0d beats crosses a %0d-byte boundary", what, addr, len + 1,
                         boundary));
    end
  endfunction

  virtual function void sample_read_address();
    txd_host_burst burst;
    int unsigned id;
    if (ar_waiting && !(vif.arvalid && vif.arid == ar_id_prev && vif.araddr == ar_addr_prev)) begin
      tb_error("DMA: AR dropped or changed before ARREADY");
    end
    ar_waiting = vif.arvalid && !vif.arready;
    ar_id_prev = vif.arid;
    ar_addr_prev = vif.araddr;
    if (!(vif.arvalid && vif.arready)) return;
    if ($isunknown({vif.arid, vif.araddr, vif.arlen, vif.arsize, vif.arburst})) begin
      tb_error("DMA: AR fields unknown");
      return;
    end
    id = vif.arid;
    check_burst("read", vif.arid, vif.araddr, vif.arlen, vif.arsize, vif.arburst);
    if (!read_ids.exists(id)) tb_error($sformatf("DMA: read with ID %0d", id));
    burst = new();
    burst.id = vif.arid;
    burst.addr = vif.araddr;
    burst.beats = int'(vif.arlen) + 1;
    burst.due = now + read_latency + (read_jitter > 0 ? $urandom_range(read_jitter) : 0);
    for (int i = 0; i < burst.beats; i++) begin
      longint line = longint'(vif.araddr >> 6) + i;
      bit err = take_error(line, 1'b0) || mem.is_error(line_addr_t'(line));
      burst.data.push_back(mem.read_line(line));
      burst.strb.push_back({63'd0, err});
      if (err) read_errors++;
      if (line_reads.exists(line)) line_reads[line]++;
      else line_reads[line] = 1;
    end
    read_q[id].push_back(burst);
    read_count++;
    if (!read_outstanding.exists(id)) read_outstanding[id] = 0;
    if (!beats_outstanding.exists(id)) beats_outstanding[id] = 0;
    read_outstanding[id]++;
    beats_outstanding[id] += burst.beats;
    if (read_limit.exists(id) && read_outstanding[id] > read_limit[id]) begin
      tb_error($sformatf("DMA: %0d reads of ID %0d outstanding, more than %0d", read_outstanding[id], id,
                         read_limit[id]));
    end
    if (read_beat_limit.exists(id) && beats_outstanding[id] > read_beat_limit[id]) begin
      tb_error($sformatf("DMA: %0d beats of ID %0d outstanding, more than %0d", beats_outstanding[id], id,
                         read_beat_limit[id]));
    end
    last_activity = now;
  endfunction

  // Take write bursts and their data in order
  virtual function void sample_write();
    txd_host_burst burst;
    if (aw_waiting && !(vif.awvalid && vif.awid == aw_id_prev && vif.awaddr == aw_addr_prev)) begin
      tb_error("DMA: AW dropped or changed before AWREADY");
    end
    aw_waiting = vif.awvalid && !vif.awready;
    aw_id_prev = vif.awid;
    aw_addr_prev = vif.awaddr;
    if (w_waiting && !(vif.wvalid && vif.wdata == w_data_prev && vif.wstrb == w_strb_prev)) begin
      tb_error("DMA: W dropped or changed before WREADY");
    end
    w_waiting = vif.wvalid && !vif.wready;
    w_data_prev = vif.wdata;
    w_strb_prev = vif.wstrb;
    if (vif.awvalid && vif.awready) begin
      if ($isunknown({vif.awid, vif.awaddr, vif.awlen, vif.awsize, vif.awburst})) begin
        tb_error("DMA: AW fields unknown");
      end
      check_burst("write", vif.awid, vif.awaddr, vif.awlen, vif.awsize, vif.awburst);
      if (!write_ids.exists(int'(vif.awid))) tb_error($sformatf("DMA: write with ID %0d", vif.awid));
      burst = new();
      burst.id = vif.awid;
      burst.addr = vif.awaddr;
      burst.beats = int'(vif.awlen) + 1;
      aw_q.push_back(burst);
      writes_outstanding++;
      if (writes_outstanding > write_limit) begin
        tb_error($sformatf("DMA: %0d writes outstanding, more than %0d", writes_outstanding, write_limit));
      end
    end
    if (vif.wvalid && vif.wready) begin
      if ($isunknown({vif.wstrb, vif.wlast})) tb_error("DMA: WSTRB or WLAST unknown");
      w_data_q.push_back(vif.wdata);
      w_strb_q.push_back(vif.wstrb);
      w_last_q.push_back(vif.wlast);
    end
    while (aw_q.size() > 0 && w_data_q.size() > 0) begin
      txd_host_beat_t beat;
      bit last;
      burst = aw_q[0];
      beat.id = burst.id;
      beat.line = longint'(burst.addr >> 6) + burst.data.size();
      beat.write = 1'b1;
      beat.strb = w_strb_q.pop_front();
      beat.data = w_data_q.pop_front();
      last = w_last_q.pop_front();
      if (take_error(beat.line, 1'b1)) burst.err = 1'b1;
      beat.err = burst.err;
      burst.data.push_back(beat.data);
      burst.strb.push_back(beat.strb);
      write_beats.push_back(beat);
      write_beat_count++;
      if (last != (burst.data.size() == burst.beats)) begin
        tb_error($sformatf("DMA: WLAST %0d on beat %0d of a %0d-beat write to 0x%0h", last,
                           burst.data.size(), burst.beats, burst.addr));
      end
      if (burst.data.size() == burst.beats) begin
        void'(aw_q.pop_front());
        burst.due = now + write_latency;
        b_q.push_back(burst);
        write_count++;
        if (burst.err) write_errors++;
      end
      last_activity = now;
    end
  endfunction

  // Return read beats in order within an ID, interleaving IDs
  virtual function void drive_read_data();
    int unsigned ready_ids[$];
    txd_host_burst burst;
    if (r_active && vif.rvalid && vif.rready) r_active = 1'b0;
    if (credit < int'(window_cycles) * 2) credit += beats_per_window;
    if (!r_active && credit >= int'(window_cycles) && !chance(r_gap_pct)) begin
      foreach (read_q[id]) begin
        if (read_q[id].size() > 0 && read_q[id][0].due <= now) ready_ids.push_back(id);
      end
      if (ready_ids.size() > 0) begin
        // Stay on the burst in progress unless an interleave is drawn
        if (!(r_pick_active && read_q.exists(r_pick) && read_q[r_pick].size() > 0 &&
              read_q[r_pick][0].due <= now && !chance(interleave_pct))) begin
          r_pick = ready_ids[$urandom_range(ready_ids.size() - 1)];
        end
        burst = read_q[r_pick][0];
        r_cur.id = burst.id;
        r_cur.addr = burst.addr + 40'(64 * burst.sent);
        r_cur.data = burst.data[burst.sent];
        r_cur.err = burst.strb[burst.sent][0];
        burst.sent++;
        r_active = 1'b1;
        credit -= window_cycles;
        vif.rlast <= burst.sent == burst.beats;
        begin
          txd_host_beat_t beat;
          beat.id = burst.id;
          beat.line = longint'(r_cur.addr >> 6);
          beat.write = 1'b0;
          beat.err = r_cur.err;
          beat.strb = '1;
          beat.data = r_cur.data;
          read_beats.push_back(beat);
          read_beat_count++;
        end
        beats_outstanding[r_pick]--;
        if (burst.sent == burst.beats) begin
          void'(read_q[r_pick].pop_front());
          read_outstanding[r_pick]--;
          r_pick_active = 1'b0;
        end else begin
          r_pick_active = 1'b1;
        end
        last_activity = now;
      end
    end
    vif.rvalid <= r_active;
    if (r_active) begin
      vif.rid <= r_cur.id;
      vif.rdata <= r_cur.err ? {16{32'hDEAD_BEEF}} : r_cur.data;
      vif.rresp <= r_cur.err ? 2'b10 : 2'b00;
    end
  endfunction

  // Apply a write when its response is sent
  virtual function void drive_write_response();
    if (b_active && vif.bvalid && vif.bready) begin
      b_active = 1'b0;
      writes_outstanding--;
      last_activity = now;
    end
    if (!b_active && b_q.size() > 0 && b_q[0].due <= now && !chance(b_gap_pct)) begin
      b_burst = b_q.pop_front();
      b_active = 1'b1;
      if (!b_burst.err) begin
        foreach (b_burst.data[i]) begin
          mem.write_line(line_addr_t'(longint'(b_burst.addr >> 6) + i), b_burst.data[i], b_burst.strb[i]);
        end
      end
    end
    vif.bvalid <= b_active;
    if (b_active) begin
      vif.bid <= b_burst.id;
      vif.bresp <= b_burst.err ? 2'b10 : 2'b00;
    end
  endfunction

endclass
