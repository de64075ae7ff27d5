// Hot-row arbitration properties

module txd_hot_arb_props
  import txd_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [ NUM_LANES-1:0] i_valid,
    input class_t                i_bank       [NUM_LANES],
    input hot_addr_t             i_addr       [NUM_LANES],
    input logic [ HOT_BANKS-1:0] o_bank_valid,
    input hot_addr_t             o_bank_addr  [HOT_BANKS],
    input logic [ NUM_LANES-1:0] o_lane_served,
    input class_t                o_lane_bank  [NUM_LANES]
);

  // Requests of the previous cycle, which the registered outputs answer
  logic      [NUM_LANES-1:0] valid_r;
  class_t                    bank_r       [NUM_LANES];
  hot_addr_t                 addr_r       [NUM_LANES];
  logic                      live_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      live_r  <= 1'b0;
    end else begin
      valid_r <= i_valid;
      live_r  <= 1'b1;
    end
    bank_r <= i_bank;
    addr_r <= i_addr;
  end

  // Served lanes get the winner's word, the others asked for another word
  // of a bank that has a winner, and every winner is a served requester.
  logic [NUM_LANES-1:0] lane_ok;
  logic [HOT_BANKS-1:0] bank_ok;

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      lane_ok[l] = (o_lane_served[l] -> valid_r[l])
          && (!valid_r[l] || (o_bank_valid[bank_r[l]] && o_lane_bank[l] == bank_r[l]
              && (o_lane_served[l] == (o_bank_addr[bank_r[l]] == addr_r[l]))));
    end
    for (int b = 0; b < HOT_BANKS; b++) begin
      logic found;
      found = 1'b0;
      for (int l = 0; l < NUM_LANES; l++) begin
        if (valid_r[l] && bank_r[l] == CLASS_W'(b) && o_lane_served[l]
            && addr_r[l] == o_bank_addr[b]) begin
          found = 1'b1;
        end
      end
      bank_ok[b] = !o_bank_valid[b] || found;
    end
  end

`ifdef FORMAL
  // Hold reset in the first cycle
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  a_lanes :
  assert property (@(posedge i_clk) !i_rst_n || !live_r || lane_ok == '1);

  a_banks :
  assert property (@(posedge i_clk) !i_rst_n || !live_r || bank_ok == '1);

  c_broadcast :
  cover property (@(posedge i_clk) i_rst_n && live_r && o_lane_served == '1 && valid_r == '1
                  && bank_r[0] == bank_r[NUM_LANES-1]);

  c_conflict :
  cover property (@(posedge i_clk) i_rst_n && live_r && valid_r == '1 && o_lane_served != '1);
`else
  a_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) live_r |-> lane_ok == '1)
  else $error("txd_hot_arb_props: a lane was served another word, or lost a word it asked for");

  a_banks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) live_r |-> bank_ok == '1)
  else $error("txd_hot_arb_props: a bank winner is not a served requester");
`endif

endmodule

bind txd_hot_arb txd_hot_arb_props u_hot_arb_props (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_valid      (i_valid),
    .i_bank       (i_bank),
    .i_addr       (i_addr),
    .o_bank_valid (o_bank_valid),
    .o_bank_addr  (o_bank_addr),
    .o_lane_served(o_lane_served),
    .o_lane_bank  (o_lane_bank)
);
