// L0p width-change protocol: requests, answers, wake, announcement and switch.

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
    output wire                    ev_l0p_abandoned,
    output wire                    retrain_req
);

  `include "rgl_width.vh"

  localparam FW = `RGL_FIDX_W;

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

  // message types, as in the message select
  localparam [2:0] MT_ECHO = 3'd1;
  localparam [2:0] MT_ANSWER = 3'd2;
  localparam [2:0] MT_ANNOUNCE = 3'd3;
  localparam [2:0] MT_WAKE = 3'd4;
  localparam [2:0] MT_REQUEST = 3'd5;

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
  reg announced_reg;  // an announcement of this change has been formed
  reg announced_next;
  reg start_valid;  // a change starts towards start_code
  reg [`RGL_WIDTH_W-1:0] start_code;

  // PENDING MESSAGES, indexed by type; the echo is the receive side's
  reg [5:2] pend_reg;
  reg [5:2] pend_next;

  // EVENTS
  reg ev_done_next;
  reg ev_rejected_next;
  reg ev_abandoned_next;
  reg ev_done_reg;
  reg ev_rejected_reg;
  reg ev_abandoned_reg;

  // TRANSMIT FRAMING
  wire at_switch_point;
  wire switch_now;
  wire [FW-1:0] carried_index;
  wire [`RGL_WIDTH_W-1:0] width_now;
  wire [LANES-1:0] tx_lanes;

  rgl_width_frame #(
      .LANES(LANES)
  ) u_frame (
      .clk            (clk),
      .rst_n          (rst_n),
      .phy_ready      (phy_ready),
      .announcing     ((state_reg == ST_ANNOUNCE) & active),
      .announce_index (announce_index_reg),
      .echo_ok        (echo_ok_reg),
      .target         (target_reg),
      .at_switch_point(at_switch_point),
      .switch_now     (switch_now),
      .carried_index  (carried_index),
      .tx_run         (tx_run),
      .tx_slot_start  (tx_slot_start),
      .tx_slot_end    (tx_slot_end),
      .tx_share       (tx_share),
      .tx_width       (width_now),
      .tx_lanes       (tx_lanes)
  );

  // MESSAGES
  wire rx_req;
  wire rx_ack;
  wire rx_reject;
  wire rx_announce;
  wire rx_echo;
  wire rx_wake;
  wire [`RGL_WIDTH_W-1:0] rx_code;
  wire rx_prio;
  wire rx_epoch;
  wire [FW-1:0] rx_index;
  wire [5:1] taken_type;
  wire echo_pending_next;
  wire [`RGL_WIDTH_W-1:0] echo_code_next;
  wire echo_epoch_next;
  wire [FW-1:0] echo_index_next;

  rgl_width_msg u_msg (
      .clk           (clk),
      .rst_n         (rst_n),
      .active        (active),
      .rx_lp_valid   (rx_lp_valid),
      .rx_good       (rx_good),
      .rx_lp         (rx_lp),
      .rx_req        (rx_req),
      .rx_ack        (rx_ack),
      .rx_reject     (rx_reject),
      .rx_announce   (rx_announce),
      .rx_echo       (rx_echo),
      .rx_wake       (rx_wake),
      .rx_code       (rx_code),
      .rx_prio       (rx_prio),
      .rx_epoch      (rx_epoch),
      .rx_index      (rx_index),
      .pending       (pend_next),
      .echo_pending  (echo_pending_next),
      .answer_op     (answer_op_next),
      .answer_code   (answer_code_next),
      .target        (target_next),
      .prio          (prio_next),
      .epoch         (epoch_next),
      .announce_index(announce_index_next),
      .echo_code     (echo_code_next),
      .echo_epoch    (echo_epoch_next),
      .echo_index    (echo_index_next),
      .msg_valid     (msg_valid),
      .msg           (msg),
      .msg_taken     (msg_taken),
      .taken_type    (taken_type)
  );

  // CHANGE CONTROL
  wire [LANES-1:0] target_mask = lane_mask(target_reg);
  wire target_lanes_ready = &(phy_lane_ready | ~target_mask);
  wire growing = (target_reg < width_now);
  wire cancel = ~phy_ready | ~active | link_reset;
  wire link_lost = phy_ready & (~active | link_reset);
  wire request_taken = taken_type[MT_REQUEST];
  wire echo_match = (rx_epoch == epoch_reg) & (rx_index == announce_index_reg);
  wire [16:0] timer_plus = timer_reg + 17'd1;
  wire sw_busy = (state_reg != ST_IDLE);
  wire late_ack = rx_ack & (state_reg == ST_IDLE) & legal(rx_code);
  // Cycles from msg_taken to the last beat on phy_tx_data: the link payload rides in the last
  // share at every width but x1, where two shares follow it. The small build's striper sends a
  // share three cycles later than the large build's. A message is taken in T3, so the widths
  // of the shares in T2 and T3 decide, not the framing width, which is ahead of them by up
  // to two cycles after a switch.
  localparam [16:0] STRIPE_DELAY = (LANES >= 16) ? 17'd0 : 17'd3;
  localparam [16:0] BASE_DELAY = 17'd1 + STRIPE_DELAY;
  reg late_t2_reg;  // a flit that takes a message in the next cycle sends it a cycle later
  reg late_t3_reg;  // so does the flit that takes one now

  always @(posedge clk) begin
    if (!rst_n) begin
      late_t2_reg <= 1'b0;
      late_t3_reg <= 1'b0;
    end else begin
      late_t2_reg <= (LANES >> width_now) == 1;
      late_t3_reg <= late_t2_reg;
    end
  end

  wire [16:0] send_delay = BASE_DELAY + {16'd0, late_t2_reg};  // of a take in the next cycle
  wire [`RGL_WIDTH_W-1:0] crossing_code = resolve(target_reg, prio_reg, rx_code, rx_prio);
  // A request for this end's own width is acked as well: after a link loss the two directions
  // can differ, and the change then brings the other one into line.
  wire [2:0] answer_op = legal(rx_code) ? `RGL_L0P_OP_ACK : `RGL_L0P_OP_REJECT;
  // An answer first offered in the next cycle is sent 1 + send_delay cycles after the request
  // took effect. Below that limit it is never offered, as it could only be sent late.
  wire answer_in_time = (17'd1 + send_delay <= {1'b0, ack_limit});

  // RECEIVE SIDE
  wire rx_announce_new;
  wire rx_armed;
  wire [LANES-1:0] rx_lanes;

  rgl_width_arm #(
      .LANES(LANES)
  ) u_arm (
      .clk              (clk),
      .rst_n            (rst_n),
      .phy_ready        (phy_ready),
      .link_lost        (link_lost),
      .cancel           (cancel),
      .rx_announce      (rx_announce),
      .rx_code          (rx_code),
      .rx_epoch         (rx_epoch),
      .rx_index         (rx_index),
      .rx_flit_index    (rx_flit_index),
      .rx_announce_new  (rx_announce_new),
      .echo_taken       (taken_type[MT_ECHO]),
      .echo_pending_next(echo_pending_next),
      .echo_code_next   (echo_code_next),
      .echo_epoch_next  (echo_epoch_next),
      .echo_index_next  (echo_index_next),
      .rx_switch        (rx_switch),
      .rx_armed         (rx_armed),
      .rx_width         (rx_width),
      .rx_lanes         (rx_lanes)
  );

  always @(*) begin
    state_next = state_reg;
    target_next = target_reg;
    prio_next = prio_reg;
    timer_next = timer_reg;
    outcome_next = outcome_reg;
    req_sent_next = req_sent_reg | request_taken;
    answer_op_next = answer_op_reg;
    answer_code_next = answer_code_reg;
    epoch_next = epoch_reg;
    announce_index_next = announce_index_reg;
    echo_ok_next = echo_ok_reg;
    wake_queued_next = wake_queued_reg;
    wake_sent_next = wake_sent_reg | taken_type[MT_WAKE];
    own_next = own_reg;
    partner_wake_next = partner_wake_reg;
    announced_next = announced_reg | taken_type[MT_ANNOUNCE];
    pend_next = pend_reg & ~taken_type[5:2];
    start_valid = 1'b0;
    start_code = target_reg;
    ev_done_next = 1'b0;
    ev_rejected_next = 1'b0;
    ev_abandoned_next = 1'b0;

    if (cancel) begin
      // A link exit or retraining ends every change here. An exit with a switch pending asks
      // for retraining below, which brings the partner back to full width as well. An
      // abandon is counted only by the end whose request the change is.
      if (state_reg == ST_REQUEST ||
          ((state_reg == ST_WAKE || state_reg == ST_ANNOUNCE) && own_reg)) begin
        outcome_next = OUT_ABANDONED;
        ev_abandoned_next = 1'b1;
      end
      if (l0p_req) begin
        outcome_next = OUT_REJECTED;
        ev_rejected_next = 1'b1;
      end
      state_next = ST_IDLE;
      pend_next = 4'd0;
      partner_wake_next = 1'b0;
      req_sent_next = 1'b0;
    end else begin
      // Only while waking, so that a late repeat of an earlier change cannot stand in for it.
      if (state_reg == ST_WAKE && (rx_wake || rx_announce_new) && rx_code == target_reg) begin
        partner_wake_next = 1'b1;
      end

      // SOFTWARE REQUEST
      // A request that is not taken up is counted rejected and is the last outcome; a change
      // in progress that ends later overwrites it with its own.
      if (l0p_req && (sw_busy || rx_req || late_ack || !legal(
              l0p_width
          ) || l0p_width == width_now)) begin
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
            pend_next[MT_ANSWER] = answer_in_time;
          end else if (late_ack) begin
            // The partner has started the change after this end abandoned it: follow, so
            // both directions end at one width. The abandon stays the outcome.
            own_next = 1'b0;
            start_valid = 1'b1;
            start_code = rx_code;
          end else if (l0p_req && legal(l0p_width) && l0p_width != width_now) begin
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
          // The count runs from the taken cycle, one lower if the taking flit is at x1, so the
          // event register rises in the cycle the request was sent plus abandon_limit.
          if (request_taken) timer_next = late_t3_reg ? 17'd0 : 17'd1;
          else if (req_sent_reg) timer_next = timer_plus;
          if (rx_ack) begin
            own_next = 1'b1;
            start_valid = 1'b1;
          end else if (rx_reject) begin
            state_next = ST_IDLE;
            outcome_next = OUT_REJECTED;
            ev_rejected_next = 1'b1;
          end else if (rx_req && (req_sent_reg || request_taken)) begin
            // Both requests are out: each end computes the same winner from the two, and the
            // losing end counts its own request rejected.
            own_next = (crossing_code == target_reg);
            if (crossing_code != target_reg) begin
              outcome_next = OUT_REJECTED;
              ev_rejected_next = 1'b1;
            end
            start_valid = 1'b1;
            start_code  = crossing_code;
          end else if (rx_req) begin
            // Own request never left: withdraw it and answer the partner's.
            outcome_next = OUT_REJECTED;
            ev_rejected_next = 1'b1;
            pend_next[MT_REQUEST] = 1'b0;
            state_next = ST_ANSWER;
            timer_next = 17'd0;
            answer_code_next = rx_code;
            answer_op_next = answer_op;
            pend_next[MT_ANSWER] = answer_in_time;
          end else if (req_sent_reg && (timer_plus >= {1'b0, abandon_limit} + BASE_DELAY)) begin
            state_next = ST_IDLE;
            outcome_next = OUT_ABANDONED;
            ev_abandoned_next = 1'b1;
          end
        end

        ST_ANSWER: begin
          timer_next = timer_plus;
          if (taken_type[MT_ANSWER]) begin
            if (answer_op_reg == `RGL_L0P_OP_ACK) begin
              own_next = 1'b0;
              start_valid = 1'b1;
              start_code = answer_code_reg;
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
          end else if (at_switch_point) begin
            // No echo before the index: announce a later one.
            announce_index_next = carried_index;
            echo_ok_next = 1'b0;
            pend_next[MT_ANNOUNCE] = 1'b1;
          end
        end
      endcase

      // START OF A CHANGE
      // Lanes are woken first unless the change shrinks. A change to the width already in
      // force follows a link loss that left the directions apart; its wake-ready lets a
      // partner that grows announce.
      if (start_valid) begin
        target_next = start_code;
        wake_queued_next = 1'b0;
        wake_sent_next = 1'b0;
        echo_ok_next = 1'b0;
        if (start_code <= width_now) begin
          state_next = ST_WAKE;
        end else begin
          state_next = ST_ANNOUNCE;
          pend_next[MT_ANNOUNCE] = 1'b1;
        end
      end

      // Until the announcement is taken its index follows the flit that would carry it, so
      // the index sent is always the carrying flit's own plus the lead.
      if (state_next == ST_ANNOUNCE && pend_next[MT_ANNOUNCE]) begin
        announce_index_next = carried_index;
      end
    end

    if (state_next != ST_ANNOUNCE) announced_next = 1'b0;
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
      announced_reg <= 1'b0;
      pend_reg <= 4'd0;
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
      announced_reg <= announced_next;
      pend_reg <= pend_next;
      ev_done_reg <= ev_done_next;
      ev_rejected_reg <= ev_rejected_next;
      ev_abandoned_reg <= ev_abandoned_next;
    end
  end

  // RETRAIN ON A LINK EXIT
  // Whole flits lost around an exit would put the partner's switch on another flit, so an
  // exit while a switch is pending or armed restarts the framing instead. The transmit side
  // stays pending until the switch flit's first beat is on phy_tx_data, because the flits
  // before it can still be lost until then.
  localparam SWITCH_TAIL = (LANES >= 16) ? 4 : 7;

  reg [SWITCH_TAIL-1:0] switch_tail_reg;
  reg retrain_reg;
  wire tx_pending = announced_reg | (|switch_tail_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      switch_tail_reg <= {SWITCH_TAIL{1'b0}};
      retrain_reg <= 1'b0;
    end else begin
      switch_tail_reg <= {switch_tail_reg[SWITCH_TAIL-2:0], switch_now};
      retrain_reg <= phy_ready & link_reset & (tx_pending | rx_armed);
    end
  end

  // LANE POWER
  // Lanes used by either direction, or being woken for growth, stay powered.
  wire waking = ((state_reg == ST_WAKE) || (state_reg == ST_ANNOUNCE)) & growing;
  wire [LANES-1:0] lanes_used = tx_lanes | rx_lanes | (waking ? target_mask : {LANES{1'b0}});

  // OUTPUTS
  assign phy_lane_idle = ~lanes_used;
  assign tx_width = width_now;
  assign width = width_now;
  assign l0p_state = state_reg;
  assign l0p_outcome = outcome_reg;
  assign ev_l0p_done = ev_done_reg;
  assign ev_l0p_rejected = ev_rejected_reg;
  assign ev_l0p_abandoned = ev_abandoned_reg;
  assign retrain_req = retrain_reg;

endmodule
