// RAM wrapper bench

module lib_ram_bench #(
    parameter string NAME = "ram",
    parameter bit TWO_PORT = 1'b0,
    parameter int DEPTH = 16,
    parameter int FLOP_MAX_BITS = 4096
) (
    input  logic i_clk,
    input  logic i_enable,
    output int   o_errors,
    output bit   o_covered
);

  localparam int WIDTH = 24;
  localparam int AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic en;
  logic we;
  logic re;
  logic [AW-1:0] waddr;
  logic [AW-1:0] raddr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  if (TWO_PORT) begin : g_1r1w
    txd_ram_1r1w #(
        .WIDTH        (WIDTH),
        .DEPTH        (DEPTH),
        .FLOP_MAX_BITS(FLOP_MAX_BITS)
    ) u_dut (
        .i_clk  (i_clk),
        .i_we   (we),
        .i_waddr(waddr),
        .i_wdata(wdata),
        .i_re   (re),
        .i_raddr(raddr),
        .o_rdata(rdata)
    );
  end else begin : g_1rw
    txd_ram_1rw #(
        .WIDTH        (WIDTH),
        .DEPTH        (DEPTH),
        .FLOP_MAX_BITS(FLOP_MAX_BITS)
    ) u_dut (
        .i_clk  (i_clk),
        .i_en   (en),
        .i_we   (we),
        .i_addr (waddr),
        .i_wdata(wdata),
        .o_rdata(rdata)
    );
  end

  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  bit check_pending;
  logic [WIDTH-1:0] expected;
  logic [AW-1:0] last_waddr;
  bit wrote_last;
  int reads_checked;
  int after_write;
  int collisions;
  bit read_last;
  bit read_seen;
  logic [WIDTH-1:0] rdata_last;
  int holds_checked;

  initial begin
    en = 1'b0;
    we = 1'b0;
    re = 1'b0;
    waddr = '0;
    raddr = '0;
    wdata = '0;
    o_errors = 0;
    o_covered = 1'b0;
    check_pending = 1'b0;
    last_waddr = '0;
    wrote_last = 1'b0;
    reads_checked = 0;
    after_write = 0;
    collisions = 0;
    read_last = 1'b0;
    read_seen = 1'b0;
    holds_checked = 0;
    for (int i = 0; i < DEPTH; i++) begin
      written[i] = 1'b0;
    end
  end

  function automatic void fail(string what);
    o_errors++;
    if (o_errors <= 10) begin
      $error("%s: %s", NAME, what);
    end
  endfunction

  // Pick the last written address often, to read right after writes
  function automatic logic [AW-1:0] pick_address();
    if ($urandom_range(2) == 0) begin
      return last_waddr;
    end
    return AW'($urandom_range(DEPTH - 1));
  endfunction

  always @(posedge i_clk) begin
    if (i_enable) begin
      logic reading;
      logic writing;
      logic [AW-1:0] read_address;

      // Check the word read in the last cycle
      if (check_pending) begin
        reads_checked++;
        if (rdata !== expected) begin
          fail($sformatf("read %h, expected %h", rdata, expected));
        end
      end

      // Check that the output holds after a cycle without a read
      if (read_seen && !read_last) begin
        holds_checked++;
        if (rdata !== rdata_last) begin
          fail($sformatf("output changed to %h without a read, held %h", rdata, rdata_last));
        end
      end
      rdata_last = rdata;

      // Update the model, reading before writing
      reading = TWO_PORT ? re : en && !we;
      read_seen |= read_last;
      read_last = reading;
      writing = TWO_PORT ? we : en && we;
      read_address = TWO_PORT ? raddr : waddr;
      check_pending = reading && written[read_address];
      if (check_pending) begin
        expected = model[read_address];
        if (wrote_last && read_address == last_waddr) begin
          after_write++;
        end
        if (writing && waddr == read_address) begin
          collisions++;
        end
      end
      wrote_last = writing;
      if (writing) begin
        model[waddr] = wdata;
        written[waddr] = 1'b1;
        last_waddr = waddr;
      end

      // Drive the next cycle
      en <= ($urandom_range(9) < 8);
      we <= ($urandom_range(1) == 0);
      re <= ($urandom_range(9) < 6);
      waddr <= pick_address();
      raddr <= pick_address();
      wdata <= WIDTH'($urandom);
      o_covered <= reads_checked > 100 && after_write > 10 && holds_checked > 10 && (!TWO_PORT || collisions > 10);
    end
  end

  // Report the counts at the end
  final begin
    if (i_enable) begin
      $display(
          "%s: %0d reads checked, %0d right after a write there, %0d same-address collisions, %0d holds",
          NAME, reads_checked, after_write, collisions, holds_checked);
    end
  end

endmodule
