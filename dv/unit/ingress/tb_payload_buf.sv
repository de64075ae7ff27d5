// Payload buffer testbench

module tb_payload_buf;

  import txd_pkg::*;

  localparam int NUM_WIN = NUM_CLUSTERS * WIN_PORTS;
  localparam int BANKS = 16;
  localparam int ROWS = PAGE_BYTES / ROW_BYTES;
  localparam int LATENCY = 3;
  localparam int HOLD_AFTER = 4;
  localparam int MAX_WAIT = NUM_WIN * (HOLD_AFTER + 1) + HOLD_AFTER;
  localparam int MAX_ERRORS = 20;

  // Response owed by the buffer
  typedef struct {
    int due;
    logic [WIN_TAG_W-1:0] tag;
    logic [WINDOW_W-1:0] data;
    page_t link;
  } win_exp_t;

  typedef struct {
    int due;
    logic [STREAM_W-1:0] data;
    page_t link;
  } rd_exp_t;

  logic clk;
  logic rst_n;

  logic pb_wr_valid;
  logic pb_wr_ready;
  pb_wr_t pb_wr;
  logic pb_link_wr_valid;
  pb_link_wr_t pb_link_wr;
  logic rd_req_valid;
  logic rd_req_ready;
  pb_rd_req_t rd_req;
  logic rd_resp_valid;
  pb_rd_resp_t rd_resp;
  logic [NUM_CLUSTERS-1:0][WIN_PORTS-1:0] win_req_valid;
  logic [NUM_CLUSTERS-1:0][WIN_PORTS-1:0] win_req_ready;
  win_req_t win_req[NUM_CLUSTERS][WIN_PORTS];
  logic [NUM_CLUSTERS-1:0][WIN_PORTS-1:0] win_resp_valid;
  win_resp_t win_resp[NUM_CLUSTERS][WIN_PORTS];

  // Byte image of the buffer and the page links
  logic [7:0] image[NUM_PAGES][PAGE_BYTES];
  page_t links[NUM_PAGES];

  // Knobs
  int cycles;
  int win_load;
  int wr_load;
  int rd_load;
  int edge_pct;
  string expect_cover;

  // Run state
  int cycle;
  int errors;
  bit running;
  bit traffic;
  int wr_page;
  int wr_row;
  int waits[NUM_WIN];
  bit [NUM_WIN-1:0] win_taken;
  bit wr_done;
  bit rd_done;
  win_exp_t win_exp[NUM_WIN][$];
  rd_exp_t rd_exp[$];

  // Counts and cover points
  int win_grants;
  int rd_grants;
  int wr_grants;
  int win_checked;
  int rd_checked;
  int cross_rows;
  int cross_pages;
  int row_ends;
  int row_end_beside_stream;
  int hold_cycles;
  int max_wait;

  txd_payload_buf u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_pb_wr_valid     (pb_wr_valid),
      .o_pb_wr_ready     (pb_wr_ready),
      .i_pb_wr           (pb_wr),
      .i_pb_link_wr_valid(pb_link_wr_valid),
      .i_pb_link_wr      (pb_link_wr),
      .i_rd_req_valid    (rd_req_valid),
      .o_rd_req_ready    (rd_req_ready),
      .i_rd_req          (rd_req),
      .o_rd_resp_valid   (rd_resp_valid),
      .o_rd_resp         (rd_resp),
      .i_win_req_valid   (win_req_valid),
      .o_win_req_ready   (win_req_ready),
      .i_win_req         (win_req),
      .o_win_resp_valid  (win_resp_valid),
      .o_win_resp        (win_resp)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  function automatic void fail(string msg);
    errors++;
    if (errors <= MAX_ERRORS) $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  // Row r of page p sits in bank (4p + r) mod 16
  function automatic int bank_of(int page, int row);
    return (4 * page + row) % BANKS;
  endfunction

  // Banks a window needs: its first row, and the next row only when its
  // 16 bytes run past the end of the first
  function automatic bit [BANKS-1:0] window_banks(win_req_t req);
    int row;
    int byte_in_row;
    int page;
    bit [BANKS-1:0] banks;
    row = int'(req.offset) / ROW_BYTES;
    byte_in_row = int'(req.offset) % ROW_BYTES;
    banks = '0;
    banks[bank_of(int'(req.cur_page), row)] = 1'b1;
    if (byte_in_row + WINDOW_BYTES > ROW_BYTES) begin
      page = (row == ROWS - 1) ? int'(req.next_page) : int'(req.cur_page);
      banks[bank_of(page, (row + 1) % ROWS)] = 1'b1;
    end
    return banks;
  endfunction

  // The 16 bytes from the offset, running on into the next page
  function automatic logic [WINDOW_W-1:0] window_bytes(win_req_t req);
    logic [WINDOW_W-1:0] data;
    for (int i = 0; i < WINDOW_BYTES; i++) begin
      int at;
      at = int'(req.offset) + i;
      if (at < PAGE_BYTES) data[8*i+:8] = image[req.cur_page][at];
      else data[8*i+:8] = image[req.next_page][at-PAGE_BYTES];
    end
    return data;
  endfunction

  function automatic logic [STREAM_W-1:0] row_bytes(int page, int row);
    logic [STREAM_W-1:0] data;
    for (int i = 0; i < ROW_BYTES; i++) begin
      data[8*i+:8] = image[page][row*ROW_BYTES+i];
    end
    return data;
  endfunction

  function automatic logic [STREAM_W-1:0] random_row();
    logic [STREAM_W-1:0] data;
    for (int i = 0; i < STREAM_W / 32; i++) begin
      data[32*i+:32] = $urandom;
    end
    return data;
  endfunction

  // Offsets near the row and page ends come often, the rest are uniform
  function automatic win_req_t random_window();
    win_req_t req;
    int row;
    int near[6] = '{ROW_BYTES - WINDOW_BYTES - 1, ROW_BYTES - WINDOW_BYTES,
        ROW_BYTES - WINDOW_BYTES + 1, ROW_BYTES - 1, 0, WINDOW_BYTES};
    req.cur_page = page_t'($urandom_range(NUM_PAGES - 1));
    req.next_page = page_t'($urandom_range(NUM_PAGES - 1));
    row = $urandom_range(ROWS - 1);
    if ($urandom_range(99) < edge_pct) begin
      req.offset = 8'(row * ROW_BYTES + near[$urandom_range(5)]);
    end else begin
      req.offset = 8'($urandom_range(PAGE_BYTES - 1));
    end
    req.tag = WIN_TAG_W'($urandom);
    return req;
  endfunction

  function automatic int port_index(int c, int p);
    return c * WIN_PORTS + p;
  endfunction

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    if (!$value$plusargs("win_load=%d", win_load)) win_load = 60;
    if (!$value$plusargs("wr_load=%d", wr_load)) wr_load = 70;
    if (!$value$plusargs("rd_load=%d", rd_load)) rd_load = 50;
    if (!$value$plusargs("edge=%d", edge_pct)) edge_pct = 40;
    if (!$value$plusargs("expect=%s", expect_cover)) expect_cover = "";
    $display("tb_payload_buf: %0d cycles, %0d window ports, %0d pages, loads %0d%% windows, %0d%% writes, %0d%% reads",
             cycles, NUM_WIN, NUM_PAGES, win_load, wr_load, rd_load);

    // Idle ports
    pb_wr_valid = 1'b0;
    pb_wr = '0;
    pb_link_wr_valid = 1'b0;
    pb_link_wr = '0;
    rd_req_valid = 1'b0;
    rd_req = '0;
    win_req_valid = '0;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      for (int p = 0; p < WIN_PORTS; p++) begin
        win_req[c][p] = '0;
      end
    end
    running = 1'b0;
    traffic = 1'b0;
    win_taken = '0;
    wr_done = 1'b0;
    rd_done = 1'b0;
    cycle = 0;
    errors = 0;
    wr_page = 0;
    wr_row = 0;

    // Reset
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // Fill every row and link through the ports
    for (int page = 0; page < NUM_PAGES; page++) begin
      for (int row = 0; row < ROWS; row++) begin
        pb_wr_valid = 1'b1;
        pb_wr.page = page_t'(page);
        pb_wr.row = row[ROW_W-1:0];
        pb_wr.data = random_row();
        pb_link_wr_valid = (row == 0);
        pb_link_wr.page = page_t'(page);
        pb_link_wr.next = page_t'($urandom_range(NUM_PAGES - 1));
        #0.5;
        if (!pb_wr_ready) fail("row write refused with no window waiting");
        for (int i = 0; i < ROW_BYTES; i++) image[page][row*ROW_BYTES+i] = pb_wr.data[8*i+:8];
        if (pb_link_wr_valid) links[page] = pb_link_wr.next;
        @(negedge clk);
      end
    end
    pb_wr_valid = 1'b0;
    pb_link_wr_valid = 1'b0;
    repeat (4) @(negedge clk);
    $display("tb_payload_buf: %0d rows written, traffic starts", NUM_PAGES * ROWS);

    // Traffic, then drain
    running = 1'b1;
    traffic = 1'b1;
    repeat (cycles) @(negedge clk);
    traffic = 1'b0;
    repeat (LATENCY + MAX_WAIT + 4) @(negedge clk);
    running = 1'b0;

    for (int q = 0; q < NUM_WIN; q++) begin
      if (win_exp[q].size() != 0) fail($sformatf("window port %0d: %0d responses missing", q, win_exp[q].size()));
    end
    if (rd_exp.size() != 0) fail($sformatf("%0d row read responses missing", rd_exp.size()));
    if ((win_req_valid & ~win_taken) != '0 || rd_req_valid && !rd_done) fail("requests still waiting at the end");

    $display("tb_payload_buf: %0d windows, %0d row reads, %0d row writes granted", win_grants, rd_grants,
             wr_grants);
    $display("tb_payload_buf: %0d windows and %0d row reads checked", win_checked, rd_checked);
    $display("tb_payload_buf: %0d windows across rows, %0d across pages, %0d ending a row",
             cross_rows, cross_pages, row_ends);
    $display("tb_payload_buf: %0d row-end windows granted beside a stream on the next row's bank",
             row_end_beside_stream);
    $display("tb_payload_buf: %0d stream hold cycles, longest window wait %0d cycles (bound %0d)",
             hold_cycles, max_wait, MAX_WAIT);

    // Cover points asked for by the test
    if (expect_cover == "row_end" && row_end_beside_stream == 0) begin
      fail("no row-end window was granted beside a stream on the next row's bank");
    end
    if (expect_cover == "hold" && hold_cycles == 0) fail("the streams were never held");
    if (win_checked == 0 || rd_load != 0 && rd_checked == 0) fail("no response was checked");

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  // One cycle of traffic: check responses, drive requests, then take the grants
  always @(negedge clk) begin
    if (rst_n && running) begin
      bit [BANKS-1:0] need[NUM_WIN];
      bit [NUM_WIN-1:0] valid;
      bit [NUM_WIN-1:0] granted;
      bit [BANKS-1:0] stream_banks;
      bit wr_taken;
      bit rd_taken;
      int wr_bank;
      int rd_bank;

      cycle++;

      // Responses due this cycle
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        for (int p = 0; p < WIN_PORTS; p++) begin
          int q;
          q = port_index(c, p);
          if (win_resp_valid[c][p]) begin
            if (win_exp[q].size() == 0 || win_exp[q][0].due != cycle) begin
              fail($sformatf("window port %0d: response with none due", q));
            end else begin
              win_exp_t want;
              want = win_exp[q].pop_front();
              win_checked++;
              if (win_resp[c][p].tag !== want.tag) begin
                fail($sformatf("window port %0d: tag %h, expected %h", q, win_resp[c][p].tag, want.tag));
              end
              if (win_resp[c][p].data !== want.data) begin
                fail($sformatf("window port %0d: data %h, expected %h", q, win_resp[c][p].data, want.data));
              end
              if (win_resp[c][p].next_link !== want.link) begin
                fail($sformatf("window port %0d: link %0d, expected %0d", q, win_resp[c][p].next_link,
                               want.link));
              end
            end
          end else if (win_exp[q].size() != 0 && win_exp[q][0].due <= cycle) begin
            fail($sformatf("window port %0d: response not given %0d cycles after its grant", q, LATENCY));
            void'(win_exp[q].pop_front());
          end
        end
      end

      if (rd_resp_valid) begin
        if (rd_exp.size() == 0 || rd_exp[0].due != cycle) begin
          fail("row read response with none due");
        end else begin
          rd_exp_t want;
          want = rd_exp.pop_front();
          rd_checked++;
          if (rd_resp.data !== want.data) fail("row read data wrong");
          if (rd_resp.link !== want.link) begin
            fail($sformatf("row read link %0d, expected %0d", rd_resp.link, want.link));
          end
        end
      end else if (rd_exp.size() != 0 && rd_exp[0].due <= cycle) begin
        fail($sformatf("row read response not given %0d cycles after its grant", LATENCY));
        void'(rd_exp.pop_front());
      end

      // Drop the requests taken at the last edge
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        for (int p = 0; p < WIN_PORTS; p++) begin
          if (win_taken[port_index(c, p)]) win_req_valid[c][p] = 1'b0;
        end
      end
      if (wr_done) pb_wr_valid = 1'b0;
      if (rd_done) rd_req_valid = 1'b0;

      // New requests on idle ports. A waiting request holds.
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        for (int p = 0; p < WIN_PORTS; p++) begin
          if (!win_req_valid[c][p] && traffic && $urandom_range(99) < win_load) begin
            win_req[c][p] = random_window();
            win_req_valid[c][p] = 1'b1;
          end
        end
      end
      if (!pb_wr_valid && traffic && $urandom_range(99) < wr_load) begin
        pb_wr_valid = 1'b1;
        pb_wr.page = page_t'(wr_page);
        pb_wr.row = wr_row[ROW_W-1:0];
        pb_wr.data = random_row();
      end
      if (!rd_req_valid && traffic && $urandom_range(99) < rd_load) begin
        rd_req_valid = 1'b1;
        rd_req.page = page_t'($urandom_range(NUM_PAGES - 1));
        rd_req.row = ROW_W'($urandom_range(ROWS - 1));
      end

      // Let the grants settle
      #0.5;
      win_taken = '0;
      wr_done = 1'b0;
      rd_done = 1'b0;

      // Streams
      wr_taken = pb_wr_valid && pb_wr_ready;
      rd_taken = rd_req_valid && rd_req_ready;
      wr_bank = bank_of(int'(pb_wr.page), int'(pb_wr.row));
      rd_bank = bank_of(int'(rd_req.page), int'(rd_req.row));
      stream_banks = '0;
      if (wr_taken) stream_banks[wr_bank] = 1'b1;
      if (rd_taken) stream_banks[rd_bank] = 1'b1;
      if (wr_taken && rd_taken && wr_bank == rd_bank) fail("both streams granted one bank");

      // Windows
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        for (int p = 0; p < WIN_PORTS; p++) begin
          int q;
          q = port_index(c, p);
          valid[q] = win_req_valid[c][p];
          granted[q] = win_req_valid[c][p] && win_req_ready[c][p];
          need[q] = valid[q] ? window_banks(win_req[c][p]) : '0;
          if (win_req_ready[c][p] && !win_req_valid[c][p]) fail($sformatf("window port %0d ready without a request", q));
        end
      end

      // The write loses its bank to nothing, and the read only to the write.
      // Both give way together for one cycle when a window has waited long.
      if (pb_wr_valid && !pb_wr_ready || rd_req_valid && !rd_req_ready &&
          !(wr_taken && wr_bank == rd_bank)) begin
        int longest;
        longest = 0;
        for (int q = 0; q < NUM_WIN; q++) longest = (waits[q] > longest) ? waits[q] : longest;
        if (pb_wr_valid && pb_wr_ready || rd_req_valid && rd_req_ready) begin
          fail("one stream held without the other");
        end
        if (longest < HOLD_AFTER) fail($sformatf("streams held while the longest window wait is %0d", longest));
        hold_cycles++;
      end

      // Granted requests never share a bank, and a window is refused only
      // for a bank that it needs and another requester also wants
      for (int q = 0; q < NUM_WIN; q++) begin
        if (granted[q]) begin
          if ((need[q] & stream_banks) != '0) fail($sformatf("window port %0d granted a stream's bank", q));
          for (int j = 0; j < NUM_WIN; j++) begin
            if (j != q && granted[j] && (need[q] & need[j]) != '0) begin
              fail($sformatf("window ports %0d and %0d granted one bank", q, j));
            end
          end
        end else if (valid[q] && cycle > 1) begin
          bit [BANKS-1:0] wanted;
          wanted = stream_banks;
          for (int j = 0; j < NUM_WIN; j++) begin
            if (j != q && valid[j]) wanted |= need[j];
          end
          if ((need[q] & wanted) == '0) begin
            fail($sformatf("window port %0d refused with its banks %h free", q, need[q]));
          end
        end
      end

      // Take the grants into the model
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        for (int p = 0; p < WIN_PORTS; p++) begin
          int q;
          q = port_index(c, p);
          if (granted[q]) begin
            win_req_t req;
            int byte_in_row;
            int row;
            req = win_req[c][p];
            byte_in_row = int'(req.offset) % ROW_BYTES;
            row = int'(req.offset) / ROW_BYTES;
            win_grants++;
            if (byte_in_row + WINDOW_BYTES > ROW_BYTES) begin
              cross_rows++;
              if (row == ROWS - 1) cross_pages++;
            end
            if (byte_in_row + WINDOW_BYTES == ROW_BYTES) begin
              int next_bank;
              row_ends++;
              next_bank = bank_of((row == ROWS - 1) ? int'(req.next_page) : int'(req.cur_page),
                                  (row + 1) % ROWS);
              if (stream_banks[next_bank]) row_end_beside_stream++;
            end
            win_exp[q].push_back('{due: cycle + LATENCY, tag: req.tag, data: window_bytes(req),
                                   link: links[req.next_page]});
            win_taken[q] = 1'b1;
            waits[q] = 0;
          end else if (valid[q]) begin
            waits[q]++;
            if (waits[q] > max_wait) max_wait = waits[q];
            if (waits[q] == MAX_WAIT + 1) fail($sformatf("window port %0d waited over %0d cycles", q, MAX_WAIT));
          end
        end
      end

      if (rd_taken) begin
        rd_grants++;
        rd_exp.push_back('{due: cycle + LATENCY, data: row_bytes(int'(rd_req.page), int'(rd_req.row)),
                           link: links[rd_req.page]});
        rd_done = 1'b1;
      end

      // The write lands after any read granted with it
      if (wr_taken) begin
        wr_grants++;
        for (int i = 0; i < ROW_BYTES; i++) begin
          image[pb_wr.page][int'(pb_wr.row)*ROW_BYTES+i] = pb_wr.data[8*i+:8];
        end
        wr_done = 1'b1;
        wr_row = (wr_row + 1) % ROWS;
        if (wr_row == 0) wr_page = $urandom_range(NUM_PAGES - 1);
      end
    end
  end

endmodule
