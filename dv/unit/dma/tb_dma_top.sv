// Lookaside top-level smoke testbench

module tb_dma_top;
  import txd_pkg::*;
  import txd_regs_pkg::*;
  import txd_dma_pkg::*;
  import txd_ref_pkg::*;
  import txd_tb_pkg::*;

  localparam addr_t SQ_BASE = 40'h08_0000_0000;
  localparam addr_t CQ_BASE = 40'h08_1000_0000;
  localparam addr_t PAYLOAD_BASE = 40'h09_0000_0000;
  localparam addr_t BAD_BASE = 40'h0A_0000_0000;
  localparam int SQ_LOG = 6;
  localparam int CQ_LOG = 5;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  typedef struct {
    logic [DMA_ID_W-1:0] id;
    line_addr_t          line;
    int                  beats;
    int                  sent;
    longint              due;
  } rd_t;

  typedef struct {
    logic [1:0] resp;
    longint     due;
  } wr_resp_t;

  typedef struct {
    line_t                 data;
    logic [LINE_BYTES-1:0] strb;
  } wr_data_t;

  logic clk;
  logic rst_n;
  logic irq;

  txd_axis_if #(
      .DATA_W(512),
      .KEEP_W(64),
      .USER_W(28)
  ) pkt_in (
      .clk  (clk),
      .rst_n(rst_n)
  );

  txd_axis_if #(
      .DATA_W(512),
      .KEEP_W(64),
      .USER_W(64)
  ) pkt_out (
      .clk  (clk),
      .rst_n(rst_n)
  );

  txd_axis_if #(
      .DATA_W(128),
      .KEEP_W(1),
      .USER_W(1)
  ) ev_out (
      .clk  (clk),
      .rst_n(rst_n)
  );

  txd_axi_if dram (
      .clk  (clk),
      .rst_n(rst_n)
  );

  txd_axil_if regs (
      .clk  (clk),
      .rst_n(rst_n)
  );

  txd_sys_if sys (.clk(clk));

  assign rst_n = sys.rst_n;
  assign sys.irq = irq;
  assign pkt_in.ready = 1'b0;
  assign pkt_out.valid = 1'b0;
  assign ev_out.valid = 1'b0;

  initial begin
    clk = 1'b0;
    forever #1.25 clk = ~clk;
  end

  // DMA port
  logic [DMA_ID_W-1:0] awid;
  logic [ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awvalid;
  logic awready;
  logic [LINE_W-1:0] wdata;
  logic [LINE_BYTES-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [DMA_ID_W-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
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

  txd_lookaside_top u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .o_m_axi_awid    (dram.awid),
      .o_m_axi_awaddr  (dram.awaddr),
      .o_m_axi_awlen   (dram.awlen),
      .o_m_axi_awsize  (dram.awsize),
      .o_m_axi_awburst (dram.awburst),
      .o_m_axi_awvalid (dram.awvalid),
      .i_m_axi_awready (dram.awready),
      .o_m_axi_wdata   (dram.wdata),
      .o_m_axi_wstrb   (dram.wstrb),
      .o_m_axi_wlast   (dram.wlast),
      .o_m_axi_wvalid  (dram.wvalid),
      .i_m_axi_wready  (dram.wready),
      .i_m_axi_bid     (dram.bid),
      .i_m_axi_bresp   (dram.bresp),
      .i_m_axi_bvalid  (dram.bvalid),
      .o_m_axi_bready  (dram.bready),
      .o_m_axi_arid    (dram.arid),
      .o_m_axi_araddr  (dram.araddr),
      .o_m_axi_arlen   (dram.arlen),
      .o_m_axi_arsize  (dram.arsize),
      .o_m_axi_arburst (dram.arburst),
      .o_m_axi_arvalid (dram.arvalid),
      .i_m_axi_arready (dram.arready),
      .i_m_axi_rid     (dram.rid),
      .i_m_axi_rdata   (dram.rdata),
      .i_m_axi_rresp   (dram.rresp),
      .i_m_axi_rlast   (dram.rlast),
      .i_m_axi_rvalid  (dram.rvalid),
      .o_m_axi_rready  (dram.rready),
      .o_m_dma_awid    (awid),
      .o_m_dma_awaddr  (awaddr),
      .o_m_dma_awlen   (awlen),
      .o_m_dma_awsize  (awsize),
      .o_m_dma_awburst (awburst),
      .o_m_dma_awvalid (awvalid),
      .i_m_dma_awready (awready),
      .o_m_dma_wdata   (wdata),
      .o_m_dma_wstrb   (wstrb),
      .o_m_dma_wlast   (wlast),
      .o_m_dma_wvalid  (wvalid),
      .i_m_dma_wready  (wready),
      .i_m_dma_bid     (bid),
      .i_m_dma_bresp   (bresp),
      .i_m_dma_bvalid  (bvalid),
      .o_m_dma_bready  (bready),
      .o_m_dma_arid    (arid),
      .o_m_dma_araddr  (araddr),
      .o_m_dma_arlen   (arlen),
      .o_m_dma_arsize  (arsize),
      .o_m_dma_arburst (arburst),
      .o_m_dma_arvalid (arvalid),
      .i_m_dma_arready (arready),
      .i_m_dma_rid     (rid),
      .i_m_dma_rdata   (rdata),
      .i_m_dma_rresp   (rresp),
      .i_m_dma_rlast   (rlast),
      .i_m_dma_rvalid  (rvalid),
      .o_m_dma_rready  (rready),
      .i_s_axil_awaddr (regs.awaddr),
      .i_s_axil_awvalid(regs.awvalid),
      .o_s_axil_awready(regs.awready),
      .i_s_axil_wdata  (regs.wdata),
      .i_s_axil_wstrb  (regs.wstrb),
      .i_s_axil_wvalid (regs.wvalid),
      .o_s_axil_wready (regs.wready),
      .o_s_axil_bresp  (regs.bresp),
      .o_s_axil_bvalid (regs.bvalid),
      .i_s_axil_bready (regs.bready),
      .i_s_axil_araddr (regs.araddr),
      .i_s_axil_arvalid(regs.arvalid),
      .o_s_axil_arready(regs.arready),
      .o_s_axil_rdata  (regs.rdata),
      .o_s_axil_rresp  (regs.rresp),
      .o_s_axil_rvalid (regs.rvalid),
      .i_s_axil_rready (regs.rready),
      .o_irq           (irq)
  );

  // Host memory behind the DMA port
  line_t host[line_addr_t];
  rd_t rd_q[2][$];
  line_addr_t aw_q[$];
  wr_data_t w_q[$];
  wr_resp_t b_q[$];
  longint writes_seen;
  int write_err_every;
  int write_errs;
  record_t lost[addr_t];
  bit r_taken;
  bit b_taken;
  line_addr_t desc_err_line;
  bit desc_err_armed;
  longint cq_full_cycles;
  int r_from;

  function automatic bit bad_line(line_addr_t line);
    return line[LINE_ADDR_W-1:20] == BAD_BASE[ADDR_W-1:26];
  endfunction

  function automatic void host_write_byte(addr_t a, byte value);
    line_addr_t line;
    line = a[ADDR_W-1:LINE_OFFSET_W];
    if (!host.exists(line)) host[line] = '0;
    host[line][8*a[LINE_OFFSET_W-1:0]+:8] = value;
  endfunction

  function automatic line_t host_line(line_addr_t line);
    return host.exists(line) ? host[line] : '0;
  endfunction

  always @(posedge clk) begin
    r_taken = 1'b0;
    b_taken = 1'b0;
    if (rst_n) begin
      if (arvalid && arready) begin
        rd_t r;
        r.id = arid;
        r.line = araddr[ADDR_W-1:LINE_OFFSET_W];
        r.beats = int'(arlen) + 1;
        r.sent = 0;
        r.due = longint'(tb_cycle) + $urandom_range(40, 160);
        if (arid > 1) tb_error($sformatf("DMA read with ID %0d", arid));
        else rd_q[arid].push_back(r);
      end
      if (rvalid && rready) r_taken = 1'b1;
      if (awvalid && awready) begin
        if (awid != DMA_ID_RECORD || awlen != 0 || awaddr[5:0] != 0) begin
          tb_error($sformatf("record write ID %0d len %0d address %h", awid, awlen, awaddr));
        end
        aw_q.push_back(awaddr[ADDR_W-1:LINE_OFFSET_W]);
      end
      if (wvalid && wready) begin
        if (!wlast || (wstrb != {32'h0, 32'hFFFF_FFFF} && wstrb != {32'hFFFF_FFFF, 32'h0})) begin
          tb_error($sformatf("record write strobe %h last %0b", wstrb, wlast));
        end
        w_q.push_back('{wdata, wstrb});
      end

      // Data may come before its address, so pair them in order
      while (aw_q.size() != 0 && w_q.size() != 0) begin
        line_addr_t line;
        wr_data_t w;
        wr_resp_t b;
        line_t data;
        line = aw_q.pop_front();
        w = w_q.pop_front();
        writes_seen++;
        b.resp = AXI_RESP_OKAY;

        // A failed write keeps its record for the check. The entry would keep a
        // record from two passes back, whose phase looks current, so the model
        // marks it with the failed record's phase to keep the checker in step.
        if (write_err_every != 0 && writes_seen % write_err_every == 0) begin
          addr_t   a;
          record_t failed;
          record_t mark;
          a = {line, LINE_OFFSET_W'(0)} + (w.strb[LINE_BYTES-1] ? addr_t'(RECORD_BYTES) : '0);
          failed = w.strb[LINE_BYTES-1] ? w.data[LINE_W-1:RECORD_W] : w.data[RECORD_W-1:0];
          lost[a] = failed;
          mark = '0;
          mark.phase = failed.phase;
          data = host_line(line);
          data[a[5]*RECORD_W+:RECORD_W] = mark;
          host[line] = data;
          b.resp = RESP_SLVERR;
          write_errs++;
        end else begin
          data = host_line(line);
          for (int i = 0; i < LINE_BYTES; i++) if (w.strb[i]) data[8*i+:8] = w.data[8*i+:8];
          host[line] = data;
        end
        b.due = longint'(tb_cycle) + $urandom_range(10, 60);
        b_q.push_back(b);
      end
      if (bvalid && bready) b_taken = 1'b1;
      if (u_dut.u_egress.o_cq_full) cq_full_cycles++;
    end
  end

  // Responses: due reads of either ID, write responses in order
  always @(negedge clk) begin
    arready <= rst_n && ($urandom_range(0, 99) < 85);
    awready <= rst_n && ($urandom_range(0, 99) < 85);
    wready  <= rst_n && ($urandom_range(0, 99) < 85);
    if (!rst_n) begin
      rvalid <= 1'b0;
      bvalid <= 1'b0;
      for (int i = 0; i < 2; i++) rd_q[i].delete();
      aw_q.delete();
      w_q.delete();
      b_q.delete();
    end else begin
      if (r_taken) begin
        rd_q[r_from][0].sent++;
        if (rd_q[r_from][0].sent == rd_q[r_from][0].beats) void'(rd_q[r_from].pop_front());
        rvalid <= 1'b0;
      end
      if (!rvalid || r_taken) begin
        bit can[2];
        for (int i = 0; i < 2; i++) can[i] = rd_q[i].size() != 0 && rd_q[i][0].due <= tb_cycle;
        if ((can[0] || can[1]) && $urandom_range(0, 99) < 85) begin
          line_addr_t line;
          r_from = (can[0] && (!can[1] || $urandom_range(0, 1) == 0)) ? 0 : 1;
          line   = rd_q[r_from][0].line + line_addr_t'(rd_q[r_from][0].sent);
          rvalid <= 1'b1;
          rid <= rd_q[r_from][0].id;
          rdata <= host_line(line);
          rresp <= bad_line(line) ? RESP_SLVERR : AXI_RESP_OKAY;
          if (r_from == 0 && desc_err_armed && line == desc_err_line) begin
            desc_err_armed = 0;
            rresp <= RESP_SLVERR;
          end
          rlast <= rd_q[r_from][0].sent == rd_q[r_from][0].beats - 1;
        end
      end
      if (b_taken) begin
        void'(b_q.pop_front());
        bvalid <= 1'b0;
      end
      if ((!bvalid || b_taken) && b_q.size() != 0 && b_q[0].due <= tb_cycle) begin
        bvalid <= 1'b1;
        bid <= DMA_ID_RECORD;
        bresp <= b_q[0].resp;
      end
    end
  end

  // Software side: expected records per flow, ring positions
  record_t expect_q[int][$];
  int sq_tail;
  int cq_head;
  bit cq_phase;
  int posted;
  int records_seen;
  int records_expected;
  int dma_errs;
  int len_errs;
  txd_env env;
  bit expect_cq_full;
  int irq_wait;

  function automatic record_t seg_record(ref_verdict_t v, flow_id_t flow, cookie_t cookie,
                                         bit len_error, bit dma_error);
    record_t   r;
    seg_body_t body;
    r = '0;
    body = '0;
    body.flow_id = flow;
    body.match_count = v.match_count;
    body.err = v.err;
    body.rescan = v.rescan;
    body.len_err = len_error;
    body.dma_err = dma_error;
    body.epoch = v.epoch;
    body.slot = v.slot;
    r.body = body;
    r.cookie = cookie;
    r.segment = 1'b1;
    return r;
  endfunction

  // Post one segment: payload, descriptor and the model's records
  task automatic post(txd_seg seg);
    desc_t d;
    addr_t a;
    ref_event_t events[$];
    ref_verdict_t verdict;
    bit len_error;
    bit dma_error;
    byte payload[$];
    len_error = (posted % 29) == 17;
    dma_error = !len_error && (posted % 23) == 11 && seg.length() != 0;
    a = (dma_error ? BAD_BASE : PAYLOAD_BASE) + addr_t'(posted * 70000 + $urandom_range(0, 63));
    foreach (seg.payload[i]) host_write_byte(a + addr_t'(i), seg.payload[i]);
    d = '0;
    d.addr = a;
    d.len = len_error ? 32'd70000 : 32'(seg.length());
    d.flow_id = flow_id_t'(seg.flow_id);
    d.svc = svc_t'(seg.svc);
    d.flow_start = seg.flow_start;
    d.flow_end = seg.flow_end;
    d.cookie = {32'hC0C0_0000 | 32'(posted), 32'($urandom)};
    a = SQ_BASE + addr_t'(sq_tail * DESC_BYTES);
    for (int i = 0; i < DESC_BYTES; i++) host_write_byte(a + addr_t'(i), d[8*i+:8]);

    // An unscanned segment behaves as a malformed one in the model
    payload = seg.payload;
    if (len_error) payload.delete();
    env.ref_model.segment(flow_id_t'(seg.flow_id), svc_t'(seg.svc), seg.flow_start, seg.flow_end,
                          payload, len_error || dma_error, 1'b0, events, verdict);
    foreach (events[i]) begin
      record_t r;
      r = '0;
      r.body = 128'(ref_to_event(events[i]));
      r.cookie = d.cookie;
      expect_q[seg.flow_id].push_back(r);
    end
    expect_q[seg.flow_id].push_back(
        seg_record(verdict, flow_id_t'(seg.flow_id), d.cookie, len_error, dma_error));
    records_expected += events.size() + 1;
    if (len_error) len_errs++;
    if (dma_error) dma_errs++;
    posted++;
    sq_tail = (sq_tail + 1) % (1 << SQ_LOG);
  endtask

  // Read the completion ring up to the first record of the old phase
  task automatic poll();
    int taken;
    taken = 0;
    forever begin
      addr_t a;
      line_t line;
      record_t r;
      record_t want;
      seg_body_t body;
      event_t ev;
      int flow;
      a = CQ_BASE + addr_t'(cq_head * RECORD_BYTES);
      line = host_line(a[ADDR_W-1:LINE_OFFSET_W]);
      r = record_t'(line[a[5]*RECORD_W+:RECORD_W]);
      if (lost.exists(a)) begin
        r = lost[a];
        lost.delete(a);
      end else if (r.phase != cq_phase) begin
        break;
      end
      body = seg_body_t'(r.body);
      ev   = event_t'(r.body);
      flow = r.segment ? int'(body.flow_id) : int'(ev.flow_id);
      if (!expect_q.exists(flow) || expect_q[flow].size() == 0) begin
        tb_error($sformatf("record %0d for flow %0d not expected: %h", records_seen, flow, r));
      end else begin
        want = expect_q[flow].pop_front();
        want.phase = cq_phase;
        if (r !== want) begin
          tb_error($sformatf("flow %0d record: %h, expected %h", flow, r, want));
        end
      end
      records_seen++;
      taken++;
      cq_head = (cq_head + 1) % (1 << CQ_LOG);
      if (cq_head == 0) cq_phase = !cq_phase;
    end
    if (taken != 0) env.reg_write(REG_CQ_HEAD, 32'(cq_head));
  endtask

  // Restart the ring after a descriptor read error, then read completions
  int stops_cleared;
  task automatic service();
    logic [31:0] status;
    env.reg_read(REG_RING_STATUS, status);
    if (status[RS_SQ_STOPPED]) begin
      env.reg_write(REG_RING_STATUS, 32'h1 << RS_SQ_STOPPED);
      stops_cleared++;
      tb_note("submission ring stopped by a descriptor read error, restarted");
    end
    poll();
  endtask

  function automatic int sq_free(int head);
    return (1 << SQ_LOG) - 1 - ((sq_tail - head) & ((1 << SQ_LOG) - 1));
  endfunction

  task automatic expect_ring(int index, logic [31:0] value, string what);
    env.expect_reg(REG_RING_CNT_BASE + 16'(4 * index), '1, value, what);
  endtask

  initial begin
    string case_dir;
    logic [31:0] data;
    longint start;
    sys.rst_n   = 1'b0;
    writes_seen = 0;
    write_errs  = 0;
    if (!$value$plusargs("WRITE_ERR_EVERY=%d", write_err_every)) write_err_every = 0;
    if (!$value$plusargs("CASE_DIR=%s", case_dir)) case_dir = "build/cases/multi";
    expect_cq_full = $test$plusargs("EXPECT_CQ_FULL");
    if (!$value$plusargs("IRQ_WAIT=%d", irq_wait)) irq_wait = 0;
    cq_full_cycles = 0;
    stops_cleared = 0;
    desc_err_armed = 1;
    env = new(sys, pkt_in, pkt_out, ev_out, dram, regs);
    env.start();
    tb_note($sformatf("lookaside smoke, case %s", case_dir));
    if (!env.load_case(case_dir)) env.finish();
    env.reset();
    env.check_ready();

    // Ring registers take writes before the first COMMIT
    env.reg_write(REG_SQ_BASE_LO, SQ_BASE[31:0]);
    env.reg_write(REG_SQ_BASE_HI, 32'(SQ_BASE[39:32]));
    env.reg_write(REG_SQ_SIZE, SQ_LOG);
    env.reg_write(REG_CQ_BASE_LO, CQ_BASE[31:0]);
    env.reg_write(REG_CQ_BASE_HI, 32'(CQ_BASE[39:32]));
    env.reg_write(REG_CQ_SIZE, CQ_LOG);
    env.reg_write(REG_SQ_SIZE, 32'd3, 2'b10);
    env.reg_write(REG_SQ_HEAD, 32'd0, 2'b10);
    env.reg_read(16'h02FC, data, 2'b10);
    env.program_and_commit();
    env.reg_write(REG_INT_ENABLE, 32'hFFF);
    env.expect_reg(REG_CQ_IRQ, '1, CQ_IRQ_RESET, "CQ_IRQ reset value");
    if (irq_wait != 0) env.reg_write(REG_CQ_IRQ, {16'(irq_wait), 16'hFFFF});
    sq_tail  = 0;
    cq_head  = 0;
    cq_phase = 1;
    begin
      addr_t a;
      a = SQ_BASE + addr_t'(((env.cs.segments.size() + 1) / 2) % (1 << SQ_LOG) * DESC_BYTES);
      desc_err_line = a[ADDR_W-1:LINE_OFFSET_W];
    end

    // Post the case traffic in ring order, and read completions only when the
    // submission ring is full, so that the completion ring fills first
    start = tb_cycle;
    foreach (env.cs.segments[i]) begin
      if (env.cs.segments[i].malformed) continue;
      forever begin
        env.reg_read(REG_SQ_HEAD, data);
        if (sq_free(int'(data)) > 0) break;
        service();
      end
      post(env.cs.segments[i]);
      if (posted % 4 == 0) env.reg_write(REG_SQ_TAIL, 32'(sq_tail));
    end
    env.reg_write(REG_SQ_TAIL, 32'(sq_tail));
    env.reg_write(REG_CQ_SIZE, CQ_LOG, 2'b10);
    env.expect_reg(REG_RING_STATUS, 32'h1, 32'h0, "RING_STATUS busy");
    env.clocks(20000);
    while (records_seen < records_expected && tb_cycle - start < 2_000_000) begin
      service();
      env.clocks(50);
    end
    tb_note($sformatf(
            "%0d descriptors, %0d records in %0d cycles, %0d payload errors, %0d length errors, %0d cycles with the completion ring full, %0d record write errors",
            posted,
            records_seen,
            tb_cycle - start,
            dma_errs,
            len_errs,
            cq_full_cycles,
            write_errs
            ));
    if (records_seen != records_expected) begin
      tb_error($sformatf("%0d records of %0d expected", records_seen, records_expected));
    end
    env.clocks(200);
    expect_ring(RCNT_DESC, 32'(posted), "descriptors taken");
    expect_ring(RCNT_PAYLOAD_ERR, 32'(dma_errs), "payload errors");
    expect_ring(RCNT_DESC_ERR, 32'(stops_cleared), "descriptor read stops");
    if (desc_err_armed) tb_error("the descriptor read error was never returned");
    if (stops_cleared != 1) tb_error($sformatf("%0d ring stops, expected 1", stops_cleared));
    if (expect_cq_full && cq_full_cycles == 0) tb_error("the completion ring never filled");
    expect_ring(RCNT_LEN_ERR, 32'(len_errs), "length errors");
    expect_ring(RCNT_RECORDS, 32'(records_seen - write_errs), "records written");
    expect_ring(RCNT_RECORD_ERR, 32'(write_errs), "record write errors");
    env.expect_reg(env.counter_addr(CNT_SEG_OUT), '1, 32'(posted), "segments released");
    env.expect_reg(REG_SQ_HEAD, '1, 32'(sq_tail), "SQ_HEAD");
    env.expect_reg(REG_CQ_TAIL, 32'hFFFF, 32'(cq_head), "CQ_TAIL");
    env.expect_reg(REG_RING_STATUS, 32'h7, 32'h1, "RING_STATUS idle");
    env.expect_reg(REG_INT_STATUS, 32'h3 << 10, 32'h3 << 10, "ring interrupts");
    if (tb_errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %s (%0d errors)", tb_first_error, tb_errors);
    $finish;
  end

endmodule
