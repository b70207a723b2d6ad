// Redgum-LL flit-mode link layer, one port.

`include "rgl_defs.vh"

module rgl_link #(
    parameter LANES = 16
) (
    input wire clk,
    input wire rst_n,

    // CLIENT TRANSMIT
    input  wire                          s_tx_valid,
    output wire                          s_tx_ready,
    input  wire [(LANES/2)*`RGL_SEG_BITS-1:0] s_tx_data,
    input  wire [(LANES/2)-1:0]           s_tx_seg_valid,
    input  wire [(LANES/2)-1:0]           s_tx_start,
    input  wire [(LANES/2)-1:0]           s_tx_end,
    input  wire [(LANES/2)*3-1:0]         s_tx_offset,
    input  wire [(LANES/2)*3-1:0]         s_tx_empty,
    input  wire [(LANES/2)*`RGL_CLASS_W-1:0] s_tx_class,
    input  wire [(LANES/2)*`RGL_LEN_W-1:0] s_tx_length,
    output wire [2:0]                    s_tx_credit_ready,

    // CLIENT RECEIVE
    output wire                          m_rx_valid,
    input  wire                          m_rx_ready,
    output wire [(LANES/2)*`RGL_SEG_BITS-1:0] m_rx_data,
    output wire [(LANES/2)-1:0]           m_rx_seg_valid,
    output wire [(LANES/2)-1:0]           m_rx_start,
    output wire [(LANES/2)-1:0]           m_rx_end,
    output wire [(LANES/2)*3-1:0]         m_rx_offset,
    output wire [(LANES/2)*3-1:0]         m_rx_empty,
    output wire [(LANES/2)*`RGL_CLASS_W-1:0] m_rx_class,
    output wire [(LANES/2)*`RGL_LEN_W-1:0] m_rx_length,
    output wire [(LANES/2)-1:0]           m_rx_abort,
    input  wire                          m_rx_np_done,

    // PHY
    output wire [LANES*`RGL_LANE_BITS-1:0] phy_tx_data,
    output wire                          phy_tx_valid,
    input  wire [LANES*`RGL_LANE_BITS-1:0] phy_rx_data,
    input  wire                          phy_rx_valid,
    input  wire                          phy_link_up,
    input  wire                          phy_ready,
    output wire                          phy_retrain,
    output wire [LANES-1:0]              phy_lane_idle,
    input  wire [LANES-1:0]              phy_lane_ready,

    // REGISTERS
    input  wire                          s_apb_psel,
    input  wire                          s_apb_penable,
    input  wire                          s_apb_pwrite,
    input  wire [`RGL_APB_AW-1:0]        s_apb_paddr,
    input  wire [31:0]                   s_apb_pwdata,
    input  wire [3:0]                    s_apb_pstrb,
    input  wire [2:0]                    s_apb_pprot,
    output wire [31:0]                   s_apb_prdata,
    output wire                          s_apb_pready,
    output wire                          s_apb_pslverr,
    output wire                          irq
);

  // LINK STATE
  wire [`RGL_LINK_W-1:0] fc_link_state;
  wire                   fc_link_active;
  wire                   fc_link_reset;          // one cycle, discard link state
  wire                   fc_retrain_req;

  // CONFIGURATION
  wire [15:0]            rg_replay_timer;
  wire [7:0]             rg_replay_limit;
  wire [15:0]            rg_nak_retry;
  wire [8:0]             rg_hold_room;
  wire [7:0]             rg_held_repeat;
  wire [7:0]             rg_bad_limit;
  wire [15:0]            rg_l0p_ack_limit;
  wire [15:0]            rg_l0p_abandon_limit;
  wire [15:0]            rg_init_timeout;
  wire                   rg_l0p_req;             // one cycle
  wire [`RGL_WIDTH_W-1:0] rg_l0p_width;
  wire                   rg_l0p_prio;
  wire                   rg_retrain_req;         // one cycle

  // TRANSMIT FRAMING, aligned with placement
  wire                   wc_tx_run;
  wire                   wc_tx_slot_start;
  wire                   wc_tx_slot_end;
  wire [3:0]             wc_tx_share;
  wire [`RGL_WIDTH_W-1:0] wc_tx_width;

  // PACKER
  // The small build's transmit units pass 16-word beats instead of flits.
  localparam TX_WORDS_BITS = (LANES >= 16) ? `RGL_PAY_BITS : `RGL_BEAT_BITS;

  wire [TX_WORDS_BITS-1:0] pk_flit_words;        // flit or beat register
  wire [`RGL_COUNT_W-1:0] pk_flit_count;
  wire                   pk_share_valid;
  wire [3:0]             pk_share;
  wire                   pk_flit_done;           // last share of a slot is in
  wire [`RGL_BEAT_W-1:0] pk_beat;                // small build, beat of the share
  wire                   pk_beat_done;           // small build, the share completes its beat
  wire                   pk_beat_early;          // small build, x1: the beat is protected in T2

  // REPLAY
  wire                   rp_slot_new;            // slot given to new data
  wire                   rp_row_free;
  wire                   rp_out_valid;           // T3
  wire                   rp_out_resend;
  wire                   rp_out_payload;
  wire [`RGL_SEQ_W-1:0]  rp_out_seq;
  wire [TX_WORDS_BITS-1:0] rp_out_words;
  wire [`RGL_COUNT_W-1:0] rp_out_count;
  wire [63:0]            rp_out_crc;
  wire [47:0]            rp_out_parity;
  wire [3:0]             rp_out_share;
  wire                   rp_retrain_req;
  wire                   rp_ev_sel_resend;
  wire                   rp_ev_gbn_resend;
  wire                   rp_ev_nak_received;
  wire                   rp_ev_nak_ignored;
  wire                   rp_ev_timer_expiry;
  wire                   rp_ev_retrain;

  // TX PROTECT
  wire [63:0]            tp_pay_crc;             // T2, terms of the payload region
  wire [47:0]            tp_pay_parity;
  wire [LANES*`RGL_LANE_BITS-1:0] tp_flit;       // T3, protected flit (large build)
  wire [LANES*`RGL_LANE_BITS-1:0] tp_beat;       // small build, T4, protected beat
  wire                   tp_flit_valid;
  wire [3:0]             tp_share;
  wire                   tp_sq_msg_taken;
  wire                   tp_wc_msg_taken;
  wire                   tp_fc_msg_taken;
  wire                   tp_ev_tx_flit;
  wire                   tp_ev_tx_nop;

  // RECEIVE WIDTHS
  // A flit reaches the FEC whole on the large build and in 64-byte beats on the small build,
  // and goes on from there as its payload words or as beats.
  localparam RX_BITS = LANES * `RGL_LANE_BITS;
  localparam RX_WORDS_BITS = (LANES >= 16) ? `RGL_PAY_BITS : `RGL_BEAT_BITS;

  // LANE STRIPE, receive side
  wire [RX_BITS-1:0]     ls_rx_flit;             // R1, beat 3 on the small build
  wire                   ls_rx_flit_valid;
  wire [`RGL_BEAT_W-1:0] ls_rx_beat;
  wire [`RGL_FIDX_W-1:0] ls_rx_flit_index;
  wire [`RGL_FIDX_W-1:0] ls_tx_flit_index;

  // RX FEC
  wire [RX_WORDS_BITS-1:0] fe_flit_words;        // R2, corrected, beat b in R2+b
  wire [`RGL_BEAT_W-1:0] fe_flit_beat;
  wire                   fe_lead_valid;          // R2, small build
  wire [`RGL_BEAT_W-1:0] fe_lead_beat;
  wire [`RGL_BEAT_BITS-1:0] fe_lead_words;
  wire [`RGL_COUNT_W-1:0] fe_flit_count;
  wire                   fe_flit_valid;
  wire                   fe_lp_valid;            // R4, a flit was checked
  wire                   fe_good;
  wire [`RGL_LP_W-1:0]   fe_lp;
  wire                   fe_ev_corrected;
  wire                   fe_ev_bad;

  // SEQUENCER
  wire                   sq_upk_valid;           // R2, a beat a cycle on the small build
  wire [RX_WORDS_BITS-1:0] sq_upk_words;
  wire [`RGL_BEAT_W-1:0] sq_upk_beat;
  wire [`RGL_COUNT_W-1:0] sq_upk_count;
  wire                   sq_upk_deliver;         // R4, for the flit given at R2
  // lead beat of an arrival whose beat 0 is all zero, small build
  wire                   sq_upk_lead_valid;      // R2
  wire [`RGL_BEAT_W-1:0] sq_upk_lead_beat;
  wire [`RGL_BEAT_BITS-1:0] sq_upk_lead_words;
  wire [`RGL_SEQ_W-1:0]  sq_ack;
  wire                   sq_msg_valid;
  wire [`RGL_MSG_W-1:0]  sq_msg;
  wire                   sq_ev_duplicate;
  wire                   sq_ev_held;
  wire                   sq_ev_nak_sent;
  wire                   sq_ev_gbn_nak;
  wire                   sq_ev_rx_flit;

  // UNPACKER
  wire [`RGL_POOLS*4-1:0] up_ret_hdr;
  wire [`RGL_POOLS*12-1:0] up_ret_data;
  wire                   up_ev_protocol;

  // FLOW CONTROL
  wire [2:0]             fc_credit_ready;
  wire [2:0]             fc_credit_pool;
  wire                   fc_msg_valid;
  wire [`RGL_MSG_W-1:0]  fc_msg;
  wire                   fc_ev_link_up;
  wire                   fc_ev_link_down;
  wire                   fc_ev_protocol;
  wire                   fc_ev_bad_retrain;

  // WIDTH CONTROL
  wire                   wc_msg_valid;
  wire [`RGL_MSG_W-1:0]  wc_msg;
  wire [`RGL_WIDTH_W-1:0] wc_rx_width;
  wire                   wc_rx_switch;
  wire [`RGL_WIDTH_W-1:0] wc_width;
  wire [2:0]             wc_l0p_state;
  wire [1:0]             wc_l0p_outcome;
  wire                   wc_ev_l0p_done;
  wire                   wc_ev_l0p_rejected;
  wire                   wc_ev_l0p_abandoned;
  wire                   wc_retrain_req;         // one cycle, link exit during a change

  // EVENTS TO COUNTERS
  wire [`RGL_COUNTERS-1:0] events;

  assign s_tx_credit_ready = fc_credit_ready;
  assign phy_retrain = fc_retrain_req | rp_retrain_req | rg_retrain_req | wc_retrain_req;

  assign events[`RGL_CNT_TX_FLITS] = tp_ev_tx_flit;
  assign events[`RGL_CNT_TX_NOPS] = tp_ev_tx_nop;
  assign events[`RGL_CNT_RX_FLITS] = sq_ev_rx_flit;
  assign events[`RGL_CNT_CORRECTED] = fe_ev_corrected;
  assign events[`RGL_CNT_BAD] = fe_ev_bad;
  assign events[`RGL_CNT_DUPLICATES] = sq_ev_duplicate;
  assign events[`RGL_CNT_HELD] = sq_ev_held;
  assign events[`RGL_CNT_NAK_SENT] = sq_ev_nak_sent;
  assign events[`RGL_CNT_NAK_RECEIVED] = rp_ev_nak_received;
  assign events[`RGL_CNT_NAK_IGNORED] = rp_ev_nak_ignored;
  assign events[`RGL_CNT_SEL_RESENDS] = rp_ev_sel_resend;
  assign events[`RGL_CNT_GBN_RESENDS] = rp_ev_gbn_resend;
  assign events[`RGL_CNT_TIMER_EXPIRIES] = rp_ev_timer_expiry;
  assign events[`RGL_CNT_RETRAINS] = rp_ev_retrain | rg_retrain_req | fc_ev_bad_retrain |
      wc_retrain_req;
  assign events[`RGL_CNT_L0P_DONE] = wc_ev_l0p_done;
  assign events[`RGL_CNT_L0P_REJECTED] = wc_ev_l0p_rejected;
  assign events[`RGL_CNT_L0P_ABANDONED] = wc_ev_l0p_abandoned;
  assign events[`RGL_CNT_PROTOCOL_ERRORS] = fc_ev_protocol | up_ev_protocol;
  assign events[`RGL_CNT_LINK_DOWNS] = fc_ev_link_down;
  assign events[`RGL_CNT_GBN_NAKS] = sq_ev_gbn_nak;

  // TRANSMIT PATH
  rgl_tx_packer #(
      .LANES(LANES)
  ) u_tx_packer (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_tx_valid       (s_tx_valid),
      .s_tx_ready       (s_tx_ready),
      .s_tx_data        (s_tx_data),
      .s_tx_seg_valid   (s_tx_seg_valid),
      .s_tx_start       (s_tx_start),
      .s_tx_end         (s_tx_end),
      .s_tx_offset      (s_tx_offset),
      .s_tx_empty       (s_tx_empty),
      .s_tx_class       (s_tx_class),
      .s_tx_length      (s_tx_length),
      .credit_ready     (fc_credit_ready),
      .credit_pool      (fc_credit_pool),
      .link_active      (fc_link_active),
      .link_reset       (fc_link_reset),
      .row_free         (rp_row_free),
      .tx_run           (wc_tx_run),
      .tx_slot_start    (wc_tx_slot_start),
      .tx_slot_end      (wc_tx_slot_end),
      .tx_share         (wc_tx_share),
      .tx_width         (wc_tx_width),
      .slot_new         (rp_slot_new),
      .flit_words       (pk_flit_words),
      .flit_count       (pk_flit_count),
      .share_valid      (pk_share_valid),
      .share            (pk_share),
      .flit_done        (pk_flit_done),
      .beat             (pk_beat),
      .beat_done        (pk_beat_done),
      .beat_early       (pk_beat_early)
  );

  rgl_replay #(
      .LANES(LANES)
  ) u_replay (
      .clk              (clk),
      .rst_n            (rst_n),
      .link_state       (fc_link_state),
      .link_reset       (fc_link_reset),
      .phy_ready        (phy_ready),
      .replay_timer     (rg_replay_timer),
      .replay_limit     (rg_replay_limit),
      .tx_run           (wc_tx_run),
      .tx_slot_start    (wc_tx_slot_start),
      .tx_slot_end      (wc_tx_slot_end),
      .tx_share         (wc_tx_share),
      .slot_new         (rp_slot_new),
      .row_free         (rp_row_free),
      .pk_flit_words    (pk_flit_words),
      .pk_flit_count    (pk_flit_count),
      .pk_share_valid   (pk_share_valid),
      .pk_share         (pk_share),
      .pk_flit_done     (pk_flit_done),
      .pk_beat          (pk_beat),
      .pk_beat_done     (pk_beat_done),
      .pk_beat_early    (pk_beat_early),
      .pay_crc          (tp_pay_crc),
      .pay_parity       (tp_pay_parity),
      .rx_lp_valid      (fe_lp_valid),
      .rx_good          (fe_good),
      .rx_lp            (fe_lp),
      .out_valid        (rp_out_valid),
      .out_resend       (rp_out_resend),
      .out_payload      (rp_out_payload),
      .out_seq          (rp_out_seq),
      .out_words        (rp_out_words),
      .out_count        (rp_out_count),
      .out_crc          (rp_out_crc),
      .out_parity       (rp_out_parity),
      .out_share        (rp_out_share),
      .retrain_req      (rp_retrain_req),
      .ev_sel_resend    (rp_ev_sel_resend),
      .ev_gbn_resend    (rp_ev_gbn_resend),
      .ev_nak_received  (rp_ev_nak_received),
      .ev_nak_ignored   (rp_ev_nak_ignored),
      .ev_timer_expiry  (rp_ev_timer_expiry),
      .ev_retrain       (rp_ev_retrain)
  );

  rgl_tx_protect #(
      .LANES(LANES)
  ) u_tx_protect (
      .clk              (clk),
      .rst_n            (rst_n),
      .link_state       (fc_link_state),
      .pk_flit_words    (pk_flit_words),
      .pk_flit_count    (pk_flit_count),
      .pk_share_valid   (pk_share_valid),
      .pk_share         (pk_share),
      .pk_flit_done     (pk_flit_done),
      .pk_beat          (pk_beat),
      .pk_beat_done     (pk_beat_done),
      .pk_beat_early    (pk_beat_early),
      .pay_crc          (tp_pay_crc),
      .pay_parity       (tp_pay_parity),
      .rp_valid         (rp_out_valid),
      .rp_resend        (rp_out_resend),
      .rp_payload       (rp_out_payload),
      .rp_seq           (rp_out_seq),
      .rp_words         (rp_out_words),
      .rp_count         (rp_out_count),
      .rp_crc           (rp_out_crc),
      .rp_parity        (rp_out_parity),
      .rp_share         (rp_out_share),
      .ack_seq          (sq_ack),
      .sq_msg_valid     (sq_msg_valid),
      .sq_msg           (sq_msg),
      .sq_msg_taken     (tp_sq_msg_taken),
      .wc_msg_valid     (wc_msg_valid),
      .wc_msg           (wc_msg),
      .wc_msg_taken     (tp_wc_msg_taken),
      .fc_msg_valid     (fc_msg_valid),
      .fc_msg           (fc_msg),
      .fc_msg_taken     (tp_fc_msg_taken),
      .flit             (tp_flit),
      .flit_valid       (tp_flit_valid),
      .share            (tp_share),
      .protected_beat   (tp_beat),
      .ev_tx_flit       (tp_ev_tx_flit),
      .ev_tx_nop        (tp_ev_tx_nop)
  );

  // LANES AND WIDTH
  rgl_lane_stripe #(
      .LANES(LANES)
  ) u_lane_stripe (
      .clk              (clk),
      .rst_n            (rst_n),
      .phy_ready        (phy_ready),
      .tx_flit          (tp_flit),
      .tx_flit_valid    (tp_flit_valid),
      .tx_share         (tp_share),
      .tx_beat          (tp_beat),
      .tx_width         (wc_tx_width),
      .phy_tx_data      (phy_tx_data),
      .phy_tx_valid     (phy_tx_valid),
      .phy_rx_data      (phy_rx_data),
      .phy_rx_valid     (phy_rx_valid),
      .rx_width         (wc_rx_width),
      .rx_switch        (wc_rx_switch),
      .rx_flit          (ls_rx_flit),
      .rx_flit_valid    (ls_rx_flit_valid),
      .rx_beat          (ls_rx_beat),
      .rx_flit_index    (ls_rx_flit_index),
      .tx_flit_index    (ls_tx_flit_index)
  );

  rgl_width_ctrl #(
      .LANES(LANES)
  ) u_width_ctrl (
      .clk              (clk),
      .rst_n            (rst_n),
      .link_state       (fc_link_state),
      .link_reset       (fc_link_reset),
      .phy_ready        (phy_ready),
      .phy_lane_ready   (phy_lane_ready),
      .phy_lane_idle    (phy_lane_idle),
      .l0p_req          (rg_l0p_req),
      .l0p_width        (rg_l0p_width),
      .l0p_prio         (rg_l0p_prio),
      .ack_limit        (rg_l0p_ack_limit),
      .abandon_limit    (rg_l0p_abandon_limit),
      .rx_lp_valid      (fe_lp_valid),
      .rx_good          (fe_good),
      .rx_lp            (fe_lp),
      .rx_flit_index    (ls_rx_flit_index),
      .tx_flit_index    (ls_tx_flit_index),
      .msg_valid        (wc_msg_valid),
      .msg              (wc_msg),
      .msg_taken        (tp_wc_msg_taken),
      .tx_run           (wc_tx_run),
      .tx_slot_start    (wc_tx_slot_start),
      .tx_slot_end      (wc_tx_slot_end),
      .tx_share         (wc_tx_share),
      .tx_width         (wc_tx_width),
      .rx_width         (wc_rx_width),
      .rx_switch        (wc_rx_switch),
      .width            (wc_width),
      .l0p_state        (wc_l0p_state),
      .l0p_outcome      (wc_l0p_outcome),
      .ev_l0p_done      (wc_ev_l0p_done),
      .ev_l0p_rejected  (wc_ev_l0p_rejected),
      .ev_l0p_abandoned (wc_ev_l0p_abandoned),
      .retrain_req      (wc_retrain_req)
  );

  // RECEIVE PATH
  rgl_rx_fec #(
      .LANES(LANES)
  ) u_rx_fec (
      .clk              (clk),
      .rst_n            (rst_n),
      .link_reset       (fc_link_reset),
      .rx_flit          (ls_rx_flit),
      .rx_flit_valid    (ls_rx_flit_valid),
      .rx_beat          (ls_rx_beat),
      .flit_words       (fe_flit_words),
      .flit_beat        (fe_flit_beat),
      .flit_count       (fe_flit_count),
      .lead_valid       (fe_lead_valid),
      .lead_beat        (fe_lead_beat),
      .lead_words       (fe_lead_words),
      .flit_valid       (fe_flit_valid),
      .lp_valid         (fe_lp_valid),
      .good             (fe_good),
      .lp               (fe_lp),
      .ev_corrected     (fe_ev_corrected),
      .ev_bad           (fe_ev_bad)
  );

  rgl_rx_sequencer #(
      .LANES(LANES)
  ) u_rx_sequencer (
      .clk              (clk),
      .rst_n            (rst_n),
      .link_state       (fc_link_state),
      .link_reset       (fc_link_reset),
      .hold_room        (rg_hold_room),
      .nak_retry        (rg_nak_retry),
      .held_repeat      (rg_held_repeat),
      .tx_width         (wc_tx_width),
      .fe_flit_words    (fe_flit_words),
      .fe_flit_beat     (fe_flit_beat),
      .fe_flit_count    (fe_flit_count),
      .fe_flit_valid    (fe_flit_valid),
      .fe_lp_valid      (fe_lp_valid),
      .fe_good          (fe_good),
      .fe_lp            (fe_lp),
      .fe_lead_valid    (fe_lead_valid),
      .fe_lead_beat     (fe_lead_beat),
      .fe_lead_words    (fe_lead_words),
      .upk_valid        (sq_upk_valid),
      .upk_words        (sq_upk_words),
      .upk_beat         (sq_upk_beat),
      .upk_count        (sq_upk_count),
      .upk_deliver      (sq_upk_deliver),
      .upk_lead_valid   (sq_upk_lead_valid),
      .upk_lead_beat    (sq_upk_lead_beat),
      .upk_lead_words   (sq_upk_lead_words),
      .ack_seq          (sq_ack),
      .msg_valid        (sq_msg_valid),
      .msg              (sq_msg),
      .msg_taken        (tp_sq_msg_taken),
      .ev_duplicate     (sq_ev_duplicate),
      .ev_held          (sq_ev_held),
      .ev_nak_sent      (sq_ev_nak_sent),
      .ev_gbn_nak       (sq_ev_gbn_nak),
      .ev_rx_flit       (sq_ev_rx_flit)
  );

  rgl_rx_unpacker #(
      .LANES(LANES)
  ) u_rx_unpacker (
      .clk              (clk),
      .rst_n            (rst_n),
      .link_active      (fc_link_active),
      .link_reset       (fc_link_reset),
      .in_valid         (sq_upk_valid),
      .in_words         (sq_upk_words),
      .in_count         (sq_upk_count),
      .in_deliver       (sq_upk_deliver),
      .in_beat          (sq_upk_beat),
      .in_lead_valid    (sq_upk_lead_valid),
      .in_lead_beat     (sq_upk_lead_beat),
      .in_lead_words    (sq_upk_lead_words),
      .m_rx_valid       (m_rx_valid),
      .m_rx_ready       (m_rx_ready),
      .m_rx_data        (m_rx_data),
      .m_rx_seg_valid   (m_rx_seg_valid),
      .m_rx_start       (m_rx_start),
      .m_rx_end         (m_rx_end),
      .m_rx_offset      (m_rx_offset),
      .m_rx_empty       (m_rx_empty),
      .m_rx_class       (m_rx_class),
      .m_rx_length      (m_rx_length),
      .m_rx_abort       (m_rx_abort),
      .ret_hdr          (up_ret_hdr),
      .ret_data         (up_ret_data),
      .ev_protocol      (up_ev_protocol)
  );

  // FLOW CONTROL AND LINK INIT
  rgl_flow_control #(
      .LANES(LANES)
  ) u_flow_control (
      .clk              (clk),
      .rst_n            (rst_n),
      .phy_link_up      (phy_link_up),
      .phy_ready        (phy_ready),
      .init_timeout     (rg_init_timeout),
      .bad_limit        (rg_bad_limit),
      .s_tx_valid       (s_tx_valid),
      .s_tx_ready       (s_tx_ready),
      .s_tx_seg_valid   (s_tx_seg_valid),
      .s_tx_start       (s_tx_start),
      .s_tx_class       (s_tx_class),
      .s_tx_length      (s_tx_length),
      .rx_lp_valid      (fe_lp_valid),
      .rx_good          (fe_good),
      .rx_lp            (fe_lp),
      .ret_hdr          (up_ret_hdr),
      .ret_data         (up_ret_data),
      .np_done          (m_rx_np_done),
      .credit_ready     (fc_credit_ready),
      .credit_pool      (fc_credit_pool),
      .msg_valid        (fc_msg_valid),
      .msg              (fc_msg),
      .msg_taken        (tp_fc_msg_taken),
      .link_state       (fc_link_state),
      .link_active      (fc_link_active),
      .link_reset       (fc_link_reset),
      .retrain_req      (fc_retrain_req),
      .ev_bad_retrain   (fc_ev_bad_retrain),
      .ev_link_up       (fc_ev_link_up),
      .ev_link_down     (fc_ev_link_down),
      .ev_protocol      (fc_ev_protocol)
  );

  // REGISTERS
  rgl_regs #(
      .LANES(LANES)
  ) u_regs (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_apb_psel         (s_apb_psel),
      .s_apb_penable      (s_apb_penable),
      .s_apb_pwrite       (s_apb_pwrite),
      .s_apb_paddr        (s_apb_paddr),
      .s_apb_pwdata       (s_apb_pwdata),
      .s_apb_pstrb        (s_apb_pstrb),
      .s_apb_pprot        (s_apb_pprot),
      .s_apb_prdata       (s_apb_prdata),
      .s_apb_pready       (s_apb_pready),
      .s_apb_pslverr      (s_apb_pslverr),
      .irq                (irq),
      .events             (events),
      .link_state         (fc_link_state),
      .ev_link_up         (fc_ev_link_up),
      .ev_link_down       (fc_ev_link_down),
      .ev_bad_flit        (fe_ev_bad),
      .ev_replay          (rp_ev_timer_expiry),
      .ev_retrain         (rp_ev_retrain | rg_retrain_req | fc_ev_bad_retrain | wc_retrain_req),
      .ev_l0p_done        (wc_ev_l0p_done),
      .ev_l0p_fail        (wc_ev_l0p_rejected | wc_ev_l0p_abandoned),
      .ev_protocol        (fc_ev_protocol | up_ev_protocol),
      .phy_ready          (phy_ready),
      .width              (wc_width),
      .l0p_state          (wc_l0p_state),
      .l0p_outcome        (wc_l0p_outcome),
      .replay_timer       (rg_replay_timer),
      .replay_limit       (rg_replay_limit),
      .nak_retry          (rg_nak_retry),
      .hold_room          (rg_hold_room),
      .held_repeat        (rg_held_repeat),
      .bad_limit          (rg_bad_limit),
      .l0p_ack_limit      (rg_l0p_ack_limit),
      .l0p_abandon_limit  (rg_l0p_abandon_limit),
      .init_timeout       (rg_init_timeout),
      .l0p_req            (rg_l0p_req),
      .l0p_width          (rg_l0p_width),
      .l0p_prio           (rg_l0p_prio),
      .retrain_req        (rg_retrain_req)
  );

endmodule
