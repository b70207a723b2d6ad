// One end of the pair: flow control, width control, lane striper and registers, wired as in the top level.

`include "rgl_defs.vh"

module ctrl_end #(
    parameter int LANES = 16
) (
    ctrl_end_if e
);

  wire [`RGL_COUNTERS-1:0] events;
  wire [15:0] replay_timer;
  wire [7:0] replay_limit;
  wire [15:0] nak_retry;
  wire [8:0] hold_room;
  wire [7:0] held_repeat;
  wire [7:0] bad_limit;
  wire ev_bad_retrain;
  wire wc_retrain_req;

  // The units of the receive and transmit datapaths are not here, so their events stay low.
  assign events[`RGL_CNT_TX_FLITS] = 1'b0;
  assign events[`RGL_CNT_TX_NOPS] = 1'b0;
  assign events[`RGL_CNT_RX_FLITS] = 1'b0;
  assign events[`RGL_CNT_CORRECTED] = 1'b0;
  assign events[`RGL_CNT_BAD] = 1'b0;
  assign events[`RGL_CNT_DUPLICATES] = 1'b0;
  assign events[`RGL_CNT_HELD] = 1'b0;
  assign events[`RGL_CNT_NAK_SENT] = 1'b0;
  assign events[`RGL_CNT_NAK_RECEIVED] = 1'b0;
  assign events[`RGL_CNT_NAK_IGNORED] = 1'b0;
  assign events[`RGL_CNT_SEL_RESENDS] = 1'b0;
  assign events[`RGL_CNT_GBN_RESENDS] = 1'b0;
  assign events[`RGL_CNT_TIMER_EXPIRIES] = 1'b0;
  assign events[`RGL_CNT_RETRAINS] = e.rg_retrain_req | ev_bad_retrain | wc_retrain_req;
  assign events[`RGL_CNT_L0P_DONE] = e.ev_l0p_done;
  assign events[`RGL_CNT_L0P_REJECTED] = e.ev_l0p_rejected;
  assign events[`RGL_CNT_L0P_ABANDONED] = e.ev_l0p_abandoned;
  assign events[`RGL_CNT_PROTOCOL_ERRORS] = e.ev_protocol;
  assign events[`RGL_CNT_LINK_DOWNS] = e.ev_link_down;
  assign events[`RGL_CNT_GBN_NAKS] = 1'b0;

  assign e.phy_retrain = e.fc_retrain_req | e.rg_retrain_req | wc_retrain_req;

  rgl_flow_control #(
      .LANES(LANES)
  ) u_flow_control (
      .clk           (e.clk),
      .rst_n         (e.rst_n),
      .phy_link_up   (e.phy_link_up),
      .phy_ready     (e.phy_ready),
      .init_timeout  (e.init_timeout),
      .bad_limit     (bad_limit),
      .s_tx_valid    (e.s_tx_valid),
      .s_tx_ready    (e.s_tx_ready),
      .s_tx_seg_valid(e.s_tx_seg_valid),
      .s_tx_start    (e.s_tx_start),
      .s_tx_class    (e.s_tx_class),
      .s_tx_length   (e.s_tx_length),
      .rx_lp_valid   (e.rx_lp_valid),
      .rx_good       (e.rx_good),
      .rx_lp         (e.rx_lp),
      .ret_hdr       (e.ret_hdr),
      .ret_data      (e.ret_data),
      .np_done       (e.np_done),
      .credit_ready  (e.credit_ready),
      .credit_pool   (e.credit_pool),
      .msg_valid     (e.fc_msg_valid),
      .msg           (e.fc_msg),
      .msg_taken     (e.fc_msg_taken),
      .link_state    (e.link_state),
      .link_active   (e.link_active),
      .link_reset    (e.link_reset),
      .retrain_req   (e.fc_retrain_req),
      .ev_bad_retrain(ev_bad_retrain),
      .ev_link_up    (e.ev_link_up),
      .ev_link_down  (e.ev_link_down),
      .ev_protocol   (e.ev_protocol)
  );

  rgl_width_ctrl #(
      .LANES(LANES)
  ) u_width_ctrl (
      .clk             (e.clk),
      .rst_n           (e.rst_n),
      .link_state      (e.link_state),
      .link_reset      (e.link_reset),
      .phy_ready       (e.phy_ready),
      .phy_lane_ready  (e.phy_lane_ready),
      .phy_lane_idle   (e.phy_lane_idle),
      .l0p_req         (e.l0p_req),
      .l0p_width       (e.l0p_width),
      .l0p_prio        (e.l0p_prio),
      .ack_limit       (e.l0p_ack_limit),
      .abandon_limit   (e.l0p_abandon_limit),
      .rx_lp_valid     (e.rx_lp_valid),
      .rx_good         (e.rx_good),
      .rx_lp           (e.rx_lp),
      .rx_flit_index   (e.rx_flit_index),
      .tx_flit_index   (e.tx_flit_index),
      .msg_valid       (e.wc_msg_valid),
      .msg             (e.wc_msg),
      .msg_taken       (e.wc_msg_taken),
      .tx_run          (e.tx_run),
      .tx_slot_start   (e.tx_slot_start),
      .tx_slot_end     (e.tx_slot_end),
      .tx_share        (e.tx_share),
      .tx_width        (e.tx_width),
      .rx_width        (e.rx_width),
      .rx_switch       (e.rx_switch),
      .width           (e.width),
      .l0p_state       (e.l0p_state),
      .l0p_outcome     (e.l0p_outcome),
      .ev_l0p_done     (e.ev_l0p_done),
      .ev_l0p_rejected (e.ev_l0p_rejected),
      .ev_l0p_abandoned(e.ev_l0p_abandoned),
      .retrain_req     (wc_retrain_req)
  );

  // RECEIVE BEATS TO FLITS
  // The small build's striper presents a flit as four 64-byte beats, the last one in R1. The
  // testbench checks whole flits in R1, so the first three beats are kept here.
  localparam int RxBits = LANES * `RGL_LANE_BITS;
  wire [RxBits-1:0] rx_beat_data;
  wire rx_beat_valid;
  wire [`RGL_BEAT_W-1:0] rx_beat_index;

  if (RxBits == `RGL_FLIT_BITS) begin : g_rx_flit
    assign e.rx_flit = rx_beat_data;
    assign e.rx_flit_valid = rx_beat_valid;
  end else begin : g_rx_beats
    logic [`RGL_FLIT_BITS-RxBits-1:0] early_q;
    always_ff @(posedge e.clk) begin
      if (rx_beat_valid && rx_beat_index != `RGL_BEAT_W'(`RGL_BEATS - 1))
        early_q[RxBits*rx_beat_index+:RxBits] <= rx_beat_data;
    end
    assign e.rx_flit = {rx_beat_data, early_q};
    assign e.rx_flit_valid = rx_beat_valid && rx_beat_index == `RGL_BEAT_W'(`RGL_BEATS - 1);
  end

  rgl_lane_stripe #(
      .LANES(LANES)
  ) u_lane_stripe (
      .clk          (e.clk),
      .rst_n        (e.rst_n),
      .phy_ready    (e.phy_ready),
      .tx_flit      (e.tx_flit),
      .tx_flit_valid(e.tx_flit_valid),
      .tx_share     (e.tx_flit_share),
      .tx_beat      (e.tx_beat),
      .tx_width     (e.tx_width),
      .phy_tx_data  (e.phy_tx_data),
      .phy_tx_valid (e.phy_tx_valid),
      .phy_rx_data  (e.phy_rx_data),
      .phy_rx_valid (e.phy_rx_valid),
      .rx_width     (e.rx_width),
      .rx_switch    (e.rx_switch),
      .rx_flit      (rx_beat_data),
      .rx_flit_valid(rx_beat_valid),
      .rx_beat      (rx_beat_index),
      .rx_flit_index(e.rx_flit_index),
      .tx_flit_index(e.tx_flit_index)
  );

  rgl_regs #(
      .LANES(LANES)
  ) u_regs (
      .clk              (e.clk),
      .rst_n            (e.rst_n),
      .s_apb_psel       (e.psel),
      .s_apb_penable    (e.penable),
      .s_apb_pwrite     (e.pwrite),
      .s_apb_paddr      (e.paddr),
      .s_apb_pwdata     (e.pwdata),
      .s_apb_pstrb      (e.pstrb),
      .s_apb_pprot      (3'b000),
      .s_apb_prdata     (e.prdata),
      .s_apb_pready     (e.pready),
      .s_apb_pslverr    (e.pslverr),
      .irq              (e.irq),
      .events           (events),
      .link_state       (e.link_state),
      .ev_link_up       (e.ev_link_up),
      .ev_link_down     (e.ev_link_down),
      .ev_bad_flit      (1'b0),
      .ev_replay        (1'b0),
      .ev_retrain       (e.rg_retrain_req | ev_bad_retrain | wc_retrain_req),
      .ev_l0p_done      (e.ev_l0p_done),
      .ev_l0p_fail      (e.ev_l0p_rejected | e.ev_l0p_abandoned),
      .ev_protocol      (e.ev_protocol),
      .phy_ready        (e.phy_ready),
      .width            (e.width),
      .l0p_state        (e.l0p_state),
      .l0p_outcome      (e.l0p_outcome),
      .replay_timer     (replay_timer),
      .replay_limit     (replay_limit),
      .nak_retry        (nak_retry),
      .hold_room        (hold_room),
      .held_repeat      (held_repeat),
      .bad_limit        (bad_limit),
      .l0p_ack_limit    (e.l0p_ack_limit),
      .l0p_abandon_limit(e.l0p_abandon_limit),
      .init_timeout     (e.init_timeout),
      .l0p_req          (e.l0p_req),
      .l0p_width        (e.l0p_width),
      .l0p_prio         (e.l0p_prio),
      .retrain_req      (e.rg_retrain_req)
  );

endmodule
