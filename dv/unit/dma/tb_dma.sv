// DMA unit testbench

module tb_dma;
  import txd_pkg::*;
  import txd_dma_pkg::*;

  localparam int WATCHDOG = 3000000;
  localparam addr_t RING_REGION = 40'h01_0000_0000;
  localparam addr_t PAYLOAD_REGION = 40'h20_0000_0000;
  localparam addr_t BAD_REGION = 40'h30_0000_0000;
  localparam addr_t REFUSED_REGION = 40'h40_0000_0000;
  localparam int REGION_SPAN = 1 << 24;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int TAKEN_BOUND = 2 * PAYLOAD_BURSTS + 8;

  typedef struct {
    sq_entry_t d;
    bit        len_err;
    bit        dma_err;
    int        beats;
    longint    seq;
  } seg_t;

  typedef struct {
    logic [DMA_ID_W-1:0] id;
    line_addr_t          line;
    int                  beats;
    int                  sent;
    longint              due;
  } rd_t;

  typedef struct {
    seg_t   seg;
    longint due;
  } report_t;

  logic clk;
  logic rst_n;
  longint cycle;
  int errors;
  string first_error;

  // DUT ports
  logic open;
  ring_cfg_t cfg;
  logic sq_reset;
  logic stop_clear;
  ring_idx_t sq_head;
  logic sq_stopped;
  logic fetch_busy;
  logic [1:0] desc_taken;
  logic desc_err;
  logic payload_err;
  logic len_err;
  logic [DMA_ID_W-1:0] arid;
  logic [ADDR_W-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arvalid;
  logic arready;
  logic [DMA_ID_W-1:0] rid;
  logic [LINE_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;
  logic tvalid;
  logic tready;
  logic [STREAM_W-1:0] tdata;
  logic [KEEP_W-1:0] tkeep;
  logic tlast;
  logic [IN_TUSER_W-1:0] tuser;
  logic noscan;
  logic seg_new_valid;
  seg_id_t seg_new_id;
  logic tag_wr_valid;
  seg_tag_wr_t tag_wr;

  txd_dma u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_open         (open),
      .i_cfg          (cfg),
      .i_sq_reset     (sq_reset),
      .i_stop_clear   (stop_clear),
      .o_sq_head      (sq_head),
      .o_sq_stopped   (sq_stopped),
      .o_fetch_busy   (fetch_busy),
      .o_desc_taken   (desc_taken),
      .o_desc_err     (desc_err),
      .o_payload_err  (payload_err),
      .o_len_err      (len_err),
      .o_m_dma_arid   (arid),
      .o_m_dma_araddr (araddr),
      .o_m_dma_arlen  (arlen),
      .o_m_dma_arsize (arsize),
      .o_m_dma_arburst(arburst),
      .o_m_dma_arvalid(arvalid),
      .i_m_dma_arready(arready),
      .i_m_dma_rid    (rid),
      .i_m_dma_rdata  (rdata),
      .i_m_dma_rresp  (rresp),
      .i_m_dma_rlast  (rlast),
      .i_m_dma_rvalid (rvalid),
      .o_m_dma_rready (rready),
      .o_s_axis_tvalid(tvalid),
      .i_s_axis_tready(tready),
      .o_s_axis_tdata (tdata),
      .o_s_axis_tkeep (tkeep),
      .o_s_axis_tlast (tlast),
      .o_s_axis_tuser (tuser),
      .o_s_axis_noscan(noscan),
      .i_seg_new_valid(seg_new_valid),
      .i_seg_new_id   (seg_new_id),
      .o_tag_wr_valid (tag_wr_valid),
      .o_tag_wr       (tag_wr)
  );

  // Stimulus controls
  int arready_pct;
  int rvalid_pct;
  int tready_pct;
  int lat_min;
  int lat_max;
  int post_pct;
  int post_max;
  int max_len;
  int zero_pct;
  int len_err_pct;
  int bad_pct;
  int big_pct;
  bit posting;
  bit stall_on;
  longint desc_err_every;

  // Host and model state
  line_t desc_mem[line_addr_t];
  bit desc_err_once[line_addr_t];
  line_addr_t err_lines[$];
  seg_t posted_q[$];
  line_addr_t pay_lines_q[$];
  report_t report_q[$];
  rd_t desc_rd_q[$];
  rd_t pay_rd_q[$];
  seg_t tag_expect;
  int host_tail;
  longint taken_total;
  longint posted_total;
  longint seq_next;
  int cur_beat;
  longint segs_done;
  longint beats_done;
  longint bytes_done;
  longint stops;
  longint desc_err_pulses;
  longint payload_err_pulses;
  longint len_err_pulses;
  longint payload_err_expect;
  longint len_err_expect;
  longint last_pay_ar;
  int pay_bursts_out;
  int desc_bursts_out;
  int pay_beats_out;
  int pay_beats_peak;
  bit r_taken;
  int reset_cycles;
  int r_from;
  bit stopped_seen;
  bit resume_pending;
  longint resume_at;
  longint report_last;

  function automatic void fail(string message);
    if (errors == 0) first_error = message;
    errors++;
    $error("%0d: %s", cycle, message);
  endfunction

  // Host memory contents
  function automatic logic [7:0] pattern(addr_t a);
    return 8'(a * 131 + (a >> 8) * 7 + 13);
  endfunction

  function automatic line_t payload_line(line_addr_t line);
    line_t data;
    for (int i = 0; i < LINE_BYTES; i++) begin
      data[8*i+:8] = pattern({line, LINE_OFFSET_W'(i)});
    end
    return data;
  endfunction

  function automatic bit bad_line(line_addr_t line);
    return (line[LINE_ADDR_W-1:18] == BAD_REGION[ADDR_W-1:24]) && ((line % 7) == 3);
  endfunction

  function automatic bit refused_line(line_addr_t line);
    return line[LINE_ADDR_W-1:18] == REFUSED_REGION[ADDR_W-1:24];
  endfunction

  function automatic ring_idx_t size_mask();
    return ring_mask(cfg.sq_size);
  endfunction

  function automatic int ring_entries();
    return 1 << cfg.sq_size;
  endfunction

  function automatic addr_t desc_addr(int idx);
    return {cfg.sq_base, LINE_OFFSET_W'(0)} + addr_t'(idx * DESC_BYTES);
  endfunction

  // Build and post one descriptor at the host tail
  task automatic post_one();
    seg_t s;
    desc_t d;
    addr_t a;
    line_addr_t line;
    int pick;
    logic [DESC_LEN_W-1:0] len;
    pick = $urandom_range(0, 99);
    if (pick < zero_pct) begin
      len = 0;
    end else if (pick < zero_pct + len_err_pct) begin
      len = DESC_LEN_W'($urandom_range(65536, 200000));
    end else if (pick < zero_pct + len_err_pct + big_pct) begin
      len = DESC_LEN_W'($urandom_range(4000, 65535));
    end else begin
      len = DESC_LEN_W'($urandom_range(1, max_len));
    end
    s.len_err = (len > 65535);
    if (s.len_err) begin
      a = REFUSED_REGION + addr_t'($urandom_range(0, REGION_SPAN - 1));
    end else if ($urandom_range(0, 99) < bad_pct) begin
      a = BAD_REGION + addr_t'($urandom_range(0, REGION_SPAN - 1));
    end else begin
      a = PAYLOAD_REGION + addr_t'($urandom_range(0, REGION_SPAN - 1));
    end
    d = '0;
    d.addr = a;
    d.len = len;
    d.flow_id = flow_id_t'($urandom);
    d.svc = svc_t'($urandom);
    d.flow_start = 1'($urandom_range(0, 1));
    d.flow_end = 1'($urandom_range(0, 1));
    d.cookie = {32'(seq_next), 32'($urandom)};
    d.reserved_lo = 28'($urandom);
    d.reserved_hi = {$urandom, $urandom};
    s.d.cookie = d.cookie;
    s.d.flow_end = d.flow_end;
    s.d.flow_start = d.flow_start;
    s.d.svc = d.svc;
    s.d.flow_id = d.flow_id;
    s.d.len = d.len;
    s.d.addr = d.addr;
    s.seq = seq_next;
    seq_next++;
    s.dma_err = 0;
    s.beats   = 1;
    if (!s.len_err && len != 0) begin
      line_addr_t first;
      line_addr_t last;
      first = a[ADDR_W-1:LINE_OFFSET_W];
      last  = addr_t'(a + addr_t'(len) - 1) >> LINE_OFFSET_W;
      for (line_addr_t l = first; l <= last; l++) begin
        pay_lines_q.push_back(l);
        if (bad_line(l)) s.dma_err = 1;
      end
      s.beats = (int'(len) + LINE_BYTES - 1) / LINE_BYTES;
    end
    if (s.dma_err) payload_err_expect++;
    if (s.len_err) len_err_expect++;

    // Write the descriptor into its half of the ring line
    a = desc_addr(host_tail);
    line = a[ADDR_W-1:LINE_OFFSET_W];
    if (!desc_mem.exists(line)) desc_mem[line] = '0;
    desc_mem[line][a[5]*DESC_W+:DESC_W] = d;
    if (desc_err_every != 0 && (posted_total % desc_err_every) == desc_err_every - 1) begin
      desc_err_once[line] = 1;
    end
    posted_q.push_back(s);
    posted_total++;
    host_tail = (host_tail + 1) & int'(size_mask());
  endtask

  // Free entries as software sees them from SQ_HEAD
  function automatic int ring_free();
    return ring_entries() - 1 - ((host_tail - int'(sq_head)) & int'(size_mask()));
  endfunction

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED: watchdog at cycle %0d (%0d segments)", cycle, segs_done);
      $finish;
    end
  end

  // Expected beat of the segment at the head of the ring order
  task automatic check_beat();
    seg_t s;
    int rem;
    logic [KEEP_W-1:0] keep;
    in_tuser_t user;
    if (posted_q.size() == 0) begin
      fail("stream beat with no descriptor posted");
      return;
    end
    s = posted_q[0];
    rem = s.len_err ? 0 : int'(s.d.len) - cur_beat * LINE_BYTES;
    keep = (rem >= LINE_BYTES) ? '1 : ((KEEP_W'(1) << rem) - 1'b1);
    user = in_tuser_t'(tuser);
    if (tkeep != keep)
      fail($sformatf("segment %0d beat %0d: keep %h, expected %h", s.seq, cur_beat, tkeep, keep));
    if (tlast != (cur_beat == s.beats - 1)) begin
      fail($sformatf("segment %0d beat %0d of %0d: last %0b", s.seq, cur_beat, s.beats, tlast));
    end
    if (user.flow_id != s.d.flow_id || user.svc != s.d.svc || user.flow_start != s.d.flow_start ||
        user.flow_end != s.d.flow_end) begin
      fail($sformatf("segment %0d: TUSER %h does not match its descriptor", s.seq, tuser));
    end
    if (noscan != (tlast && (s.len_err || s.dma_err))) begin
      fail($sformatf(
           "segment %0d beat %0d: no-scan %0b, len_err %0b dma_err %0b",
           s.seq,
           cur_beat,
           noscan,
           s.len_err,
           s.dma_err
           ));
    end
    if (!s.dma_err && !s.len_err) begin
      for (int i = 0; i < KEEP_W; i++) begin
        addr_t a;
        a = s.d.addr + addr_t'(cur_beat * LINE_BYTES + i);
        if (keep[i] && tdata[8*i+:8] != pattern(a)) begin
          fail($sformatf(
               "segment %0d beat %0d byte %0d: %h, expected %h",
               s.seq,
               cur_beat,
               i,
               tdata[8*i+:8],
               pattern(
                   a
               )
               ));
          break;
        end
      end
    end
    beats_done++;
    bytes_done += $countones(tkeep);
    if (cur_beat == s.beats - 1 || tlast) begin
      report_t r;
      r.seg = s;
      r.due = (report_last > cycle ? report_last : cycle) + $urandom_range(1, 3);
      report_last = r.due;
      report_q.push_back(r);
      void'(posted_q.pop_front());
      cur_beat = 0;
      segs_done++;
    end else begin
      cur_beat++;
    end
  endtask

  // Check read requests against the ring and the payload order
  task automatic check_ar();
    rd_t r;
    r.id = arid;
    r.line = araddr[ADDR_W-1:LINE_OFFSET_W];
    r.beats = int'(arlen) + 1;
    r.sent = 0;
    r.due = cycle + $urandom_range(lat_min, lat_max);
    if (araddr[LINE_OFFSET_W-1:0] != 0 || arsize != AXI_SIZE_LINE || arburst != AXI_BURST_INCR) begin
      fail($sformatf("read %h: bad alignment, size or burst", araddr));
    end
    if (r.beats > BURST_BEATS || int'(r.line % BURST_BEATS) + r.beats > BURST_BEATS) begin
      fail($sformatf("read %h of %0d beats crosses a 256-byte block", araddr, r.beats));
    end
    if (arid == DMA_ID_DESC) begin
      addr_t lo;
      addr_t hi;
      lo = desc_addr(0);
      hi = desc_addr(ring_entries());
      if (araddr < {lo[ADDR_W-1:6], 6'd0} || araddr + addr_t'(r.beats * LINE_BYTES) > hi) begin
        fail($sformatf("descriptor read %h of %0d beats outside the ring", araddr, r.beats));
      end
      desc_bursts_out++;
      if (desc_bursts_out > DESC_BURSTS) fail("too many descriptor reads outstanding");
      desc_rd_q.push_back(r);
    end else if (arid == DMA_ID_PAYLOAD) begin
      for (int j = 0; j < r.beats; j++) begin
        line_addr_t want;
        if (refused_line(r.line + line_addr_t'(j))) fail("payload of a refused descriptor read");
        if (pay_lines_q.size() == 0) begin
          fail($sformatf("payload read of line %h not expected", r.line + line_addr_t'(j)));
          break;
        end
        want = pay_lines_q.pop_front();
        if (want != r.line + line_addr_t'(j)) begin
          fail($sformatf("payload read of line %h, expected %h", r.line + line_addr_t'(j), want));
        end
      end
      pay_bursts_out++;
      pay_beats_out += r.beats;
      if (pay_bursts_out > PAYLOAD_BURSTS) fail("too many payload reads outstanding");
      if (pay_beats_out > STAGE_BEATS) fail("too many payload beats outstanding");
      if (pay_beats_out > pay_beats_peak) pay_beats_peak = pay_beats_out;
      last_pay_ar = cycle;
      pay_rd_q.push_back(r);
    end else begin
      fail($sformatf("read with ID %0d", arid));
    end
  endtask

  // Sample the DUT on the clock edge
  always @(posedge clk) begin
    r_taken = 1'b0;
    if (!rst_n) begin
      if (reset_cycles > 0 && (arvalid || tvalid || rready)) fail("DMA active in reset");
      reset_cycles++;
    end else begin
      reset_cycles = 0;
      if (sq_head != ring_idx_t'(taken_total & longint'(size_mask()))) begin
        fail($sformatf("SQ_HEAD %0d, expected %0d", sq_head, taken_total & longint'(size_mask())));
        taken_total = sq_head;
      end
      taken_total += desc_taken;
      if (taken_total - segs_done > TAKEN_BOUND) begin
        fail($sformatf("%0d descriptors taken ahead of the stream", taken_total - segs_done));
      end
      if (!open && arvalid) fail("read request before the input opened");
      if (desc_err) desc_err_pulses++;
      if (payload_err) payload_err_pulses++;
      if (len_err) len_err_pulses++;
      if (arvalid && arready) check_ar();
      if (rvalid && rready) begin
        r_taken = 1'b1;
        if (rlast && rid == DMA_ID_DESC) desc_bursts_out--;
        if (rid == DMA_ID_PAYLOAD) pay_beats_out--;
        if (rlast && rid == DMA_ID_PAYLOAD) pay_bursts_out--;
      end
      if (tvalid && tready) check_beat();
      if (seg_new_valid) begin
        if (!tag_wr_valid || tag_wr.seg_id != seg_new_id) begin
          fail("segment ID not passed to the tag write");
        end else if (tag_wr.tag.cookie != tag_expect.d.cookie ||
                     tag_wr.tag.len_err != tag_expect.len_err ||
                     tag_wr.tag.dma_err != tag_expect.dma_err) begin
          fail($sformatf(
               "segment %0d: tag %h/%0b/%0b, expected %h/%0b/%0b",
               tag_expect.seq,
               tag_wr.tag.cookie,
               tag_wr.tag.len_err,
               tag_wr.tag.dma_err,
               tag_expect.d.cookie,
               tag_expect.len_err,
               tag_expect.dma_err
               ));
        end
      end
      if (sq_stopped && !stopped_seen) begin
        addr_t a;
        line_addr_t stop_line;
        bit found;
        stops++;
        stopped_seen = 1;
        resume_pending = 1;
        resume_at = cycle + $urandom_range(5, 200);
        a = desc_addr(int'(sq_head));
        stop_line = a[ADDR_W-1:LINE_OFFSET_W];
        found = 0;
        foreach (err_lines[i]) if (err_lines[i] == stop_line) found = 1;
        if (!found) begin
          fail($sformatf(
               "ring stopped at entry %0d (line %h), which returned no error (%p)",
               sq_head,
               stop_line,
               err_lines
               ));
        end
        err_lines.delete();
      end
      if (!sq_stopped) stopped_seen = 0;
    end
  end

  // Read responses: due bursts, one ID picked at random, so the IDs interleave
  always @(negedge clk) begin
    bit can_desc;
    bit can_pay;
    rd_t r;
    line_t data;
    logic [1:0] resp;
    arready <= rst_n && ($urandom_range(0, 99) < arready_pct);
    if (!rst_n) begin
      rvalid <= 1'b0;
    end else if (!rvalid || r_taken) begin
      if (r_taken) begin
        if (r_from == 0) begin
          desc_rd_q[0].sent++;
          if (desc_rd_q[0].sent == desc_rd_q[0].beats) void'(desc_rd_q.pop_front());
        end else begin
          pay_rd_q[0].sent++;
          if (pay_rd_q[0].sent == pay_rd_q[0].beats) void'(pay_rd_q.pop_front());
        end
      end
      rvalid <= 1'b0;
      can_desc = desc_rd_q.size() != 0 && desc_rd_q[0].due <= cycle;
      can_pay  = pay_rd_q.size() != 0 && pay_rd_q[0].due <= cycle;
      if ((can_desc || can_pay) && $urandom_range(0, 99) < rvalid_pct) begin
        if (can_desc && (!can_pay || $urandom_range(0, 1) == 0)) begin
          r_from = 0;
          r = desc_rd_q[0];
        end else begin
          r_from = 1;
          r = pay_rd_q[0];
        end
        resp = AXI_RESP_OKAY;
        if (r_from == 0) begin
          line_addr_t l;
          l = r.line + line_addr_t'(r.sent);
          data = desc_mem.exists(l) ? desc_mem[l] : '0;
          if (desc_err_once.exists(l)) begin
            desc_err_once.delete(l);
            err_lines.push_back(l);
            resp = RESP_SLVERR;
            data = {16{32'hDEAD_BEEF}};
          end
        end else begin
          line_addr_t l;
          l = r.line + line_addr_t'(r.sent);
          data = payload_line(l);
          if (bad_line(l)) begin
            resp = RESP_SLVERR;
            data = '0;
          end
        end
        rvalid <= 1'b1;
        rid <= r.id;
        rdata <= data;
        rresp <= resp;
        rlast <= (r.sent == r.beats - 1);
      end
    end
  end

  // Stream sink, ingress segment reports, host posting and restarts
  always @(negedge clk) begin
    tready <= rst_n && !stall_on && ($urandom_range(0, 99) < tready_pct);
    seg_new_valid <= 1'b0;
    stop_clear <= 1'b0;
    if (rst_n && report_q.size() != 0 && report_q[0].due <= cycle) begin
      seg_new_valid <= 1'b1;
      seg_new_id <= seg_id_t'($urandom);
      tag_expect = report_q[0].seg;
      void'(report_q.pop_front());
    end
    if (rst_n && posting && $urandom_range(0, 99) < post_pct) begin
      int n;
      n = $urandom_range(1, post_max);
      for (int i = 0; i < n && ring_free() > 0; i++) post_one();
      cfg.sq_tail <= ring_idx_t'(host_tail);
    end
    if (rst_n && resume_pending && cycle >= resume_at) begin
      stop_clear <= 1'b1;
      resume_pending = 0;
    end
  end

  task automatic run(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // Wait until every posted descriptor has left on the stream
  task automatic drain(string what);
    longint start;
    start   = cycle;
    posting = 0;
    while ((posted_q.size() != 0 || report_q.size() != 0) && cycle - start < 400000) begin
      @(posedge clk);
    end
    if (posted_q.size() != 0) begin
      fail($sformatf(
           "%s: %0d descriptors never left (head %0d, tail %0d, stopped %0b)",
           what,
           posted_q.size(),
           sq_head,
           host_tail,
           sq_stopped
           ));
    end
    repeat (20) @(posedge clk);
    if (fetch_busy) fail($sformatf("%s: fetch still busy after the drain", what));
    if (int'(sq_head) != host_tail) begin
      fail($sformatf("%s: SQ_HEAD %0d after the drain, tail %0d", what, sq_head, host_tail));
    end
    if (pay_lines_q.size() != 0) begin
      fail($sformatf("%s: %0d payload lines never read", what, pay_lines_q.size()));
    end
    $display("[%0d] %s: %0d segments, %0d beats, %0d bytes, %0d stops", cycle, what, segs_done,
             beats_done, bytes_done, stops);
  endtask

  task automatic set_ring(int log_size);
    cfg.sq_base = ring_base_t'(RING_REGION[ADDR_W-1:6]) + ring_base_t'($urandom_range(0, 4095));
    cfg.sq_size = ring_log_t'(log_size);
    cfg.sq_tail = '0;
    host_tail   = 0;
  endtask

  task automatic clear_model();
    posted_q.delete();
    pay_lines_q.delete();
    report_q.delete();
    desc_rd_q.delete();
    pay_rd_q.delete();
    desc_mem.delete();
    desc_err_once.delete();
    err_lines.delete();
    taken_total = 0;
    cur_beat = 0;
    pay_bursts_out = 0;
    desc_bursts_out = 0;
    pay_beats_out = 0;
    pay_beats_peak = 0;
    stopped_seen = 0;
    resume_pending = 0;
    report_last = 0;
  endtask

  // Reset in mid-traffic, then post and open in the first cycle after it
  task automatic reset_phase();
    $display("[%0d] reset during traffic", cycle);
    posting = 1;
    run(3000);
    @(negedge clk);
    rst_n <= 1'b0;
    posting = 0;
    repeat (4) @(negedge clk);
    clear_model();
    payload_err_expect = payload_err_pulses;
    len_err_expect = len_err_pulses;
    set_ring(6);
    for (int i = 0; i < 4; i++) post_one();
    cfg.sq_tail = ring_idx_t'(host_tail);
    rst_n <= 1'b1;
    posting = 1;
    run(5000);
    drain("after reset");
  endtask

  // Descriptor reads and the stream throughput against a 200-cycle memory
  task automatic rate_phase();
    longint bytes0;
    longint cycle0;
    real rate;
    $display("[%0d] payload rate, 200-cycle memory, 64- to 1500-byte segments", cycle);
    lat_min = 200;
    lat_max = 200;
    arready_pct = 100;
    rvalid_pct = 100;
    tready_pct = 100;
    post_pct = 100;
    post_max = 8;
    max_len = 1500;
    zero_pct = 0;
    len_err_pct = 0;
    bad_pct = 0;
    big_pct = 0;
    posting = 1;
    run(5000);
    bytes0 = bytes_done;
    cycle0 = cycle;
    run(20000);
    rate = real'(bytes_done - bytes0) / real'(cycle - cycle0);
    $display("[%0d] payload rate %0.2f bytes per cycle (target 31.25), at most %0d beats in flight",
             cycle, rate, pay_beats_peak);
    if (rate < 31.25) fail($sformatf("payload rate %0.2f bytes per cycle below 31.25", rate));
    drain("rate");
  endtask

  // Hold the stream for long stretches, as when pages run out
  task automatic backpressure_phase();
    $display("[%0d] stream held for long stretches", cycle);
    posting = 1;
    for (int i = 0; i < 6; i++) begin
      run(1500);
      stall_on = 1;
      run(3000);
      if (cycle - last_pay_ar < 1000) fail("payload reads still issued late in a stall");
      stall_on = 0;
    end
    drain("backpressure");
  endtask

  initial begin
    string mode;
    int cycles;
    int ring_log;
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    open = 1'b0;
    sq_reset = 1'b0;
    stop_clear = 1'b0;
    seg_new_valid = 1'b0;
    seg_new_id = '0;
    rvalid = 1'b0;
    arready = 1'b0;
    tready = 1'b0;
    cfg = '0;
    arready_pct = 80;
    rvalid_pct = 85;
    tready_pct = 80;
    lat_min = 20;
    lat_max = 120;
    post_pct = 40;
    post_max = 4;
    max_len = 1500;
    zero_pct = 4;
    len_err_pct = 3;
    bad_pct = 4;
    big_pct = 1;
    desc_err_every = 0;
    posting = 0;
    stall_on = 0;
    seq_next = 0;
    posted_total = 0;
    segs_done = 0;
    beats_done = 0;
    bytes_done = 0;
    stops = 0;
    desc_err_pulses = 0;
    payload_err_pulses = 0;
    len_err_pulses = 0;
    payload_err_expect = 0;
    len_err_expect = 0;
    last_pay_ar = 0;
    reset_cycles = 0;
    clear_model();
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    if (!$value$plusargs("ring=%d", ring_log)) ring_log = 8;
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (mode == "race") begin
      post_pct = 100;
      post_max = 1;
    end
    if (mode == "slow") begin
      arready_pct = 20;
      rvalid_pct = 25;
      lat_min = 100;
      lat_max = 400;
    end
    if (mode == "errors") begin
      desc_err_every = 37;
      bad_pct = 15;
      len_err_pct = 10;
      zero_pct = 10;
    end
    set_ring(ring_log);
    $display("[0] DMA test, mode %s, ring of %0d entries", mode, ring_entries());

    // Post before reset ends, and check that nothing moves until the input opens
    repeat (4) @(negedge clk);
    for (int i = 0; i < 5; i++) post_one();
    cfg.sq_tail = ring_idx_t'(host_tail);
    rst_n = 1'b1;
    #0.1;
    if (rready || arvalid || tvalid) fail("DMA active in the first cycle after reset");
    run(50);
    if (taken_total != 0) fail("descriptors fetched before the input opened");
    open = 1'b1;
    posting = 1;

    if (mode == "rate") begin
      rate_phase();
    end else if (mode == "backpressure") begin
      backpressure_phase();
    end else if (mode == "reset") begin
      reset_phase();
    end else begin
      $display("[%0d] random traffic", cycle);
      run(cycles);
      drain(mode);
    end

    if (payload_err_pulses != payload_err_expect) begin
      fail($sformatf(
           "%0d payload error pulses, expected %0d", payload_err_pulses, payload_err_expect));
    end
    if (len_err_pulses != len_err_expect) begin
      fail($sformatf("%0d length error pulses, expected %0d", len_err_pulses, len_err_expect));
    end
    if (desc_err_pulses != stops) begin
      fail($sformatf("%0d descriptor error pulses, %0d stops", desc_err_pulses, stops));
    end
    if (mode == "errors" && (stops == 0 || payload_err_expect == 0 || len_err_expect == 0)) begin
      fail("an error kind was not exercised");
    end
    if (segs_done == 0) fail("no segment left the DMA");
    $display("[%0d] %0d payload errors, %0d length errors, %0d ring stops", cycle,
             payload_err_pulses, len_err_pulses, stops);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %s (%0d errors)", first_error, errors);
    $finish;
  end

endmodule
