// Ingress testbench

module tb_ingress;

  import txd_pkg::*;

  localparam int MAX_FLOWS = 64;
  localparam int MAX_ERRORS = 20;
  localparam int ROWS = PAGE_BYTES / ROW_BYTES;
  localparam int SET_BITS = $clog2(PFT_ENTRIES / PFT_WAYS);

  // One input packet and what became of it
  class packet_t;
    int index;
    int flow;
    int svc;
    bit flow_start;
    bit flow_end;
    bit malformed;
    int len;
    logic [STREAM_W-1:0] data[$];
    logic [KEEP_W-1:0] keep[$];
    byte kept[$];
    int taken;
    int rows;
    int rows_seen;
    int pages[$];
    int seg_id;
    bit arrived;
    bit started;
    bit finished;
  endclass

  // Segment on its way out through the egress side
  typedef struct {
    int packet;
    int due;
  } release_t;

  logic clk;
  logic rst_n;

  logic s_axis_tvalid;
  logic s_axis_tready;
  logic [STREAM_W-1:0] s_axis_tdata;
  logic [KEEP_W-1:0] s_axis_tkeep;
  logic s_axis_tlast;
  logic [IN_TUSER_W-1:0] s_axis_tuser;
  logic pb_wr_valid;
  logic pb_wr_ready;
  pb_wr_t pb_wr;
  logic pb_link_wr_valid;
  pb_link_wr_t pb_link_wr;
  logic start_valid;
  logic start_ready;
  seg_desc_t start;
  logic finish_valid;
  logic finish_ready;
  seg_finish_t finish;
  logic seg_free_valid;
  logic seg_free_ready;
  seg_id_t seg_free;
  logic page_free_valid;
  logic page_free_ready;
  page_t page_free;
  logic desc_rd_valid;
  logic desc_rd_ready;
  seg_id_t desc_rd;
  logic desc_rd_resp_valid;
  logic desc_rd_resp_ready;
  seg_desc_t desc_rd_resp;
  logic init_done;
  logic err_malformed;
  logic err_oversize;
  logic err_zero_len;
  logic seg_new_valid;
  seg_id_t seg_new_id;
  offset_t seg_new_len;
  page_t seg_new_first_page;
  logic [PAGE_W:0] pages_free;

  // Knobs
  int num_packets;
  int num_flows;
  int max_beats;
  int same_set;
  int gap_pct;
  int pb_stall;
  int start_stall;
  int finish_min;
  int finish_max;
  int release_max;
  int malformed_pct;
  int zero_pct;
  bit directed;

  // Run state
  int cycle;
  int errors;
  bit running;
  packet_t packets[$];
  int flow_ids[MAX_FLOWS];
  int flow_waiting[MAX_FLOWS][$];
  bit flow_busy[MAX_FLOWS];
  int send_packet;
  int send_beat;
  int row_packet;
  int arrival_owed[$];
  int seg_owner[NUM_SEGS];
  int page_owner[NUM_PAGES];
  int finish_owed[$];
  int finish_due[$];
  int finish_pick;
  release_t releases[$];
  int desc_owed[$];
  int page_frees[$];
  int seg_frees[$];
  int done_count;
  bit beat_taken;
  bit start_taken;
  bit finish_taken;
  bit desc_rd_taken;
  bit page_free_taken;
  bit seg_free_taken;

  // Counts
  int starts_waited;
  int max_pending;
  int malformed_seen;
  int zero_seen;
  int rows_checked;
  int starts_checked;
  int reads_checked;

  txd_ingress u_dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_s_axis_tvalid     (s_axis_tvalid),
      .o_s_axis_tready     (s_axis_tready),
      .i_s_axis_tdata      (s_axis_tdata),
      .i_s_axis_tkeep      (s_axis_tkeep),
      .i_s_axis_tlast      (s_axis_tlast),
      .i_s_axis_tuser      (s_axis_tuser),
      .i_s_axis_noscan     (1'b0),
      .o_pb_wr_valid       (pb_wr_valid),
      .i_pb_wr_ready       (pb_wr_ready),
      .o_pb_wr             (pb_wr),
      .o_pb_link_wr_valid  (pb_link_wr_valid),
      .o_pb_link_wr        (pb_link_wr),
      .o_start_valid       (start_valid),
      .i_start_ready       (start_ready),
      .o_start             (start),
      .i_finish_valid      (finish_valid),
      .o_finish_ready      (finish_ready),
      .i_finish            (finish),
      .i_seg_free_valid    (seg_free_valid),
      .o_seg_free_ready    (seg_free_ready),
      .i_seg_free          (seg_free),
      .i_page_free_valid   (page_free_valid),
      .o_page_free_ready   (page_free_ready),
      .i_page_free         (page_free),
      .i_desc_rd_valid     (desc_rd_valid),
      .o_desc_rd_ready     (desc_rd_ready),
      .i_desc_rd           (desc_rd),
      .o_desc_rd_resp_valid(desc_rd_resp_valid),
      .i_desc_rd_resp_ready(desc_rd_resp_ready),
      .o_desc_rd_resp      (desc_rd_resp),
      .i_input_open        (1'b1),
      .o_init_done         (init_done),
      .o_err_malformed     (err_malformed),
      .o_err_oversize      (err_oversize),
      .o_err_zero_len      (err_zero_len),
      .o_seg_new_valid     (seg_new_valid),
      .o_seg_new_id        (seg_new_id),
      .o_seg_new_len       (seg_new_len),
      .o_seg_new_first_page(seg_new_first_page),
      .o_pages_free        (pages_free)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  function automatic void fail(string msg);
    errors++;
    if (errors <= MAX_ERRORS) $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  // Flow IDs, the first same_set of them folding to one table set
  function automatic void pick_flows();
    int base;
    base = $urandom_range((1 << SET_BITS) - 1);
    for (int f = 0; f < num_flows; f++) begin
      if (f < same_set) begin
        int high;
        high = f + 1;
        flow_ids[f] = (high << SET_BITS) | (base ^ high);
      end else begin
        flow_ids[f] = $urandom_range((1 << FLOW_ID_W) - 1);
      end
      for (int g = 0; g < f; g++) begin
        if (flow_ids[g] == flow_ids[f]) flow_ids[f] ^= 1 << (FLOW_ID_W - 1);
      end
    end
  endfunction

  // Highest set TKEEP bit plus one
  function automatic int keep_top(logic [KEEP_W-1:0] keep);
    int top;
    top = 0;
    for (int i = 0; i < KEEP_W; i++) if (keep[i]) top = i + 1;
    return top;
  endfunction

  function automatic bit keep_contiguous(logic [KEEP_W-1:0] keep);
    return keep == KEEP_W'((65'd1 << keep_top(keep)) - 1);
  endfunction

  // Kept bytes: each beat up to its highest TKEEP bit, holes included, joined
  // in order. A segment is stored packed, as full rows and a last partial row.
  function automatic void add_beat(packet_t pkt, logic [STREAM_W-1:0] data, logic [KEEP_W-1:0] keep, bit last);
    int top;
    top = keep_top(keep);
    if (!keep_contiguous(keep) || (!last && top != KEEP_W)) pkt.malformed = 1'b1;
    for (int i = 0; i < top; i++) pkt.kept.push_back(data[8*i+:8]);
    pkt.len = pkt.kept.size();
    pkt.rows = (pkt.len + ROW_BYTES - 1) / ROW_BYTES;
    pkt.data.push_back(data);
    pkt.keep.push_back(keep);
  endfunction

  function automatic packet_t new_packet(int index);
    packet_t pkt;
    pkt = new();
    pkt.index = index;
    pkt.flow = $urandom_range(num_flows - 1);
    pkt.svc = $urandom_range(NUM_PROFILES - 1);
    pkt.flow_start = ($urandom_range(9) == 0);
    pkt.flow_end = ($urandom_range(9) == 0);
    pkt.malformed = 1'b0;
    pkt.len = 0;
    pkt.taken = 0;
    pkt.rows = 0;
    pkt.rows_seen = 0;
    pkt.seg_id = -1;
    return pkt;
  endfunction

  function automatic logic [STREAM_W-1:0] random_data();
    logic [STREAM_W-1:0] data;
    for (int i = 0; i < STREAM_W / 32; i++) data[32*i+:32] = $urandom;
    return data;
  endfunction

  // Malformed middle beats either punch holes below a set top bit or stop short
  function automatic packet_t make_packet(int index);
    packet_t pkt;
    int beats;
    pkt = new_packet(index);
    if ($urandom_range(99) < zero_pct) begin
      add_beat(pkt, '0, '0, 1'b1);
      return pkt;
    end
    beats = $urandom_range(max_beats, 1);
    for (int b = 0; b < beats; b++) begin
      logic [KEEP_W-1:0] keep;
      int top;
      if (b < beats - 1) begin
        keep = '1;
        if ($urandom_range(999) < malformed_pct) begin
          keep = {1'b1, 31'($urandom), 32'($urandom)} & ~(KEEP_W'(1) << $urandom_range(KEEP_W - 2));
        end else if ($urandom_range(999) < malformed_pct) begin
          top  = $urandom_range(KEEP_W - 1);
          keep = KEEP_W'((65'd1 << top) - 1);
          if (top > 2 && $urandom_range(1) == 0) keep &= ~(KEEP_W'(1) << $urandom_range(top - 2));
        end
      end else begin
        top = $urandom_range(KEEP_W);
        keep = (top == 0) ? '0 : KEEP_W'((65'd1 << top) - 1);
        if (top > 2 && $urandom_range(99) < malformed_pct) begin
          keep &= ~(KEEP_W'(1) << $urandom_range(top - 2));
        end
      end
      add_beat(pkt, random_data(), keep, b == beats - 1);
    end
    return pkt;
  endfunction

  // Directed packets, each given as the TKEEP of its beats
  function automatic packet_t fixed_packet(int index, int flow, logic [KEEP_W-1:0] keeps[$]);
    packet_t pkt;
    pkt = new_packet(index);
    pkt.flow = flow;
    pkt.flow_start = (index == 0);
    pkt.flow_end = 1'b0;
    foreach (keeps[b]) add_beat(pkt, random_data(), keeps[b], b == keeps.size() - 1);
    return pkt;
  endfunction

  task automatic make_directed();
    logic [KEEP_W-1:0] ones;
    logic [KEEP_W-1:0] keeps[$];
    ones = '1;

    // Partial first beat: 8 + 64 + 2 kept bytes, then a well-formed segment of 3
    keeps = '{64'hFF, ones, 64'h3};
    packets.push_back(fixed_packet(packets.size(), 0, keeps));
    keeps = '{64'h7};
    packets.push_back(fixed_packet(packets.size(), 0, keeps));

    // A last beat that completes two rows
    keeps = '{64'hF, ones};
    packets.push_back(fixed_packet(packets.size(), 1, keeps));
    keeps = '{64'h1, ones, 64'hFFFF_FFFF_FFFF_FFFE, ones >> 1};
    packets.push_back(fixed_packet(packets.size(), 1, keeps));

    // Empty middle beats, alone and before bytes
    keeps = '{64'h0, 64'h0};
    packets.push_back(fixed_packet(packets.size(), 2, keeps));
    keeps = '{64'h0, 64'h0, 64'h1F};
    packets.push_back(fixed_packet(packets.size(), 2, keeps));
    keeps = '{64'h0};
    packets.push_back(fixed_packet(packets.size(), 2, keeps));

    // Short beats over several pages, with a hole, and then full beats again
    keeps.delete();
    for (int b = 0; b < 11; b++) keeps.push_back(KEEP_W'((65'd1 << (37 + 2 * b)) - 1));
    keeps[4][5] = 1'b0;
    keeps.push_back(ones);
    keeps.push_back(64'h3FF);
    packets.push_back(fixed_packet(packets.size(), 3, keeps));
    keeps = '{ones, ones, ones, ones, ones, 64'h1};
    packets.push_back(fixed_packet(packets.size(), 3, keeps));
    num_packets = packets.size();
    foreach (packets[i]) begin
      $display("tb_ingress: directed packet %0d on flow %0d, %0d beats, %0d kept bytes, malformed %0d", i,
               packets[i].flow, packets[i].data.size(), packets[i].len, packets[i].malformed);
    end
  endtask

  function automatic seg_desc_t expected_desc(packet_t pkt);
    seg_desc_t desc;
    desc = '0;
    desc.seg_id = seg_id_t'(pkt.seg_id);
    desc.flow_id = flow_id_t'(flow_ids[pkt.flow]);
    desc.svc = svc_t'(pkt.svc);
    desc.flow_start = pkt.flow_start;
    desc.flow_end = pkt.flow_end;
    desc.len = offset_t'(pkt.len);
    desc.malformed = pkt.malformed;
    desc.truncated = 1'b0;
    if (pkt.rows != 0) begin
      desc.first_page = page_t'(pkt.pages[0]);
      desc.second_page = page_t'((pkt.pages.size() > 1) ? pkt.pages[1] : pkt.pages[0]);
    end
    return desc;
  endfunction

  // Pages of a zero-length segment are not its own, so they are not compared
  function automatic void check_desc(string where, seg_desc_t got, packet_t pkt);
    seg_desc_t want;
    want = expected_desc(pkt);
    if (pkt.rows == 0) begin
      got.first_page = '0;
      got.second_page = '0;
    end
    if (got !== want) begin
      fail($sformatf("%s of packet %0d (flow %h, segment %0d): got %p, expected %p", where, pkt.index,
                     flow_ids[pkt.flow], pkt.seg_id, got, want));
    end
  endfunction

  initial begin
    if (!$value$plusargs("packets=%d", num_packets)) num_packets = 1000;
    if (!$value$plusargs("flows=%d", num_flows)) num_flows = 16;
    if (!$value$plusargs("max_beats=%d", max_beats)) max_beats = 12;
    if (!$value$plusargs("same_set=%d", same_set)) same_set = 0;
    if (!$value$plusargs("gap=%d", gap_pct)) gap_pct = 20;
    if (!$value$plusargs("pb_stall=%d", pb_stall)) pb_stall = 10;
    if (!$value$plusargs("start_stall=%d", start_stall)) start_stall = 30;
    if (!$value$plusargs("finish_min=%d", finish_min)) finish_min = 1;
    if (!$value$plusargs("finish_max=%d", finish_max)) finish_max = 40;
    if (!$value$plusargs("release_max=%d", release_max)) release_max = 20;
    if (!$value$plusargs("malformed=%d", malformed_pct)) malformed_pct = 3;
    if (!$value$plusargs("zero=%d", zero_pct)) zero_pct = 5;
    directed = $test$plusargs("directed");
    if (num_flows > MAX_FLOWS) num_flows = MAX_FLOWS;
    pick_flows();
    if (directed) make_directed();
    else for (int i = 0; i < num_packets; i++) packets.push_back(make_packet(i));
    $display("tb_ingress: %0d packets on %0d flows (%0d in one set), up to %0d beats, %0d pages",
             num_packets, num_flows, same_set, max_beats, NUM_PAGES);
    for (int s = 0; s < NUM_SEGS; s++) seg_owner[s] = -1;
    for (int p = 0; p < NUM_PAGES; p++) page_owner[p] = -1;

    // Idle ports
    s_axis_tvalid = 1'b0;
    s_axis_tdata = '0;
    s_axis_tkeep = '0;
    s_axis_tlast = 1'b0;
    s_axis_tuser = '0;
    pb_wr_ready = 1'b0;
    start_ready = 1'b0;
    finish_valid = 1'b0;
    finish = '0;
    seg_free_valid = 1'b0;
    seg_free = '0;
    page_free_valid = 1'b0;
    page_free = '0;
    desc_rd_valid = 1'b0;
    desc_rd = '0;
    desc_rd_resp_ready = 1'b0;
    cycle = 0;
    errors = 0;
    running = 1'b0;
    send_packet = 0;
    send_beat = 0;
    row_packet = 0;
    done_count = 0;

    // Reset, then wait for the free lists and the table to clear
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    fork
      begin
        wait (init_done);
      end
      begin
        repeat (4 * NUM_PAGES + 4 * PFT_ENTRIES) @(negedge clk);
        fail("init_done not raised");
      end
    join_any
    disable fork;
    @(negedge clk);
    $display("tb_ingress: init done, traffic starts");

    // Run until every packet has left through the egress side
    running = 1'b1;
    fork
      begin
        wait (done_count == num_packets);
      end
      begin
        repeat (num_packets * (max_beats + finish_max + release_max) * 4 + 20000) @(negedge clk);
        fail($sformatf("time-out with %0d of %0d packets released", done_count, num_packets));
      end
    join_any
    disable fork;
    repeat (8) @(negedge clk);
    running = 1'b0;

    for (int i = 0; i < num_packets; i++) begin
      if (!packets[i].finished) fail($sformatf("packet %0d never finished", i));
    end
    for (int p = 0; p < NUM_PAGES; p++) begin
      if (page_owner[p] != -1) fail($sformatf("page %0d still held", p));
    end
    if (pages_free != (PAGE_W + 1)'(NUM_PAGES)) begin
      fail($sformatf("free page count %0d when idle, expected %0d", pages_free, NUM_PAGES));
    end

    $display("tb_ingress: %0d packets, %0d malformed, %0d zero-length", num_packets, malformed_seen, zero_seen);
    $display("tb_ingress: up to %0d segments waiting behind one flow, %0d starts waited for a finish",
             max_pending, starts_waited);
    $display("tb_ingress: %0d rows, %0d starts and %0d descriptor reads checked in %0d cycles", rows_checked,
             starts_checked, reads_checked, cycle);
    if (starts_checked != num_packets || reads_checked != num_packets) fail("not every segment was checked");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  // One cycle: drop what was taken, drive the ports, then take the handshakes
  always @(negedge clk) begin
    if (rst_n && running) begin
      cycle++;

      // Drop the transfers of the last edge
      if (beat_taken) begin
        s_axis_tvalid = 1'b0;
        send_beat++;
        if (send_beat == packets[send_packet].data.size()) begin
          send_packet++;
          send_beat = 0;
        end
      end
      if (start_taken) start_ready = 1'b0;
      if (finish_taken) finish_valid = 1'b0;
      if (desc_rd_taken) desc_rd_valid = 1'b0;
      if (page_free_taken) page_free_valid = 1'b0;
      if (seg_free_taken) seg_free_valid = 1'b0;

      // Input beats
      if (!s_axis_tvalid && send_packet < num_packets && $urandom_range(99) >= gap_pct) begin
        packet_t pkt;
        in_tuser_t user;
        pkt = packets[send_packet];
        user.flow_id = flow_id_t'(flow_ids[pkt.flow]);
        user.svc = svc_t'(pkt.svc);
        user.flow_start = pkt.flow_start;
        user.flow_end = pkt.flow_end;
        s_axis_tvalid = 1'b1;
        s_axis_tdata = pkt.data[send_beat];
        s_axis_tkeep = pkt.keep[send_beat];
        s_axis_tlast = (send_beat == pkt.data.size() - 1);
        s_axis_tuser = IN_TUSER_W'(user);
      end

      // The payload buffer, the context manager and the egress
      pb_wr_ready = ($urandom_range(99) >= pb_stall);
      start_ready = ($urandom_range(99) >= start_stall);
      if (!finish_valid) begin
        foreach (finish_owed[i]) begin
          if (!finish_valid && finish_due[i] <= cycle) begin
            packet_t pkt;
            pkt = packets[finish_owed[i]];
            finish_pick = i;
            finish_valid = 1'b1;
            finish.flow_id = flow_id_t'(flow_ids[pkt.flow]);
            finish.seg_id = seg_id_t'(pkt.seg_id);
          end
        end
      end
      if (!desc_rd_valid && releases.size() != 0 && releases[0].due <= cycle) begin
        desc_rd_valid = 1'b1;
        desc_rd = seg_id_t'(packets[releases[0].packet].seg_id);
      end
      desc_rd_resp_ready = ($urandom_range(3) != 0);
      if (!page_free_valid && page_frees.size() != 0) begin
        page_free_valid = 1'b1;
        page_free = page_t'(page_frees[0]);
      end
      if (!seg_free_valid && seg_frees.size() != 0) begin
        seg_free_valid = 1'b1;
        seg_free = seg_id_t'(seg_frees[0]);
      end

      #0.5;
      beat_taken = s_axis_tvalid && s_axis_tready;
      start_taken = start_valid && start_ready;
      finish_taken = finish_valid && finish_ready;
      desc_rd_taken = desc_rd_valid && desc_rd_ready;
      page_free_taken = page_free_valid && page_free_ready;
      seg_free_taken = seg_free_valid && seg_free_ready;

      // Accepted beats bring their kept bytes, and last beats a new segment
      if (beat_taken) begin
        packets[send_packet].taken += keep_top(s_axis_tkeep);
        if (s_axis_tlast) arrival_owed.push_back(send_packet);
      end

      // Rows go to the packet's pages in order, four to a page, and a new
      // page is linked from the one before. A row holds the next 64 kept bytes
      // of the packet, and is written only once they have all been accepted.
      while (row_packet < num_packets && packets[row_packet].rows_seen == packets[row_packet].rows) row_packet++;
      if (pb_wr_valid && pb_wr_ready) begin
        if (row_packet == num_packets) begin
          fail("row written with no packet owed a row");
        end else if (packets[row_packet].taken < (packets[row_packet].rows_seen + 1) * ROW_BYTES &&
                     packets[row_packet].taken < packets[row_packet].len) begin
          fail($sformatf("packet %0d row %0d written with only %0d bytes accepted", row_packet,
                         packets[row_packet].rows_seen, packets[row_packet].taken));
        end else begin
          packet_t pkt;
          int row;
          pkt = packets[row_packet];
          row = pkt.rows_seen;
          if (row % ROWS == 0) begin
            if (page_owner[pb_wr.page] != -1) begin
              fail($sformatf("page %0d given to packet %0d while packet %0d holds it", pb_wr.page,
                             pkt.index, page_owner[pb_wr.page]));
            end
            page_owner[pb_wr.page] = pkt.index;
            if (row != 0) begin
              if (!pb_link_wr_valid || pb_link_wr.page != page_t'(pkt.pages[$]) ||
                  pb_link_wr.next != pb_wr.page) begin
                fail($sformatf("packet %0d: page %0d not linked from page %0d", pkt.index, pb_wr.page,
                               pkt.pages[$]));
              end
            end else if (pb_link_wr_valid) begin
              fail($sformatf("packet %0d: link written at its first page", pkt.index));
            end
            pkt.pages.push_back(int'(pb_wr.page));
          end else begin
            if (pb_wr.page != page_t'(pkt.pages[$])) begin
              fail($sformatf("packet %0d row %0d: page %0d, expected %0d", pkt.index, row, pb_wr.page,
                             pkt.pages[$]));
            end
            if (pb_link_wr_valid) fail($sformatf("packet %0d: link written inside a page", pkt.index));
          end
          if (int'(pb_wr.row) != row % ROWS) begin
            fail($sformatf("packet %0d row %0d: written as row %0d", pkt.index, row, pb_wr.row));
          end
          for (int b = 0; b < ROW_BYTES && row * ROW_BYTES + b < pkt.len; b++) begin
            if (pb_wr.data[8*b+:8] !== pkt.kept[row*ROW_BYTES+b]) begin
              fail($sformatf("packet %0d row %0d byte %0d: 0x%02h, expected 0x%02h", pkt.index, row, b,
                             pb_wr.data[8*b+:8], pkt.kept[row*ROW_BYTES+b]));
              break;
            end
          end
          pkt.rows_seen++;
          rows_checked++;
        end
      end else if (pb_link_wr_valid) begin
        fail("link written without a row");
      end

      // New segments in arrival order
      if (seg_new_valid) begin
        if (arrival_owed.size() == 0) begin
          fail("new segment with no packet ended");
        end else begin
          packet_t pkt;
          pkt = packets[arrival_owed.pop_front()];
          if (pkt.rows_seen != pkt.rows) fail($sformatf("packet %0d: segment before its rows", pkt.index));
          if (seg_owner[seg_new_id] != -1) begin
            fail($sformatf("segment %0d given to packet %0d while packet %0d holds it", seg_new_id,
                           pkt.index, seg_owner[seg_new_id]));
          end
          seg_owner[seg_new_id] = pkt.index;
          pkt.seg_id = int'(seg_new_id);
          pkt.arrived = 1'b1;
          flow_waiting[pkt.flow].push_back(pkt.index);
          if (flow_waiting[pkt.flow].size() > max_pending) max_pending = flow_waiting[pkt.flow].size();
          if (pkt.malformed) malformed_seen++;
          if (pkt.len == 0 && !pkt.malformed) zero_seen++;
          if (err_malformed != pkt.malformed) fail($sformatf("packet %0d: malformed pulse %0d", pkt.index, err_malformed));
          if (err_zero_len != (pkt.len == 0 && !pkt.malformed)) begin
            fail($sformatf("packet %0d: zero-length pulse %0d", pkt.index, err_zero_len));
          end
          if (seg_new_len != offset_t'(pkt.len)) begin
            fail($sformatf("packet %0d: new segment length %0d, expected %0d", pkt.index, seg_new_len, pkt.len));
          end
          if (pkt.pages.size() > 0 && seg_new_first_page != page_t'(pkt.pages[0])) begin
            fail($sformatf("packet %0d: new segment first page %0d, expected %0d", pkt.index,
                           seg_new_first_page, pkt.pages[0]));
          end
          if (err_oversize) fail($sformatf("packet %0d: oversize pulse", pkt.index));
        end
      end

      // A start is the oldest waiting segment of a flow that is not busy
      if (start_taken) begin
        int owner;
        owner = seg_owner[start.seg_id];
        if (owner == -1) begin
          fail($sformatf("start of segment %0d, which no packet holds", start.seg_id));
        end else begin
          packet_t pkt;
          pkt = packets[owner];
          check_desc("start", start, pkt);
          starts_checked++;
          if (pkt.started) fail($sformatf("packet %0d started twice", pkt.index));
          if (flow_busy[pkt.flow]) fail($sformatf("packet %0d started while its flow is busy", pkt.index));
          if (flow_waiting[pkt.flow].size() == 0 || flow_waiting[pkt.flow][0] != pkt.index) begin
            fail($sformatf("packet %0d started out of its flow's order", pkt.index));
          end else begin
            void'(flow_waiting[pkt.flow].pop_front());
          end
          if (flow_waiting[pkt.flow].size() != 0) starts_waited++;
          pkt.started = 1'b1;
          flow_busy[pkt.flow] = 1'b1;
          finish_owed.push_back(pkt.index);
          finish_due.push_back(cycle + $urandom_range(finish_max, finish_min));
        end
      end

      // Finishes leave as their scans end, in any order across flows
      if (finish_taken) begin
        packet_t pkt;
        pkt = packets[finish_owed[finish_pick]];
        finish_owed.delete(finish_pick);
        finish_due.delete(finish_pick);
        flow_busy[pkt.flow] = 1'b0;
        pkt.finished = 1'b1;
        releases.push_back('{packet: pkt.index, due: cycle + $urandom_range(release_max)});
      end

      // The egress reads each descriptor back, then frees its pages and its ID
      if (desc_rd_taken) begin
        desc_owed.push_back(releases[0].packet);
        void'(releases.pop_front());
      end
      if (desc_rd_resp_valid && desc_rd_resp_ready) begin
        if (desc_owed.size() == 0) begin
          fail("descriptor read response with no read");
        end else begin
          packet_t pkt;
          pkt = packets[desc_owed.pop_front()];
          check_desc("descriptor read", desc_rd_resp, pkt);
          reads_checked++;
          foreach (pkt.pages[i]) page_frees.push_back(pkt.pages[i]);
          seg_frees.push_back(pkt.seg_id);
        end
      end
      if (page_free_taken) begin
        page_owner[page_frees.pop_front()] = -1;
      end
      if (seg_free_taken) begin
        int owner;
        owner = seg_owner[seg_frees[0]];
        seg_owner[seg_frees.pop_front()] = -1;
        done_count++;
        if (owner == -1) fail("segment freed twice");
      end
    end
  end

endmodule
