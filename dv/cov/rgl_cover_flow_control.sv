// Cover points of link state, init and credit flags, bound into every instance.

`include "rgl_defs.vh"

// a misspelt name in the bind below must fail, not become an implicit net
`default_nettype none

module rgl_cover_flow_control (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    phy_link_up,
    input wire  [`RGL_LINK_W-1:0] state,
    input wire  [`RGL_LINK_W-1:0] state_next,
    input wire                    answered,
    input wire                    rx_answer,
    input wire                    rx_init_flit,
    input wire                    rx_other_flit,
    input wire                    timeout_hit,
    input wire                    retrain_req,
    input wire                    s_tx_valid,
    input wire                    s_tx_ready,
    input wire  [2:0]             credit_ready,
    input wire  [2:0]             credit_pool
);

  wire down = state == `RGL_LINK_DOWN;
  wire init = state == `RGL_LINK_INIT;
  wire active = state == `RGL_LINK_ACTIVE;
  wire stays_active = active && state_next == `RGL_LINK_ACTIVE;

  logic [2:0] ready_prev;
  logic active_prev;

  always_ff @(posedge clk) begin
    ready_prev  <= credit_ready;
    active_prev <= active;
  end

  // INIT PATHS
  c_retrain_after_reset : cover property (@(posedge clk) disable iff (!rst_n) down && retrain_req);
  c_down_to_init :
  cover property (@(posedge clk) disable iff (!rst_n) down && state_next == `RGL_LINK_INIT);
  c_up_on_init_flit :
  cover property (@(posedge clk) disable iff (!rst_n) init && phy_link_up && rx_answer &&
      rx_init_flit);
  c_up_on_non_init_flit :
  cover property (@(posedge clk) disable iff (!rst_n) init && phy_link_up && rx_answer &&
      rx_other_flit);
  c_init_ignored_while_active :
  cover property (@(posedge clk) disable iff (!rst_n) active && phy_link_up && !answered &&
      rx_init_flit);

  // WAYS DOWN
  c_init_link_lost :
  cover property (@(posedge clk) disable iff (!rst_n) init && !phy_link_up);
  c_active_link_lost :
  cover property (@(posedge clk) disable iff (!rst_n) active && !phy_link_up);
  c_active_init_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) active && phy_link_up && !answered &&
      !rx_other_flit && timeout_hit);
  c_active_partner_reset :
  cover property (@(posedge clk) disable iff (!rst_n) active && phy_link_up && answered &&
      rx_init_flit);

  // CREDIT FLAGS, low again while the link stays active
  c_flag_low_posted :
  cover property (@(posedge clk) disable iff (!rst_n) active_prev && stays_active && ready_prev[0] &&
      !credit_ready[0]);
  c_flag_low_non_posted :
  cover property (@(posedge clk) disable iff (!rst_n) active_prev && stays_active && ready_prev[1] &&
      !credit_ready[1]);
  c_flag_low_completion :
  cover property (@(posedge clk) disable iff (!rst_n) active_prev && stays_active && ready_prev[2] &&
      !credit_ready[2]);
  c_flag_shared_posted :
  cover property (@(posedge clk) disable iff (!rst_n) credit_ready[0] && credit_pool[0]);
  c_flag_shared_completion :
  cover property (@(posedge clk) disable iff (!rst_n) credit_ready[2] && credit_pool[2]);

endmodule

bind rgl_flow_control rgl_cover_flow_control u_cover_flow_control (
    .clk          (clk),
    .rst_n        (rst_n),
    .phy_link_up  (phy_link_up),
    .state        (state_reg),
    .state_next   (state_next),
    .answered     (answered_reg),
    .rx_answer    (rx_answer),
    .rx_init_flit (rx_init_flit),
    .rx_other_flit(rx_other_flit),
    .timeout_hit  (timeout_hit),
    .retrain_req  (retrain_req),
    .s_tx_valid   (s_tx_valid),
    .s_tx_ready   (s_tx_ready),
    .credit_ready (credit_ready),
    .credit_pool  (credit_pool)
);

`default_nettype wire
