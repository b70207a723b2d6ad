// Cover points of the messages sent in the link payload, bound into every instance.

`include "rgl_defs.vh"

// a misspelt name in the bind below must fail, not become an implicit net
`default_nettype none

module rgl_cover_tx_protect (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   rp_valid,
    input wire                   rp_resend,
    input wire                   rp_payload,
    input wire  [`RGL_SEQ_W-1:0] rp_seq,
    input wire                   sq_taken,
    input wire  [`RGL_MSG_W-1:0] sq_msg,
    input wire                   wc_taken,
    input wire  [`RGL_MSG_W-1:0] wc_msg,
    input wire                   fc_taken,
    input wire  [`RGL_MSG_W-1:0] fc_msg
);

  localparam [`RGL_SEQ_W-1:0] SEQ_LAST = {`RGL_SEQ_W{1'b1}};

  wire sq_nak = sq_msg[`RGL_MSG_KIND] == `RGL_KIND_CTRL && sq_msg[`RGL_MSG_SUB] == `RGL_SUB_NAK;
  wire wc_l0p = wc_msg[`RGL_MSG_KIND] == `RGL_KIND_CTRL && wc_msg[`RGL_MSG_SUB] == `RGL_SUB_L0P;
  wire [2:0] wc_op = wc_msg[`RGL_L0P_OP];
  wire fc_init = fc_msg[`RGL_MSG_KIND] == `RGL_KIND_CTRL && fc_msg[`RGL_MSG_SUB] == `RGL_SUB_INIT;

  // SEQUENCER MESSAGES
  c_sent_selective_nak :
  cover property (@(posedge clk) disable iff (!rst_n) sq_taken && sq_nak && !sq_msg[`RGL_NAK_GBN]);
  c_sent_gbn_nak :
  cover property (@(posedge clk) disable iff (!rst_n) sq_taken && sq_nak && sq_msg[`RGL_NAK_GBN]);
  c_sent_held_range :
  cover property (@(posedge clk) disable iff (!rst_n) sq_taken &&
      sq_msg[`RGL_MSG_KIND] == `RGL_KIND_HELD);

  // L0P MESSAGES
  c_sent_l0p_request :
  cover property (@(posedge clk) disable iff (!rst_n) wc_taken && wc_l0p && wc_op == `RGL_L0P_OP_REQ);
  c_sent_l0p_ack :
  cover property (@(posedge clk) disable iff (!rst_n) wc_taken && wc_l0p && wc_op == `RGL_L0P_OP_ACK);
  c_sent_l0p_reject :
  cover property (@(posedge clk) disable iff (!rst_n) wc_taken && wc_l0p &&
      wc_op == `RGL_L0P_OP_REJECT);
  c_sent_l0p_announce :
  cover property (@(posedge clk) disable iff (!rst_n) wc_taken && wc_l0p &&
      wc_op == `RGL_L0P_OP_ANNOUNCE);
  c_sent_l0p_echo :
  cover property (@(posedge clk) disable iff (!rst_n) wc_taken && wc_l0p &&
      wc_op == `RGL_L0P_OP_ECHO);
  c_sent_l0p_wake :
  cover property (@(posedge clk) disable iff (!rst_n) wc_taken && wc_l0p &&
      wc_op == `RGL_L0P_OP_WAKE);

  // FLOW CONTROL MESSAGES
  c_sent_credit_update :
  cover property (@(posedge clk) disable iff (!rst_n) fc_taken &&
      fc_msg[`RGL_MSG_KIND] == `RGL_KIND_CREDIT);
  c_sent_init : cover property (@(posedge clk) disable iff (!rst_n) fc_taken && fc_init);

  // FLITS
  c_resend_sent : cover property (@(posedge clk) disable iff (!rst_n) rp_valid && rp_resend);
  c_wrap_sent :
  cover property (@(posedge clk) disable iff (!rst_n) rp_valid && rp_payload && rp_seq == SEQ_LAST);

endmodule

bind rgl_tx_protect rgl_cover_tx_protect u_cover_tx_protect (
    .clk       (clk),
    .rst_n     (rst_n),
    .rp_valid  (rp_valid),
    .rp_resend (rp_resend),
    .rp_payload(rp_payload),
    .rp_seq    (rp_seq),
    .sq_taken  (sq_msg_taken),
    .sq_msg    (sq_msg),
    .wc_taken  (wc_msg_taken),
    .wc_msg    (wc_msg),
    .fc_taken  (fc_msg_taken),
    .fc_msg    (fc_msg)
);

`default_nettype wire
