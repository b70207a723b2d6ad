// Signals of one end (flow control, width control, lane striper and registers) and its glue.

`include "rgl_defs.vh"

interface ctrl_end_if #(
    parameter int LANES = 16
) (
    input logic clk
);

  localparam int SEGMENTS = LANES / 2;

  logic                      rst_n;

  // PHY
  logic                      phy_link_up;
  logic                      phy_ready;
  logic [     LANES*128-1:0] phy_tx_data;
  logic                      phy_tx_valid;
  logic [     LANES*128-1:0] phy_rx_data;
  logic                      phy_rx_valid;
  logic [         LANES-1:0] phy_lane_idle;
  logic [         LANES-1:0] phy_lane_ready;
  logic                      phy_retrain;

  // CLIENT TRANSMIT, as flow control observes it
  logic                      s_tx_valid;
  logic                      s_tx_ready;
  logic [      SEGMENTS-1:0] s_tx_seg_valid;
  logic [      SEGMENTS-1:0] s_tx_start;
  logic [    SEGMENTS*2-1:0] s_tx_class;
  logic [    SEGMENTS*8-1:0] s_tx_length;
  logic [               2:0] credit_ready;
  logic [               2:0] credit_pool;

  // RECEIVED LINK PAYLOAD, R4
  logic                      rx_lp_valid;
  logic                      rx_good;
  logic [     `RGL_LP_W-1:0] rx_lp;

  // CREDIT RETURNS
  logic [  `RGL_POOLS*4-1:0] ret_hdr;
  logic [ `RGL_POOLS*12-1:0] ret_data;
  logic                      np_done;

  // MESSAGES
  logic                      fc_msg_valid;
  logic [    `RGL_MSG_W-1:0] fc_msg;
  logic                      fc_msg_taken;
  logic                      wc_msg_valid;
  logic [    `RGL_MSG_W-1:0] wc_msg;
  logic                      wc_msg_taken;

  // LINK STATE
  logic [   `RGL_LINK_W-1:0] link_state;
  logic                      link_active;
  logic                      link_reset;
  logic                      fc_retrain_req;
  logic                      ev_link_up;
  logic                      ev_link_down;
  logic                      ev_protocol;

  // WIDTH CONTROL
  logic                      tx_run;
  logic                      tx_slot_start;
  logic                      tx_slot_end;
  logic [               3:0] tx_share;
  logic [  `RGL_WIDTH_W-1:0] tx_width;
  logic [  `RGL_WIDTH_W-1:0] rx_width;
  logic                      rx_switch;
  logic [  `RGL_WIDTH_W-1:0] width;
  logic [               2:0] l0p_state;
  logic [               1:0] l0p_outcome;
  logic                      ev_l0p_done;
  logic                      ev_l0p_rejected;
  logic                      ev_l0p_abandoned;

  // LANE STRIPER
  logic [     LANES*128-1:0] tx_flit;  // flit, or 64-byte beat on the small build
  logic [     LANES*128-1:0] tx_beat;  // small build, protected beat in T4
  logic                      tx_flit_valid;
  logic [               3:0] tx_flit_share;
  logic [`RGL_FLIT_BITS-1:0] rx_flit;
  logic                      rx_flit_valid;
  logic [   `RGL_FIDX_W-1:0] rx_flit_index;
  logic [   `RGL_FIDX_W-1:0] tx_flit_index;

  // REGISTERS
  logic                      psel;
  logic                      penable;
  logic                      pwrite;
  logic [   `RGL_APB_AW-1:0] paddr;
  logic [              31:0] pwdata;
  logic [               3:0] pstrb;
  logic [              31:0] prdata;
  logic                      pready;
  logic                      pslverr;
  logic                      irq;
  logic [              15:0] init_timeout;
  logic [              15:0] l0p_ack_limit;
  logic [              15:0] l0p_abandon_limit;
  logic                      l0p_req;
  logic [  `RGL_WIDTH_W-1:0] l0p_width;
  logic                      l0p_prio;
  logic                      rg_retrain_req;

endinterface
