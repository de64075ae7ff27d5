// AXI4-Lite slave port

module txd_ctrl_axil
  import txd_pkg::*;
  import txd_ctrl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_open,

    // AXI4-Lite
    input  logic [  AXIL_ADDR_W-1:0] i_s_axil_awaddr,
    input  logic                     i_s_axil_awvalid,
    output logic                     o_s_axil_awready,
    input  logic [  AXIL_DATA_W-1:0] i_s_axil_wdata,
    input  logic [AXIL_DATA_W/8-1:0] i_s_axil_wstrb,
    input  logic                     i_s_axil_wvalid,
    output logic                     o_s_axil_wready,
    output logic [              1:0] o_s_axil_bresp,
    output logic                     o_s_axil_bvalid,
    input  logic                     i_s_axil_bready,
    input  logic [  AXIL_ADDR_W-1:0] i_s_axil_araddr,
    input  logic                     i_s_axil_arvalid,
    output logic                     o_s_axil_arready,
    output logic [  AXIL_DATA_W-1:0] o_s_axil_rdata,
    output logic [              1:0] o_s_axil_rresp,
    output logic                     o_s_axil_rvalid,
    input  logic                     i_s_axil_rready,

    // Register file
    output logic                     o_wr_valid,
    output logic [  AXIL_ADDR_W-1:0] o_wr_addr,
    output logic [  AXIL_DATA_W-1:0] o_wr_data,
    output logic [AXIL_DATA_W/8-1:0] o_wr_strb,
    input  logic                     i_wr_err,
    output logic                     o_rd_valid,
    output logic [  AXIL_ADDR_W-1:0] o_rd_addr,
    input  logic                     i_rd_valid,
    input  logic [  AXIL_DATA_W-1:0] i_rd_data,
    input  logic                     i_rd_err
);

  logic                     wr_pending_r;
  logic [  AXIL_ADDR_W-1:0] wr_addr_r;
  logic [  AXIL_DATA_W-1:0] wr_data_r;
  logic [AXIL_DATA_W/8-1:0] wr_strb_r;
  logic                     bvalid_r;
  logic [              1:0] bresp_r;
  logic                     wr_take;

  logic                     rd_pending_r;
  logic                     rd_wait_r;
  logic [  AXIL_ADDR_W-1:0] rd_addr_r;
  logic                     rvalid_r;
  logic [              1:0] rresp_r;
  logic [  AXIL_DATA_W-1:0] rdata_r;
  logic                     rd_take;

  // Take address and data of a write together
  assign wr_take = i_open && i_s_axil_awvalid && i_s_axil_wvalid && !wr_pending_r && !bvalid_r;
  assign o_s_axil_awready = wr_take;
  assign o_s_axil_wready = wr_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_pending_r <= 1'b0;
      bvalid_r     <= 1'b0;
      bresp_r      <= AXI_RESP_OKAY;
    end else begin
      wr_pending_r <= wr_take;
      if (wr_pending_r) begin
        bvalid_r <= 1'b1;
        bresp_r  <= i_wr_err ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      end else if (i_s_axil_bready) begin
        bvalid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (wr_take) begin
      wr_addr_r <= i_s_axil_awaddr;
      wr_data_r <= i_s_axil_wdata;
      wr_strb_r <= i_s_axil_wstrb;
    end
  end

  assign o_wr_valid = wr_pending_r;
  assign o_wr_addr = wr_addr_r;
  assign o_wr_data = wr_data_r;
  assign o_wr_strb = wr_strb_r;
  assign o_s_axil_bvalid = bvalid_r;
  assign o_s_axil_bresp = bresp_r;

  // Take one read at a time
  assign rd_take = i_open && i_s_axil_arvalid && !rd_pending_r && !rd_wait_r && !rvalid_r;
  assign o_s_axil_arready = rd_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_pending_r <= 1'b0;
      rd_wait_r    <= 1'b0;
      rvalid_r     <= 1'b0;
      rresp_r      <= AXI_RESP_OKAY;
      rdata_r      <= '0;
    end else begin
      rd_pending_r <= rd_take;
      if (rd_pending_r) begin
        rd_wait_r <= 1'b1;
      end else if (i_rd_valid) begin
        rd_wait_r <= 1'b0;
      end
      if (i_rd_valid && rd_wait_r) begin
        rvalid_r <= 1'b1;
        rresp_r  <= i_rd_err ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
        rdata_r  <= i_rd_err ? '0 : i_rd_data;
      end else if (i_s_axil_rready) begin
        rvalid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_take) begin
      rd_addr_r <= i_s_axil_araddr;
    end
  end

  assign o_rd_valid = rd_pending_r;
  assign o_rd_addr = rd_addr_r;
  assign o_s_axil_rvalid = rvalid_r;
  assign o_s_axil_rresp = rresp_r;
  assign o_s_axil_rdata = rdata_r;

`ifndef SYNTHESIS
  // Responses hold until taken
  a_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_s_axil_bvalid && !i_s_axil_bready |=> o_s_axil_bvalid && $stable(
      o_s_axil_bresp
  ))
  else $error("txd_ctrl_axil: B changed before BREADY");
  a_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_s_axil_rvalid && !i_s_axil_rready |=> o_s_axil_rvalid && $stable(
      {o_s_axil_rresp, o_s_axil_rdata}
  ))
  else $error("txd_ctrl_axil: R changed before RREADY");

  // One read and one write in flight
  a_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {rd_pending_r, rd_wait_r, rvalid_r}
  ))
  else $error("txd_ctrl_axil: more than one read in flight");
  a_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(wr_pending_r && bvalid_r))
  else $error("txd_ctrl_axil: more than one write in flight");
  a_rd_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> rd_wait_r)
  else $error("txd_ctrl_axil: read data without a read");

  // Closed until open
  a_closed :
  assert property (@(posedge i_clk) !i_open |-> !o_s_axil_awready && !o_s_axil_wready &&
      !o_s_axil_arready)
  else $error("txd_ctrl_axil: request taken before ready");
`endif

endmodule
