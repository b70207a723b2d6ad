// Cover points of the L0p width changes, bound into every instance.

`include "rgl_defs.vh"

// a misspelt name in the bind below must fail, not become an implicit net
`default_nettype none

module rgl_cover_width_ctrl (
    input wire                     clk,
    input wire                     rst_n,
    input wire  [2:0]              state,
    input wire  [`RGL_WIDTH_W-1:0] target,
    input wire  [`RGL_WIDTH_W-1:0] width,
    input wire                     prio,
    input wire                     switch_now,
    input wire                     at_switch_point,
    input wire                     rx_req,
    input wire  [`RGL_WIDTH_W-1:0] rx_code,
    input wire                     rx_prio,
    input wire                     req_sent,
    input wire                     request_taken,
    input wire                     late_ack,
    input wire                     ev_l0p_done,
    input wire                     ev_l0p_rejected,
    input wire                     ev_l0p_abandoned
);

  // as in the width control
  localparam [2:0] ST_REQUEST = 3'd1;
  localparam [2:0] ST_ANNOUNCE = 3'd4;

  wire crossing = state == ST_REQUEST && rx_req && (req_sent || request_taken);

  // SWITCHES, to each width and back to full
  c_switch_full :
  cover property (@(posedge clk) disable iff (!rst_n) switch_now && target == `RGL_WIDTH_FULL);
  c_switch_half :
  cover property (@(posedge clk) disable iff (!rst_n) switch_now && target == `RGL_WIDTH_HALF);
  c_switch_quarter :
  cover property (@(posedge clk) disable iff (!rst_n) switch_now && target == `RGL_WIDTH_QUARTER);
  c_switch_eighth :
  cover property (@(posedge clk) disable iff (!rst_n) switch_now && target == `RGL_WIDTH_EIGHTH);

  // OUTCOMES
  c_done : cover property (@(posedge clk) disable iff (!rst_n) ev_l0p_done);
  c_rejected : cover property (@(posedge clk) disable iff (!rst_n) ev_l0p_rejected);
  c_abandoned : cover property (@(posedge clk) disable iff (!rst_n) ev_l0p_abandoned);
  c_done_shrink :
  cover property (@(posedge clk) disable iff (!rst_n) ev_l0p_done && width != `RGL_WIDTH_FULL);
  c_done_grow :
  cover property (@(posedge clk) disable iff (!rst_n) ev_l0p_done && width == `RGL_WIDTH_FULL);

  // CROSSING REQUESTS
  c_crossing_same_priority :
  cover property (@(posedge clk) disable iff (!rst_n) crossing && target != rx_code &&
      prio == rx_prio);
  c_crossing_priority_decides :
  cover property (@(posedge clk) disable iff (!rst_n) crossing && target != rx_code &&
      prio != rx_prio);
  c_crossing_same_width :
  cover property (@(posedge clk) disable iff (!rst_n) crossing && target == rx_code);

  // ANNOUNCEMENTS
  c_announce_again :
  cover property (@(posedge clk) disable iff (!rst_n) state == ST_ANNOUNCE && at_switch_point &&
      !switch_now);
  c_late_ack : cover property (@(posedge clk) disable iff (!rst_n) late_ack);

endmodule

bind rgl_width_ctrl rgl_cover_width_ctrl u_cover_width_ctrl (
    .clk             (clk),
    .rst_n           (rst_n),
    .state           (state_reg),
    .target          (target_reg),
    .width           (width),
    .prio            (prio_reg),
    .switch_now      (switch_now),
    .at_switch_point (at_switch_point),
    .rx_req          (rx_req),
    .rx_code         (rx_code),
    .rx_prio         (rx_prio),
    .req_sent        (req_sent_reg),
    .request_taken   (request_taken),
    .late_ack        (late_ack),
    .ev_l0p_done     (ev_l0p_done),
    .ev_l0p_rejected (ev_l0p_rejected),
    .ev_l0p_abandoned(ev_l0p_abandoned)
);

`default_nettype wire
