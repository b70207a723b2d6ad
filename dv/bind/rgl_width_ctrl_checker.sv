// Assertions on transmit framing, lane power and L0p messages, bound into rgl_width_ctrl.

`include "rgl_defs.vh"

module rgl_width_ctrl_checker #(
    parameter LANES = 16
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [ `RGL_LINK_W-1:0] link_state,
    input logic                    link_reset,
    input logic                    phy_ready,
    input logic [       LANES-1:0] phy_lane_idle,
    input logic                    msg_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [  `RGL_MSG_W-1:0] msg,               // the epoch bit is not checked here
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                    msg_taken,
    input logic [ `RGL_FIDX_W-1:0] tx_flit_index,
    input logic                    tx_run,
    input logic                    tx_slot_start,
    input logic                    tx_slot_end,
    input logic [             3:0] tx_share,
    input logic [`RGL_WIDTH_W-1:0] tx_width,
    input logic [             2:0] l0p_state,
    input logic                    ev_l0p_done,
    input logic                    ev_l0p_abandoned,
    input logic                    retrain_req,
    input logic [            15:0] ack_limit,
    input logic                    rx_lp_valid,
    input logic                    rx_good,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [   `RGL_LP_W-1:0] rx_lp              // only the count and message are used
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam integer BEATS_FULL = 16 / LANES;
  wire [4:0] beats = 5'(BEATS_FULL << tx_width);
  wire [LANES-1:0] used = {LANES{1'b1}} >> (LANES - (LANES >> tx_width));

  // FRAMING
  a_width_legal :
  assert property (@(posedge clk) disable iff (!rst_n) (LANES >> tx_width) >= 1);

  a_start_at_share_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_run |-> tx_slot_start == (tx_share == 4'd0));

  a_end_at_last_share :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_run |-> tx_slot_end == ({1'b0, tx_share} == beats - 5'd1));

  a_marks_only_running :
  assert property (@(posedge clk) disable iff (!rst_n) !tx_run |-> !tx_slot_start && !tx_slot_end);

  // Inside a slot the shares follow one another at one width and the slot never stops.
  a_slot_continues :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_run && !tx_slot_end |=>
      tx_run && !tx_slot_start && tx_share == $past(
      tx_share
  ) + 4'd1 && $stable(
      tx_width
  ));

  a_slot_follows_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_run && tx_slot_end |=> !tx_run || tx_slot_start);

  a_no_slot_without_phy :
  assert property (@(posedge clk) disable iff (!rst_n) tx_slot_start |-> $past(phy_ready));

  // A slot with phy_ready low in any of its share cycles is followed by an idle cycle, so the
  // framing restarts at full width and index 0 even after a retraining shorter than the slot.
  logic low_in_slot_reg;
  wire low_in_slot = (!tx_slot_start && low_in_slot_reg) || !phy_ready;
  always_ff @(posedge clk) low_in_slot_reg <= low_in_slot;

  a_idle_after_low_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_run && tx_slot_end && low_in_slot |=> !tx_run);

  a_full_width_every_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_run && tx_width == `RGL_WIDTH_FULL && LANES == 16 |-> tx_slot_start && tx_slot_end);

  a_full_after_retrain :
  assert property (@(posedge clk) disable iff (!rst_n) tx_slot_start && $past(
      rst_n && !tx_run
  ) |-> tx_width == `RGL_WIDTH_FULL);

  // LANES
  a_used_lanes_awake :
  assert property (@(posedge clk) disable iff (!rst_n) (phy_lane_idle & used) == '0);

  // A beat reaches phy_tx_data three cycles after its share, so its lanes stay awake until then.
  logic [`RGL_WIDTH_W-1:0] width_d1, width_d2, width_d3;
  logic [2:0] run_d;
  always_ff @(posedge clk) begin
    width_d1 <= tx_width;
    width_d2 <= width_d1;
    width_d3 <= width_d2;
    run_d <= rst_n ? {run_d[1:0], 1'b1} : 3'b000;
  end
  wire [LANES-1:0] beat_lanes = ({LANES{1'b1}} >> (LANES - (LANES >> width_d1))) |
      ({LANES{1'b1}} >> (LANES - (LANES >> width_d2))) |
      ({LANES{1'b1}} >> (LANES - (LANES >> width_d3)));

  a_beat_lanes_awake :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_d == 3'b111 |-> (phy_lane_idle & beat_lanes) == '0);

  a_lanes_awake_in_reset :
  assert property (@(posedge clk) !rst_n |=> phy_lane_idle == '0);

  // MESSAGES AND EVENTS
  // A message stays until taken, unless the change it belongs to is cancelled or an answer
  // is dropped at the partner's limit.
  a_message_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      msg_valid && !msg_taken && phy_ready && link_state == `RGL_LINK_ACTIVE && !link_reset &&
      l0p_state != 3'd2 |=> msg_valid);

  // The announced index leads the flit that carries it by 256 cycles of flits at the width in
  // force; that flit's index is the striper's count in the cycle the message is taken.
  wire [`RGL_FIDX_W-1:0] lead = `RGL_FIDX_W'(256 / beats);
  a_announce_lead :
  assert property (@(posedge clk) disable iff (!rst_n)
      msg_valid && msg_taken && msg[`RGL_L0P_OP] == `RGL_L0P_OP_ANNOUNCE |->
      msg[`RGL_L0P_INDEX] == `RGL_FIDX_W'(tx_flit_index + lead));

  a_message_l0p :
  assert property (@(posedge clk) disable iff (!rst_n)
      msg_valid |-> msg[`RGL_MSG_KIND] == `RGL_KIND_CTRL && msg[`RGL_MSG_SUB] == `RGL_SUB_L0P &&
      !msg[10] && (LANES >> msg[`RGL_L0P_WIDTH]) >= 1 &&
      (msg[`RGL_L0P_OP] == `RGL_L0P_OP_REQ || !msg[`RGL_L0P_PRIO]));

  // An ack or reject leaves no later than L0P_ACK_LIMIT cycles after the request it answers took
  // effect: it is sent send_delay cycles after it is taken (two at x1, else one, and three more
  // on the small build), at the width of the share in T3, two cycles behind the framing.
  wire [`RGL_MSG_W-1:0] rx_msg = rx_lp[`RGL_LP_MSG];
  wire rx_request = rx_lp_valid && rx_good && rx_lp[`RGL_LP_COUNT] <= 6'd59 &&
      link_state == `RGL_LINK_ACTIVE && rx_msg[`RGL_MSG_KIND] == `RGL_KIND_CTRL &&
      rx_msg[`RGL_MSG_SUB] == `RGL_SUB_L0P && rx_msg[`RGL_L0P_OP] == `RGL_L0P_OP_REQ;
  wire answer_taken = msg_valid && msg_taken && (msg[`RGL_L0P_OP] == `RGL_L0P_OP_ACK ||
      msg[`RGL_L0P_OP] == `RGL_L0P_OP_REJECT);
  logic [`RGL_WIDTH_W-1:0] width_t2;
  logic [`RGL_WIDTH_W-1:0] width_t3;
  always_ff @(posedge clk) begin
    width_t2 <= tx_width;
    width_t3 <= width_t2;
  end
  wire [16:0] send_delay = (((LANES >> width_t3) == 1) ? 17'd2 : 17'd1) +
      ((LANES >= 16) ? 17'd0 : 17'd3);
  // A request that arrives while one is being answered (L0p state 2) is not answered, so the
  // answer belongs to the last request before that state.
  logic request_seen;
  logic [16:0] since_request;  // cycles since that request took effect
  always_ff @(posedge clk) begin
    if (!rst_n || !phy_ready || link_state != `RGL_LINK_ACTIVE) begin
      request_seen  <= 1'b0;
      since_request <= 17'd0;
    end else if (rx_request && l0p_state != 3'd2) begin
      request_seen  <= 1'b1;
      since_request <= 17'd1;
    end else if (since_request != 17'h1ffff) begin
      since_request <= since_request + 17'd1;
    end
  end

  a_answer_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) answer_taken |-> request_seen);

  a_answer_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      answer_taken |-> since_request + send_delay <= {1'b0, ack_limit});

  a_events_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(ev_l0p_done && ev_l0p_abandoned));

  // LINK EXIT
  // Every change ends at an exit from active, and no transmit switch is made after it.
  a_idle_without_link :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_state != `RGL_LINK_ACTIVE |=> l0p_state == 3'd0);

  a_no_switch_after_exit :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_run && $past(rst_n && tx_run) && link_state != `RGL_LINK_ACTIVE &&
      $past(link_state) != `RGL_LINK_ACTIVE |-> tx_width == $past(tx_width));

  a_retrain_after_exit :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && retrain_req |-> $past(link_reset && phy_ready));

  a_idle_without_phy :
  assert property (@(posedge clk) disable iff (!rst_n) !phy_ready |=> l0p_state == 3'd0);

endmodule

bind rgl_width_ctrl rgl_width_ctrl_checker #(
    .LANES(LANES)
) u_width_ctrl_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .link_state      (link_state),
    .link_reset      (link_reset),
    .phy_ready       (phy_ready),
    .phy_lane_idle   (phy_lane_idle),
    .msg_valid       (msg_valid),
    .msg             (msg),
    .msg_taken       (msg_taken),
    .tx_flit_index   (tx_flit_index),
    .tx_run          (tx_run),
    .tx_slot_start   (tx_slot_start),
    .tx_slot_end     (tx_slot_end),
    .tx_share        (tx_share),
    .tx_width        (tx_width),
    .l0p_state       (l0p_state),
    .ev_l0p_done     (ev_l0p_done),
    .ev_l0p_abandoned(ev_l0p_abandoned),
    .retrain_req     (retrain_req),
    .ack_limit       (ack_limit),
    .rx_lp_valid     (rx_lp_valid),
    .rx_good         (rx_good),
    .rx_lp           (rx_lp)
);
