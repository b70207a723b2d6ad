// L0p messages: decode of the partner's and the choice of the one this end presents.

`include "rgl_defs.vh"

module rgl_width_msg (
    input wire clk,
    input wire rst_n,
    input wire active,

    // RECEIVED LINK PAYLOAD, R4
    input  wire                    rx_lp_valid,
    input  wire                    rx_good,
    // sequence and ack fields are the replay unit's
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [   `RGL_LP_W-1:0] rx_lp,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                    rx_req,
    output wire                    rx_ack,
    output wire                    rx_reject,
    output wire                    rx_announce,
    output wire                    rx_echo,
    output wire                    rx_wake,
    output wire [`RGL_WIDTH_W-1:0] rx_code,
    output wire                    rx_prio,
    output wire                    rx_epoch,
    output wire [ `RGL_FIDX_W-1:0] rx_index,

    // PENDING MESSAGES AND THEIR FIELDS, next state
    input wire [             5:2] pending,
    input wire                    echo_pending,
    input wire [             2:0] answer_op,
    input wire [`RGL_WIDTH_W-1:0] answer_code,
    input wire [`RGL_WIDTH_W-1:0] target,
    input wire                    prio,
    input wire                    epoch,
    input wire [ `RGL_FIDX_W-1:0] announce_index,
    input wire [`RGL_WIDTH_W-1:0] echo_code,
    input wire                    echo_epoch,
    input wire [ `RGL_FIDX_W-1:0] echo_index,

    // PRESENTED MESSAGE
    output wire                  msg_valid,
    output wire [`RGL_MSG_W-1:0] msg,
    input  wire                  msg_taken,
    output wire [           5:1] taken_type
);

  localparam FW = `RGL_FIDX_W;

  // message types, in priority order
  localparam [2:0] MT_NONE = 3'd0;
  localparam [2:0] MT_ECHO = 3'd1;
  localparam [2:0] MT_ANSWER = 3'd2;
  localparam [2:0] MT_ANNOUNCE = 3'd3;
  localparam [2:0] MT_WAKE = 3'd4;
  localparam [2:0] MT_REQUEST = 3'd5;

  // RECEIVED MESSAGE DECODE
  wire [`RGL_COUNT_W-1:0] rx_count = rx_lp[`RGL_LP_COUNT];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`RGL_MSG_W-1:0] rx_msg = rx_lp[`RGL_LP_MSG];  // bit 10 is unused in L0p messages
  /* verilator lint_on UNUSEDSIGNAL */
  wire rx_l0p_any = rx_lp_valid & rx_good & (rx_count <= 6'd59) &
      (rx_msg[`RGL_MSG_KIND] == `RGL_KIND_CTRL) & (rx_msg[`RGL_MSG_SUB] == `RGL_SUB_L0P);
  wire rx_l0p = rx_l0p_any & active;
  wire [2:0] rx_op = rx_msg[`RGL_L0P_OP];

  assign rx_code = rx_msg[`RGL_L0P_WIDTH];
  assign rx_prio = rx_msg[`RGL_L0P_PRIO];
  assign rx_epoch = rx_msg[`RGL_L0P_EPOCH];
  assign rx_index = rx_msg[`RGL_L0P_INDEX];
  assign rx_req = rx_l0p & (rx_op == `RGL_L0P_OP_REQ);
  assign rx_ack = rx_l0p & (rx_op == `RGL_L0P_OP_ACK);
  assign rx_reject = rx_l0p & (rx_op == `RGL_L0P_OP_REJECT);
  assign rx_announce = rx_l0p & (rx_op == `RGL_L0P_OP_ANNOUNCE);
  assign rx_echo = rx_l0p & (rx_op == `RGL_L0P_OP_ECHO);
  assign rx_wake = rx_l0p & (rx_op == `RGL_L0P_OP_WAKE);

  // MESSAGE SELECT
  // A presented message keeps its type until taken; its fields follow the state.
  function [2:0] first_pending;
    input [7:0] pending_types;
    begin
      if (pending_types[MT_ECHO]) first_pending = MT_ECHO;
      else if (pending_types[MT_ANSWER]) first_pending = MT_ANSWER;
      else if (pending_types[MT_ANNOUNCE]) first_pending = MT_ANNOUNCE;
      else if (pending_types[MT_WAKE]) first_pending = MT_WAKE;
      else if (pending_types[MT_REQUEST]) first_pending = MT_REQUEST;
      else first_pending = MT_NONE;
    end
  endfunction

  function [`RGL_MSG_W-1:0] l0p_msg;
    input [2:0] op;
    input [`RGL_WIDTH_W-1:0] code;
    input prio_flag;
    input epoch_bit;
    input [FW-1:0] index;
    begin
      l0p_msg = {`RGL_KIND_CTRL, `RGL_SUB_L0P, op, code, prio_flag, epoch_bit, 1'b0, index};
    end
  endfunction

  reg [2:0] msg_type_reg;
  reg [2:0] msg_type_next;
  reg [`RGL_MSG_W-1:0] msg_reg;
  reg [`RGL_MSG_W-1:0] msg_next;

  wire taken = (msg_type_reg != MT_NONE) & msg_taken;
  // every message type, so that any type code indexes it
  wire [7:0] pending_all = {2'b00, pending, echo_pending, 1'b0};

  assign taken_type = {5{taken}} & {
    msg_type_reg == MT_REQUEST,
    msg_type_reg == MT_WAKE,
    msg_type_reg == MT_ANNOUNCE,
    msg_type_reg == MT_ANSWER,
    msg_type_reg == MT_ECHO
  };

  always @(*) begin
    if (msg_type_reg != MT_NONE && !taken && pending_all[msg_type_reg]) begin
      msg_type_next = msg_type_reg;
    end else begin
      msg_type_next = first_pending(pending_all);
    end
    case (msg_type_next)
      MT_ECHO: msg_next = l0p_msg(`RGL_L0P_OP_ECHO, echo_code, 1'b0, echo_epoch, echo_index);
      MT_ANSWER: msg_next = l0p_msg(answer_op, answer_code, 1'b0, 1'b0, {FW{1'b0}});
      MT_ANNOUNCE: msg_next = l0p_msg(`RGL_L0P_OP_ANNOUNCE, target, 1'b0, epoch, announce_index);
      MT_WAKE: msg_next = l0p_msg(`RGL_L0P_OP_WAKE, target, 1'b0, 1'b0, {FW{1'b0}});
      MT_REQUEST: msg_next = l0p_msg(`RGL_L0P_OP_REQ, target, prio, 1'b0, {FW{1'b0}});
      default: msg_next = {`RGL_MSG_W{1'b0}};
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      msg_type_reg <= MT_NONE;
      msg_reg <= {`RGL_MSG_W{1'b0}};
    end else begin
      msg_type_reg <= msg_type_next;
      msg_reg <= msg_next;
    end
  end

  // OUTPUTS
  assign msg_valid = (msg_type_reg != MT_NONE);
  assign msg = msg_reg;

endmodule
