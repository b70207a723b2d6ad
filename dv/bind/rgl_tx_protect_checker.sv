`include "rgl_defs.vh"

module rgl_tx_protect_checker #(
    parameter int LANES = 16
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [`RGL_LINK_W-1:0] link_state,
    input logic                   pk_share_valid,
    input logic [            3:0] pk_share,
    input logic                   pk_flit_done,
    input logic                   rp_valid,
    input logic                   rp_payload,
    input logic [            3:0] rp_share,
    input logic                   sq_msg_valid,
    input logic                   sq_msg_taken,
    input logic                   wc_msg_valid,
    input logic                   wc_msg_taken,
    input logic                   fc_msg_valid,
    input logic [ `RGL_MSG_W-1:0] fc_msg,
    input logic                   fc_msg_taken,
    input logic [  `RGL_LP_W-1:0] flit_lp,
    input logic                   flit_valid,
    input logic [            3:0] share,
    input logic                   ev_tx_flit,
    input logic                   ev_tx_nop
);

  // PACKER FRAMING, ONE CYCLE LATER
  logic       framing_known;
  logic       share_valid_q;
  logic [3:0] share_q;
  logic       last_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      framing_known <= 1'b0;
      share_valid_q <= 1'b0;
      last_q        <= 1'b0;
    end else begin
      framing_known <= 1'b1;
      share_valid_q <= pk_share_valid;
      last_q        <= pk_share_valid & pk_flit_done;
    end
    share_q <= pk_share;
  end

  // The link payload goes out in the share whose beat holds its first byte. That is the
  // last share, except at one lane, where it is share 14 of 16.
  localparam int MinLanes = (LANES >> 3) > 0 ? LANES >> 3 : 1;
  localparam int MinBeatBytes = MinLanes * `RGL_LANE_BITS / 8;
  localparam int MaxShares = `RGL_FLIT_BYTES / MinBeatBytes;
  localparam int SplitShare = `RGL_LP_BYTE / MinBeatBytes;
  localparam bit Split = SplitShare < MaxShares - 1;

  wire active = link_state == `RGL_LINK_ACTIVE;
  wire last = flit_valid && (Split && share == 4'(SplitShare)
      || last_q && !(Split && share == 4'(MaxShares - 1)));
  wire [2:0] taken = {sq_msg_taken, wc_msg_taken, fc_msg_taken};
  // a link init from flow control goes first in any state
  wire fc_init = fc_msg_valid && fc_msg[`RGL_MSG_KIND] == `RGL_KIND_CTRL &&
      fc_msg[`RGL_MSG_SUB] == `RGL_SUB_INIT;
  wire others = active && !fc_init;

  // FRAMING
  a_framing_valid :
  assert property (@(posedge clk) disable iff (!rst_n) framing_known |-> rp_valid == share_valid_q)
  else $error("replay framing differs from the packer's");

  a_framing_share :
  assert property (@(posedge clk) disable iff (!rst_n) framing_known && rp_valid |-> rp_share == share_q)
  else $error("replay share index differs from the packer's");

  a_flit_valid :
  assert property (@(posedge clk) disable iff (!rst_n) flit_valid == rp_valid && (!flit_valid || share == rp_share))
  else $error("flit framing differs from the replay unit's");

  // MESSAGES
  a_taken_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!sq_msg_taken || sq_msg_valid) && (!wc_msg_taken || wc_msg_valid) && (!fc_msg_taken || fc_msg_valid))
  else $error("message taken while its source is not valid");

  a_taken_last :
  assert property (@(posedge clk) disable iff (!rst_n) |taken |-> last)
  else $error("message taken outside a flit's link payload share");

  a_one_taken :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(taken))
  else $error("more than one message taken in one flit");

  a_sq_first :
  assert property (@(posedge clk) disable iff (!rst_n) last && others && sq_msg_valid |-> sq_msg_taken)
  else $error("sequencer message not sent first");

  a_wc_second :
  assert property (@(posedge clk) disable iff (!rst_n)
      last && others && !sq_msg_valid && wc_msg_valid |-> wc_msg_taken)
  else $error("width control message not sent second");

  a_fc_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      last && fc_msg_valid && !(others && (sq_msg_valid || wc_msg_valid)) |-> fc_msg_taken)
  else $error("flow control message not sent");

  a_init_messages :
  assert property (@(posedge clk) disable iff (!rst_n) !active |-> !sq_msg_taken && !wc_msg_taken)
  else $error("init flit carries a message other than flow control's");

  // LINK PAYLOAD
  a_init_flit :
  assert property (@(posedge clk) disable iff (!rst_n)
      last && !active |-> flit_lp[`RGL_LP_COUNT] == `RGL_COUNT_INIT && flit_lp[`RGL_LP_SEQ] == '0
          && flit_lp[`RGL_LP_ACK] == '0)
  else $error("init flit fields wrong");

  a_nop_flit :
  assert property (@(posedge clk) disable iff (!rst_n)
      last && active && !rp_payload |-> flit_lp[`RGL_LP_COUNT] ==
  `RGL_COUNT_NOP
  && flit_lp[`RGL_LP_SEQ] == '0)
  else $error("NOP flit fields wrong");

  // EVENTS
  a_event_flit :
  assert property (@(posedge clk) disable iff (!rst_n) ev_tx_flit == (last && active && rp_payload))
  else $error("flit event wrong");

  a_event_nop :
  assert property (@(posedge clk) disable iff (!rst_n) ev_tx_nop == (last && active && !rp_payload))
  else $error("NOP event wrong");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {flit_valid, taken, ev_tx_flit, ev_tx_nop}
  ))
  else $error("control output unknown");

endmodule

bind rgl_tx_protect rgl_tx_protect_checker #(
    .LANES(LANES)
) u_tx_protect_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .link_state    (link_state),
    .pk_share_valid(pk_share_valid),
    .pk_share      (pk_share),
    .pk_flit_done  (pk_flit_done),
    .rp_valid      (rp_valid),
    .rp_payload    (rp_payload),
    .rp_share      (rp_share),
    .sq_msg_valid  (sq_msg_valid),
    .sq_msg_taken  (sq_msg_taken),
    .wc_msg_valid  (wc_msg_valid),
    .wc_msg_taken  (wc_msg_taken),
    .fc_msg_valid  (fc_msg_valid),
    .fc_msg        (fc_msg),
    .fc_msg_taken  (fc_msg_taken),
    .flit_lp       (lp),
    .flit_valid    (flit_valid),
    .share         (share),
    .ev_tx_flit    (ev_tx_flit),
    .ev_tx_nop     (ev_tx_nop)
);
