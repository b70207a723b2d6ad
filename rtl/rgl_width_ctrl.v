// Transmit flit framing, lane width and the L0p width-change protocol.

`include "rgl_defs.vh"

module rgl_width_ctrl #(
    parameter LANES = 16
) (
    input wire clk,
    input wire rst_n,

    input  wire [`RGL_LINK_W-1:0] link_state,
    input  wire                   link_reset,
    input  wire                   phy_ready,
    input  wire [      LANES-1:0] phy_lane_ready,
    output wire [      LANES-1:0] phy_lane_idle,

    // SOFTWARE REQUEST AND LIMITS
    input wire                    l0p_req,
    input wire [`RGL_WIDTH_W-1:0] l0p_width,
    input wire                    l0p_prio,
    input wire [            15:0] ack_limit,
    input wire [            15:0] abandon_limit,

    // RECEIVED LINK PAYLOAD, R4
    input wire                   rx_lp_valid,
    input wire                   rx_good,
    // sequence and ack fields are the replay unit's
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [  `RGL_LP_W-1:0] rx_lp,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`RGL_FIDX_W-1:0] rx_flit_index,
    // The framing keeps its own slot count; the striper's count is checked against it.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`RGL_FIDX_W-1:0] tx_flit_index,
    /* verilator lint_on UNUSEDSIGNAL */

    // MESSAGES
    output wire                  msg_valid,
    output wire [`RGL_MSG_W-1:0] msg,
    input  wire                  msg_taken,

    // TRANSMIT FRAMING, T1
    output wire                    tx_run,
    output wire                    tx_slot_start,
    output wire                    tx_slot_end,
    output wire [             3:0] tx_share,
    output wire [`RGL_WIDTH_W-1:0] tx_width,

    // RECEIVE WIDTH
    output wire [`RGL_WIDTH_W-1:0] rx_width,
    output wire                    rx_switch,

    // STATUS AND EVENTS
    output wire [`RGL_WIDTH_W-1:0] width,
    output wire [             2:0] l0p_state,
    output wire [             1:0] l0p_outcome,
    output wire                    ev_l0p_done,
    output wire                    ev_l0p_rejected,
    output wire                    ev_l0p_abandoned
);

  localparam WIDTHS = (LANES >= 8) ? 4 : ((LANES >= 4) ? 3 : 2);
  localparam integer BEATS_FULL_I = 16 / LANES;
  localparam [4:0] BEATS_FULL = BEATS_FULL_I[4:0];
  localparam FW = `RGL_FIDX_W;
  // Switch point lead of 256 cycles, longer than the specification's 175-cycle round trip,
  // counted in flits of the width in force.
  localparam [FW-1:0] LEAD_CYCLES = 10'd256;
  localparam integer LOG_BEATS_FULL = $clog2(BEATS_FULL_I);

  // change states
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_REQUEST = 3'd1;  // own request out, waiting for the answer
  localparam [2:0] ST_ANSWER = 3'd2;  // answer to the partner's request waiting to go
  localparam [2:0] ST_WAKE = 3'd3;  // growing, waiting for lanes on both sides
  localparam [2:0] ST_ANNOUNCE = 3'd4;  // switch index announced, waiting for it

  // outcomes
  localparam [1:0] OUT_NONE = 2'd0;
  localparam [1:0] OUT_DONE = 2'd1;
  localparam [1:0] OUT_REJECTED = 2'd2;
  localparam [1:0] OUT_ABANDONED = 2'd3;

  // message types, in priority order
  localparam [2:0] MT_NONE = 3'd0;
  localparam [2:0] MT_ECHO = 3'd1;
  localparam [2:0] MT_ANSWER = 3'd2;
  localparam [2:0] MT_ANNOUNCE = 3'd3;
  localparam [2:0] MT_WAKE = 3'd4;
  localparam [2:0] MT_REQUEST = 3'd5;

  function legal;
    input [`RGL_WIDTH_W-1:0] code;
    begin
      legal = ({30'd0, code} < WIDTHS);
    end
  endfunction

  function [LANES-1:0] lane_mask;
    input [`RGL_WIDTH_W-1:0] code;
    begin
      lane_mask = {LANES{1'b1}} >> (LANES - (LANES >> code));
    end
  endfunction

  // Crossing requests: the wider wins unless only the narrower carries the priority flag.
  function [`RGL_WIDTH_W-1:0] resolve;
    input [`RGL_WIDTH_W-1:0] code_a;
    input prio_a;
    input [`RGL_WIDTH_W-1:0] code_b;
    input prio_b;
    begin
      if (code_a == code_b) resolve = code_a;
      else if (code_a < code_b) resolve = (prio_b && !prio_a) ? code_b : code_a;
      else resolve = (prio_a && !prio_b) ? code_a : code_b;
    end
  endfunction

  wire active = (link_state == `RGL_LINK_ACTIVE);

  // RECEIVED MESSAGE DECODE
  wire [`RGL_COUNT_W-1:0] rx_count = rx_lp[`RGL_LP_COUNT];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`RGL_MSG_W-1:0] rx_msg = rx_lp[`RGL_LP_MSG];  // bit 10 is unused in L0p messages
  /* verilator lint_on UNUSEDSIGNAL */
  wire rx_l0p_any = rx_lp_valid & rx_good & (rx_count <= 6'd59) &
      (rx_msg[`RGL_MSG_KIND] == `RGL_KIND_CTRL) & (rx_msg[`RGL_MSG_SUB] == `RGL_SUB_L0P);
  wire rx_l0p = rx_l0p_any & active;
  wire [2:0] rx_op = rx_msg[`RGL_L0P_OP];
  wire [`RGL_WIDTH_W-1:0] rx_code = rx_msg[`RGL_L0P_WIDTH];
  wire rx_prio = rx_msg[`RGL_L0P_PRIO];
  wire rx_epoch = rx_msg[`RGL_L0P_EPOCH];
  wire [FW-1:0] rx_index = rx_msg[`RGL_L0P_INDEX];
  wire rx_req = rx_l0p & (rx_op == `RGL_L0P_OP_REQ);
  wire rx_ack = rx_l0p & (rx_op == `RGL_L0P_OP_ACK);
  wire rx_reject = rx_l0p & (rx_op == `RGL_L0P_OP_REJECT);
  wire rx_announce = rx_l0p & (rx_op == `RGL_L0P_OP_ANNOUNCE);
  wire rx_echo = rx_l0p & (rx_op == `RGL_L0P_OP_ECHO);
  wire rx_echo_any = rx_l0p_any & (rx_op == `RGL_L0P_OP_ECHO);
  wire rx_wake = rx_l0p & (rx_op == `RGL_L0P_OP_WAKE);

  // FRAMING REGISTERS
  reg run_reg;
  reg [3:0] share_reg;
  reg slot_start_reg;
  reg slot_end_reg;
  reg [`RGL_WIDTH_W-1:0] width_reg;
  reg [FW-1:0] slot_index_reg;

  // CHANGE REGISTERS
  reg [2:0] state_reg;
  reg [2:0] state_next;
  reg [`RGL_WIDTH_W-1:0] target_reg;
  reg [`RGL_WIDTH_W-1:0] target_next;
  reg prio_reg;
  reg prio_next;
  reg [16:0] timer_reg;  // one bit above the limits, for the send delay
  reg [16:0] timer_next;
  reg [1:0] outcome_reg;
  reg [1:0] outcome_next;
  reg req_sent_reg;
  reg req_sent_next;
  reg [2:0] answer_op_reg;
  reg [2:0] answer_op_next;
  reg [`RGL_WIDTH_W-1:0] answer_code_reg;
  reg [`RGL_WIDTH_W-1:0] answer_code_next;
  reg epoch_reg;
  reg epoch_next;
  reg [FW-1:0] announce_index_reg;
  reg [FW-1:0] announce_index_next;
  reg echo_ok_reg;
  reg echo_ok_next;
  reg wake_queued_reg;
  reg wake_queued_next;
  reg wake_sent_reg;
  reg wake_sent_next;
  reg own_reg;  // the change is this end's own request
  reg own_next;
  reg partner_wake_reg;
  reg partner_wake_next;
  reg lost_reg;  // the link left active after the announcement
  reg lost_next;

  // RECEIVER ARMING
  reg armed_reg;
  reg armed_next;
  reg [FW-1:0] arm_index_reg;
  reg [FW-1:0] arm_index_next;
  reg [`RGL_WIDTH_W-1:0] arm_code_reg;
  reg [`RGL_WIDTH_W-1:0] arm_code_next;
  reg arm_epoch_reg;
  reg arm_epoch_next;
  reg done_valid_reg;  // an epoch has been carried out since the last restart
  reg done_valid_next;
  reg done_epoch_reg;
  reg done_epoch_next;
  reg [`RGL_WIDTH_W-1:0] rx_width_reg;
  reg [`RGL_WIDTH_W-1:0] rx_width_next;

  // PENDING MESSAGES
  reg [5:1] pend_reg;  // indexed by message type
  reg [5:1] pend_next;
  reg [2:0] msg_type_reg;
  reg [2:0] msg_type_next;
  reg [`RGL_MSG_W-1:0] msg_reg;
  reg [`RGL_MSG_W-1:0] msg_next;

  // EVENTS
  reg ev_done_next;
  reg ev_rejected_next;
  reg ev_abandoned_next;
  reg ev_done_reg;
  reg ev_rejected_reg;
  reg ev_abandoned_reg;

  // LATE REPEATS
  // Announcements of the epoch last carried out are ignored.
  wire rx_repeat = done_valid_reg & (rx_epoch == done_epoch_reg);
  wire rx_announce_new = rx_announce & ~rx_repeat & legal(rx_code);

  // FRAMING
  // Slots start only at a boundary, so a started slot always completes its shares.
  wire [4:0] last_share = (BEATS_FULL << width_reg) - 5'd1;
  wire boundary = ~run_reg | ({1'b0, share_reg} == last_share);
  wire [FW-1:0] next_slot_index = run_reg ? slot_index_reg + 1'b1 : {FW{1'b0}};
  wire at_switch_point = (state_reg == ST_ANNOUNCE) & boundary & run_reg & phy_ready &
      (next_slot_index == announce_index_reg);
  wire switch_now = at_switch_point & echo_ok_reg;
  wire [`RGL_WIDTH_W-1:0] slot_width = ~phy_ready ? `RGL_WIDTH_FULL :
      (switch_now ? target_reg : width_reg);
  wire [4:0] slot_last = (BEATS_FULL << slot_width) - 5'd1;

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg <= 1'b0;
      share_reg <= 4'd0;
      slot_start_reg <= 1'b0;
      slot_end_reg <= 1'b0;
      width_reg <= `RGL_WIDTH_FULL;
      slot_index_reg <= {FW{1'b0}};
    end else if (boundary) begin
      run_reg <= phy_ready;
      share_reg <= 4'd0;
      slot_start_reg <= phy_ready;
      slot_end_reg <= phy_ready & (slot_last == 5'd0);
      width_reg <= slot_width;
      slot_index_reg <= next_slot_index;
    end else begin
      share_reg <= share_reg + 4'd1;
      slot_start_reg <= 1'b0;
      slot_end_reg <= ({1'b0, share_reg} + 5'd1 == last_share);
    end
  end

  // CHANGE CONTROL
  wire [LANES-1:0] target_mask = lane_mask(target_reg);
  wire target_lanes_ready = &(phy_lane_ready | ~target_mask);
  wire growing = (target_reg < width_reg);
  wire cancel = ~phy_ready | ~active | link_reset;
  wire link_lost = phy_ready & (~active | link_reset);
  wire taken = (msg_type_reg != MT_NONE) & msg_taken;
  wire echo_unsent = pend_reg[MT_ECHO] & ~(taken & (msg_type_reg == MT_ECHO));
  wire echo_match = (rx_epoch == epoch_reg) & (rx_index == announce_index_reg);
  wire [16:0] timer_plus = timer_reg + 17'd1;
  wire [FW-1:0] lead = LEAD_CYCLES >> (LOG_BEATS_FULL + {30'd0, width_reg});

  // A message taken in the next cycle rides in the flit whose T3 that is: two slots back from
  // the framing at x16 with one beat per flit, one slot back at every other width.
  wire [FW-1:0] slot_index_d = boundary ? next_slot_index : slot_index_reg;
  wire [FW-1:0] carrier_back = ((BEATS_FULL << width_reg) == 5'd1) ? 10'd2 : 10'd1;
  wire [FW-1:0] carrier_index = slot_index_d - carrier_back;
  wire [FW-1:0] carried_index = carrier_index + lead;
  wire sw_busy = (state_reg != ST_IDLE);
  wire late_ack = rx_ack & (state_reg == ST_IDLE) & legal(rx_code);
  // Cycles from msg_taken to the last beat on phy_tx_data: the link payload rides in the last
  // share at every width but x1, where two shares follow it.
  wire x1 = ((LANES >> width_reg) == 1);
  wire [16:0] send_delay = x1 ? 17'd2 : 17'd1;
  wire [`RGL_WIDTH_W-1:0] crossing_code = resolve(target_reg, prio_reg, rx_code, rx_prio);
  // A request for this end's own width is acked as well: after a link loss the two directions
  // can differ, and the change then brings the other one into line.
  wire [2:0] answer_op = legal(rx_code) ? `RGL_L0P_OP_ACK : `RGL_L0P_OP_REJECT;

  // start of a change towards target_next: wake the lanes first unless it shrinks
  task start_change;
    input [`RGL_WIDTH_W-1:0] code;
    begin
      target_next = code;
      wake_queued_next = 1'b0;
      wake_sent_next = 1'b0;
      echo_ok_next = 1'b0;
      // A change to the width already in force follows a link loss that left the directions
      // apart; its wake-ready lets a partner that grows announce.
      if (code <= width_reg) begin
        state_next = ST_WAKE;
      end else begin
        state_next = ST_ANNOUNCE;
        announce_index_next = carried_index;
        pend_next[MT_ANNOUNCE] = 1'b1;
      end
    end
  endtask

  always @(*) begin
    state_next = state_reg;
    target_next = target_reg;
    prio_next = prio_reg;
    timer_next = timer_reg;
    outcome_next = outcome_reg;
    req_sent_next = req_sent_reg;
    answer_op_next = answer_op_reg;
    answer_code_next = answer_code_reg;
    epoch_next = epoch_reg;
    announce_index_next = announce_index_reg;
    echo_ok_next = echo_ok_reg;
    wake_queued_next = wake_queued_reg;
    wake_sent_next = wake_sent_reg;
    own_next = own_reg;
    partner_wake_next = partner_wake_reg;
    lost_next = lost_reg;
    armed_next = armed_reg;
    arm_index_next = arm_index_reg;
    arm_code_next = arm_code_reg;
    arm_epoch_next = arm_epoch_reg;
    done_valid_next = done_valid_reg;
    done_epoch_next = done_epoch_reg;
    rx_width_next = rx_width_reg;
    pend_next = pend_reg;
    ev_done_next = 1'b0;
    ev_rejected_next = 1'b0;
    ev_abandoned_next = 1'b0;

    if (taken) begin
      pend_next[msg_type_reg] = 1'b0;
      if (msg_type_reg == MT_REQUEST) req_sent_next = 1'b1;
      if (msg_type_reg == MT_WAKE) wake_sent_next = 1'b1;
    end

    if (link_lost) begin
      // Link loss without retraining: the framing goes on, so a switch that may have been
      // echoed is still made at its index in both directions, or both ends would be out of
      // step with no retraining to bring them back. Only the negotiation ends here.
      if (state_reg == ST_REQUEST || state_reg == ST_WAKE) begin
        outcome_next = OUT_ABANDONED;
        ev_abandoned_next = 1'b1;
      end
      if (l0p_req) begin
        outcome_next = OUT_REJECTED;
        ev_rejected_next = 1'b1;
      end
      if (state_reg != ST_ANNOUNCE) state_next = ST_IDLE;
      pend_next = 5'd0;
      partner_wake_next = 1'b0;
      req_sent_next = 1'b0;

      // an echo that never left cannot make the partner switch
      if (echo_unsent) begin
        armed_next = 1'b0;
      end else if (rx_switch) begin
        armed_next = 1'b0;
        done_valid_next = 1'b1;
        done_epoch_next = arm_epoch_reg;
      end

      if (state_reg == ST_ANNOUNCE) begin
        lost_next = 1'b1;
        if (rx_echo_any && echo_match) echo_ok_next = 1'b1;
        if (switch_now) begin
          state_next = ST_IDLE;
          if (own_reg) begin
            outcome_next = OUT_DONE;
            ev_done_next = 1'b1;
          end
          epoch_next = ~epoch_reg;
        end else if (at_switch_point) begin
          // no announcement can go out until the link is active again
          state_next = ST_IDLE;
          outcome_next = OUT_ABANDONED;
          ev_abandoned_next = 1'b1;
        end
      end
    end else if (cancel) begin
      // Retraining: framing restarts at full width and every change is dropped.
      if (state_reg == ST_REQUEST || state_reg == ST_WAKE || state_reg == ST_ANNOUNCE) begin
        outcome_next = OUT_ABANDONED;
        ev_abandoned_next = 1'b1;
      end
      if (l0p_req) begin
        outcome_next = OUT_REJECTED;
        ev_rejected_next = 1'b1;
      end
      state_next = ST_IDLE;
      pend_next = 5'd0;
      armed_next = 1'b0;
      done_valid_next = 1'b0;
      partner_wake_next = 1'b0;
      req_sent_next = 1'b0;
      rx_width_next = `RGL_WIDTH_FULL;
    end else begin
      // RECEIVER SIDE
      if (rx_announce_new) begin
        armed_next = 1'b1;
        arm_index_next = rx_index;
        arm_code_next = rx_code;
        arm_epoch_next = rx_epoch;
        rx_width_next = rx_code;
        pend_next[MT_ECHO] = 1'b1;
      end else if (rx_switch) begin
        armed_next = 1'b0;
        done_valid_next = 1'b1;
        done_epoch_next = arm_epoch_reg;
      end
      // Only while waking, so that a late repeat of an earlier change cannot stand in for it.
      if (state_reg == ST_WAKE && (rx_wake || rx_announce_new) && rx_code == target_reg) begin
        partner_wake_next = 1'b1;
      end

      // SOFTWARE REQUEST
      // A request that is not taken up is counted rejected and is the last outcome; a change
      // in progress that ends later overwrites it with its own.
      if (l0p_req && (sw_busy || rx_req || late_ack || !legal(
              l0p_width
          ) || l0p_width == width_reg)) begin
        outcome_next = OUT_REJECTED;
        ev_rejected_next = 1'b1;
      end

      case (state_reg)
        ST_IDLE: begin
          if (rx_req) begin
            state_next = ST_ANSWER;
            timer_next = 17'd0;
            answer_code_next = rx_code;
            answer_op_next = answer_op;
            pend_next[MT_ANSWER] = 1'b1;
          end else if (late_ack) begin
            // The partner has started the change after this end abandoned it: follow, so
            // both directions end at one width. The abandon stays the outcome.
            own_next = 1'b0;
            start_change(rx_code);
          end else if (l0p_req && legal(l0p_width) && l0p_width != width_reg) begin
            state_next = ST_REQUEST;
            target_next = l0p_width;
            prio_next = l0p_prio;
            timer_next = 17'd0;
            req_sent_next = 1'b0;
            partner_wake_next = 1'b0;
            pend_next[MT_REQUEST] = 1'b1;
          end
        end

        ST_REQUEST: begin
          // The count runs from the taken cycle, so the event register rises in the cycle
          // the request was sent plus abandon_limit.
          if (taken && msg_type_reg == MT_REQUEST) timer_next = 17'd1;
          else if (req_sent_reg) timer_next = timer_plus;
          if (rx_ack) begin
            own_next = 1'b1;
            start_change(target_reg);
          end else if (rx_reject) begin
            state_next = ST_IDLE;
            outcome_next = OUT_REJECTED;
            ev_rejected_next = 1'b1;
          end else if (rx_req && (req_sent_reg || (taken && msg_type_reg == MT_REQUEST))) begin
            // Both requests are out: each end computes the same winner from the two, and the
            // losing end counts its own request rejected.
            own_next = (crossing_code == target_reg);
            if (crossing_code != target_reg) begin
              outcome_next = OUT_REJECTED;
              ev_rejected_next = 1'b1;
            end
            start_change(crossing_code);
          end else if (rx_req) begin
            // Own request never left: withdraw it and answer the partner's.
            outcome_next = OUT_REJECTED;
            ev_rejected_next = 1'b1;
            pend_next[MT_REQUEST] = 1'b0;
            state_next = ST_ANSWER;
            timer_next = 17'd0;
            answer_code_next = rx_code;
            answer_op_next = answer_op;
            pend_next[MT_ANSWER] = 1'b1;
          end else if (req_sent_reg && (timer_plus >= {1'b0, abandon_limit} + send_delay)) begin
            state_next = ST_IDLE;
            outcome_next = OUT_ABANDONED;
            ev_abandoned_next = 1'b1;
          end
        end

        ST_ANSWER: begin
          timer_next = timer_plus;
          if (taken && msg_type_reg == MT_ANSWER) begin
            if (answer_op_reg == `RGL_L0P_OP_ACK) begin
              own_next = 1'b0;
              start_change(answer_code_reg);
            end else begin
              state_next = ST_IDLE;
            end
          end else if (timer_plus + send_delay >= {1'b0, ack_limit}) begin
            // Taken later, the answer would be sent after the limit, so it is dropped.
            state_next = ST_IDLE;
            pend_next[MT_ANSWER] = 1'b0;
          end
        end

        ST_WAKE: begin
          if (target_lanes_ready && !wake_queued_reg) begin
            wake_queued_next   = 1'b1;
            pend_next[MT_WAKE] = 1'b1;
          end
          if (wake_sent_reg && partner_wake_reg) begin
            state_next = ST_ANNOUNCE;
            announce_index_next = carried_index;
            echo_ok_next = 1'b0;
            pend_next[MT_ANNOUNCE] = 1'b1;
          end
        end

        default: begin
          if (rx_echo && echo_match) begin
            echo_ok_next = 1'b1;
          end
          if (switch_now) begin
            state_next = ST_IDLE;
            if (own_reg) begin
              outcome_next = OUT_DONE;
              ev_done_next = 1'b1;
            end
            epoch_next = ~epoch_reg;
            partner_wake_next = 1'b0;
            pend_next[MT_ANNOUNCE] = 1'b0;
          end else if (at_switch_point && lost_reg) begin
            // The link left active since the announcement: the partner may never have armed,
            // and the switch is abandoned at its index as during the loss itself.
            state_next = ST_IDLE;
            outcome_next = OUT_ABANDONED;
            ev_abandoned_next = 1'b1;
            partner_wake_next = 1'b0;
            pend_next[MT_ANNOUNCE] = 1'b0;
          end else if (at_switch_point) begin
            // No echo before the index: announce a later one.
            announce_index_next = carried_index;
            echo_ok_next = 1'b0;
            pend_next[MT_ANNOUNCE] = 1'b1;
          end
        end
      endcase

      // Until the announcement is taken its index follows the flit that would carry it, so
      // the index sent is always the carrying flit's own plus the lead.
      if (state_next == ST_ANNOUNCE && pend_next[MT_ANNOUNCE]) begin
        announce_index_next = carried_index;
      end
    end

    // a new change starts without the mark of a loss
    if (state_next != ST_ANNOUNCE) lost_next = 1'b0;
  end

  // MESSAGE SELECT
  // A presented message keeps its type until taken; its fields follow the state.
  function [2:0] first_pending;
    input [5:1] pending;
    begin
      if (pending[MT_ECHO]) first_pending = MT_ECHO;
      else if (pending[MT_ANSWER]) first_pending = MT_ANSWER;
      else if (pending[MT_ANNOUNCE]) first_pending = MT_ANNOUNCE;
      else if (pending[MT_WAKE]) first_pending = MT_WAKE;
      else if (pending[MT_REQUEST]) first_pending = MT_REQUEST;
      else first_pending = MT_NONE;
    end
  endfunction

  function [`RGL_MSG_W-1:0] l0p_msg;
    input [2:0] op;
    input [`RGL_WIDTH_W-1:0] code;
    input prio;
    input epoch;
    input [FW-1:0] index;
    begin
      l0p_msg = {`RGL_KIND_CTRL, `RGL_SUB_L0P, op, code, prio, epoch, 1'b0, index};
    end
  endfunction

  always @(*) begin
    if (msg_type_reg != MT_NONE && !taken && pend_next[msg_type_reg]) begin
      msg_type_next = msg_type_reg;
    end else begin
      msg_type_next = first_pending(pend_next);
    end
    case (msg_type_next)
      MT_ECHO:
      msg_next = l0p_msg(`RGL_L0P_OP_ECHO, arm_code_next, 1'b0, arm_epoch_next, arm_index_next);
      MT_ANSWER: msg_next = l0p_msg(answer_op_next, answer_code_next, 1'b0, 1'b0, {FW{1'b0}});
      MT_ANNOUNCE:
      msg_next = l0p_msg(`RGL_L0P_OP_ANNOUNCE, target_next, 1'b0, epoch_next, announce_index_next);
      MT_WAKE: msg_next = l0p_msg(`RGL_L0P_OP_WAKE, target_next, 1'b0, 1'b0, {FW{1'b0}});
      MT_REQUEST: msg_next = l0p_msg(`RGL_L0P_OP_REQ, target_next, prio_next, 1'b0, {FW{1'b0}});
      default: msg_next = {`RGL_MSG_W{1'b0}};
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      target_reg <= `RGL_WIDTH_FULL;
      prio_reg <= 1'b0;
      timer_reg <= 17'd0;
      outcome_reg <= OUT_NONE;
      req_sent_reg <= 1'b0;
      answer_op_reg <= `RGL_L0P_OP_REJECT;
      answer_code_reg <= `RGL_WIDTH_FULL;
      epoch_reg <= 1'b0;
      announce_index_reg <= {FW{1'b0}};
      echo_ok_reg <= 1'b0;
      wake_queued_reg <= 1'b0;
      wake_sent_reg <= 1'b0;
      own_reg <= 1'b0;
      partner_wake_reg <= 1'b0;
      lost_reg <= 1'b0;
      armed_reg <= 1'b0;
      arm_index_reg <= {FW{1'b0}};
      arm_code_reg <= `RGL_WIDTH_FULL;
      arm_epoch_reg <= 1'b0;
      done_valid_reg <= 1'b0;
      done_epoch_reg <= 1'b0;
      rx_width_reg <= `RGL_WIDTH_FULL;
      pend_reg <= 5'd0;
      msg_type_reg <= MT_NONE;
      msg_reg <= {`RGL_MSG_W{1'b0}};
      ev_done_reg <= 1'b0;
      ev_rejected_reg <= 1'b0;
      ev_abandoned_reg <= 1'b0;
    end else begin
      state_reg <= state_next;
      target_reg <= target_next;
      prio_reg <= prio_next;
      timer_reg <= timer_next;
      outcome_reg <= outcome_next;
      req_sent_reg <= req_sent_next;
      answer_op_reg <= answer_op_next;
      answer_code_reg <= answer_code_next;
      epoch_reg <= epoch_next;
      announce_index_reg <= announce_index_next;
      echo_ok_reg <= echo_ok_next;
      wake_queued_reg <= wake_queued_next;
      wake_sent_reg <= wake_sent_next;
      own_reg <= own_next;
      partner_wake_reg <= partner_wake_next;
      lost_reg <= lost_next;
      armed_reg <= armed_next;
      arm_index_reg <= arm_index_next;
      arm_code_reg <= arm_code_next;
      arm_epoch_reg <= arm_epoch_next;
      done_valid_reg <= done_valid_next;
      done_epoch_reg <= done_epoch_next;
      rx_width_reg <= rx_width_next;
      pend_reg <= pend_next;
      msg_type_reg <= msg_type_next;
      msg_reg <= msg_next;
      ev_done_reg <= ev_done_next;
      ev_rejected_reg <= ev_rejected_next;
      ev_abandoned_reg <= ev_abandoned_next;
    end
  end

  // RECEIVE SWITCH
  // The striper applies the width two flits after the one it is showing, so the switch is
  // raised while the flit two before the armed index is on its output.
  assign rx_switch = armed_reg & phy_ready & (rx_flit_index == arm_index_reg - {{(FW - 2) {1'b0}}, 2'd2});

  // LANE POWER
  // Lanes used by either direction, or being woken for growth, stay powered. A flit's beats
  // leave three cycles after its shares, so the transmit width of T2 to T4 counts as well.
  reg [`RGL_WIDTH_W-1:0] tx_width_t2_reg;
  reg [`RGL_WIDTH_W-1:0] tx_width_t3_reg;
  reg [`RGL_WIDTH_W-1:0] tx_width_t4_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tx_width_t2_reg <= `RGL_WIDTH_FULL;
      tx_width_t3_reg <= `RGL_WIDTH_FULL;
      tx_width_t4_reg <= `RGL_WIDTH_FULL;
    end else begin
      tx_width_t2_reg <= width_reg;
      tx_width_t3_reg <= tx_width_t2_reg;
      tx_width_t4_reg <= tx_width_t3_reg;
    end
  end

  // The receive width is in force once the last flit before the armed index has arrived; until
  // then both the old and the new width count.
  reg rx_moving_reg;
  reg [`RGL_WIDTH_W-1:0] rx_moving_code_reg;
  reg [FW-1:0] rx_moving_index_reg;
  reg [`RGL_WIDTH_W-1:0] rx_in_force_reg;
  wire rx_moved = rx_moving_reg & (rx_flit_index == rx_moving_index_reg - {{(FW - 1) {1'b0}}, 1'b1});

  always @(posedge clk) begin
    if (!rst_n || !phy_ready) begin
      rx_moving_reg <= 1'b0;
      rx_moving_code_reg <= `RGL_WIDTH_FULL;
      rx_moving_index_reg <= {FW{1'b0}};
      rx_in_force_reg <= `RGL_WIDTH_FULL;
    end else if (rx_switch) begin
      rx_moving_reg <= 1'b1;
      rx_moving_code_reg <= arm_code_reg;
      rx_moving_index_reg <= arm_index_reg;
    end else if (rx_moved) begin
      rx_moving_reg   <= 1'b0;
      rx_in_force_reg <= rx_moving_code_reg;
    end
  end

  wire waking = ((state_reg == ST_WAKE) || (state_reg == ST_ANNOUNCE)) & growing;
  wire [LANES-1:0] tx_lanes = lane_mask(
      width_reg
  ) | lane_mask(
      tx_width_t2_reg
  ) | lane_mask(
      tx_width_t3_reg
  ) | lane_mask(
      tx_width_t4_reg
  );
  wire [LANES-1:0] rx_lanes = lane_mask(
      rx_in_force_reg
  ) | (rx_moving_reg ? lane_mask(
      rx_moving_code_reg
  ) : {LANES{1'b0}}) | (armed_reg ? lane_mask(
      arm_code_reg
  ) : {LANES{1'b0}});
  wire [LANES-1:0] lanes_used = tx_lanes | rx_lanes | (waking ? target_mask : {LANES{1'b0}});

  // OUTPUTS
  assign phy_lane_idle = ~lanes_used;
  assign msg_valid = (msg_type_reg != MT_NONE);
  assign msg = msg_reg;
  assign tx_run = run_reg;
  assign tx_slot_start = slot_start_reg;
  assign tx_slot_end = slot_end_reg;
  assign tx_share = share_reg;
  assign tx_width = width_reg;
  assign rx_width = rx_width_reg;
  assign width = width_reg;
  assign l0p_state = state_reg;
  assign l0p_outcome = outcome_reg;
  assign ev_l0p_done = ev_done_reg;
  assign ev_l0p_rejected = ev_rejected_reg;
  assign ev_l0p_abandoned = ev_abandoned_reg;

endmodule
