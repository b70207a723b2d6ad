`include "rgl_defs.vh"

interface fec_tx_if (
    input logic clk
);
  logic                      rst_n;
  logic [   `RGL_LINK_W-1:0] link_state;
  logic [ `RGL_PAY_BITS-1:0] pk_flit_words;
  logic [  `RGL_COUNT_W-1:0] pk_flit_count;
  logic                      pk_share_valid;
  logic [               3:0] pk_share;
  logic                      pk_flit_done;
  logic [              63:0] pay_crc;
  logic [              47:0] pay_parity;
  logic                      rp_valid;
  logic                      rp_resend;
  logic                      rp_payload;
  logic [    `RGL_SEQ_W-1:0] rp_seq;
  logic [ `RGL_PAY_BITS-1:0] rp_words;
  logic [  `RGL_COUNT_W-1:0] rp_count;
  logic [              63:0] rp_crc;
  logic [              47:0] rp_parity;
  logic [               3:0] rp_share;
  logic [    `RGL_SEQ_W-1:0] ack_seq;
  logic                      sq_msg_valid;
  logic [    `RGL_MSG_W-1:0] sq_msg;
  logic                      sq_msg_taken;
  logic                      wc_msg_valid;
  logic [    `RGL_MSG_W-1:0] wc_msg;
  logic                      wc_msg_taken;
  logic                      fc_msg_valid;
  logic [    `RGL_MSG_W-1:0] fc_msg;
  logic                      fc_msg_taken;
  logic [`RGL_FLIT_BITS-1:0] flit;
  logic                      flit_valid;
  logic [               3:0] share;
  logic                      ev_tx_flit;
  logic                      ev_tx_nop;
endinterface

interface fec_rx_if (
    input logic clk
);
  logic                      rst_n;
  logic                      link_reset;
  logic [`RGL_FLIT_BITS-1:0] rx_flit;
  logic                      rx_flit_valid;
  logic [ `RGL_PAY_BITS-1:0] flit_words;
  logic [  `RGL_COUNT_W-1:0] flit_count;
  logic                      flit_valid;
  logic                      lp_valid;
  logic                      good;
  logic [     `RGL_LP_W-1:0] lp;
  logic                      ev_corrected;
  logic                      ev_bad;
endinterface
