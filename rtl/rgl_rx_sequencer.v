// Receive sequencer: duplicate drop, hold slots, in-order release and naks.

`include "rgl_defs.vh"

module rgl_rx_sequencer #(
    parameter LANES = 16
) (
    input wire clk,
    input wire rst_n,

    input wire [`RGL_LINK_W-1:0] link_state,
    input wire                   link_reset,
    input wire [            8:0] hold_room,
    input wire [           15:0] nak_retry,
    input wire [            7:0] held_repeat,
    input wire [`RGL_WIDTH_W-1:0] tx_width,  // transmit framing, T1

    // FEC, R2 and R4, a beat a cycle from R2 on the small build
    input wire [(LANES >= 16 ? `RGL_PAY_BITS : `RGL_BEAT_BITS)-1:0] fe_flit_words,
    input wire [                                   `RGL_BEAT_W-1:0] fe_flit_beat,
    input wire [                                  `RGL_COUNT_W-1:0] fe_flit_count,
    input wire                                                      fe_flit_valid,
    input wire                                                      fe_lp_valid,
    input wire                                                      fe_good,
    input wire [                                     `RGL_LP_W-1:0] fe_lp,
    input wire                                                      fe_lead_valid,
    input wire [                                   `RGL_BEAT_W-1:0] fe_lead_beat,
    input wire [                                 `RGL_BEAT_BITS-1:0] fe_lead_words,

    // UNPACKER, R2 and R4, a beat a cycle from R2 on the small build
    output wire                                                      upk_valid,
    output wire [(LANES >= 16 ? `RGL_PAY_BITS : `RGL_BEAT_BITS)-1:0] upk_words,
    output wire [                                   `RGL_BEAT_W-1:0] upk_beat,
    output wire [                                  `RGL_COUNT_W-1:0] upk_count,
    output wire                                                      upk_deliver,
    output wire                                                      upk_lead_valid,
    output wire [                                   `RGL_BEAT_W-1:0] upk_lead_beat,
    output wire [                                 `RGL_BEAT_BITS-1:0] upk_lead_words,

    // LINK PAYLOAD
    output wire [`RGL_SEQ_W-1:0] ack_seq,
    output wire                  msg_valid,
    output wire [`RGL_MSG_W-1:0] msg,
    input  wire                  msg_taken,

    output wire ev_duplicate,
    output wire ev_held,
    output wire ev_nak_sent,
    output wire ev_gbn_nak,
    output wire ev_rx_flit
);

  localparam SLOTS = (LANES >= 16) ? 256 : 64;
  localparam SLOT_W = (LANES >= 16) ? 8 : 6;
  localparam SEQ_W = `RGL_SEQ_W;
  // a hold row: the flit and its count, or one beat on the small build
  localparam DATA_W = (LANES >= 16) ? `RGL_PAY_BITS + `RGL_COUNT_W : `RGL_BEAT_BITS;
  localparam [SEQ_W-1:0] SLOTS_SEQ = SLOTS;
  localparam [SEQ_W:0] SLOTS_COUNT = SLOTS;

  wire active = link_state == `RGL_LINK_ACTIVE;

  `include "rgl_seq.vh"

  // STATE
  reg [SEQ_W-1:0] rel_reg;  // next number to release from a slot
  reg [SEQ_W-1:0] commit_reg;  // first number neither released nor held, the ack
  reg [SLOTS-1:0] slot_valid_reg;
  // A slot is only written with a number whose low bits are its index, so the lookups that
  // follow a pointer compare the high bits alone.
  reg [SEQ_W-1:0] slot_seq_reg[0:SLOTS-1];
  reg [SEQ_W:0] held_reg;  // valid slots
  reg [SEQ_W-1:0] hi_reg;  // one past the highest held number

  // release pipeline: read issued, data at R2, at R3, at R4
  reg rd_r2_reg;
  reg rel_r3_reg;
  reg rel_r4_reg;

  // arrival pipeline
  reg arr_r3_reg;
  reg arr_r4_reg;
  reg shown_r3_reg;  // words went to the unpacker as a possible delivery
  reg shown_r4_reg;
  reg [DATA_W-1:0] data_r3_reg;
  reg [DATA_W-1:0] data_r4_reg;

  // BUSY, registered
  // While anything is held or a release is in flight, the unpacker input
  // takes releases and every good arrival goes to its slot.
  wire arrival;  // first beat of an arrival from the FEC, R2
  wire rel_beats;  // small build: a release beat is on the unpacker input
  wire busy = (held_reg != {(SEQ_W + 1) {1'b0}}) | rd_r2_reg | rel_r3_reg | rel_r4_reg | rel_beats;

  // RELEASE READ
  wire [SLOT_W-1:0] rel_slot = rel_reg[SLOT_W-1:0];
  wire rd_ready;
  reg rel_held_reg;  // the slot of rel_reg holds rel_reg
  wire rel_held = rel_held_reg;
  wire rel_missing = ~rel_held;
  wire rel_phase;  // small build: a release read meets no hold write if it starts now
  wire rd_issue = active & rel_held & rd_ready & rel_phase;

  // R2 UNPACKER INPUT
  wire [DATA_W-1:0] hold_rdata;
  wire shown_r2 = active & arrival & ~rd_r2_reg & ~busy;

  // R4 DECISION
  wire [`RGL_COUNT_W-1:0] lp_count = fe_lp[`RGL_LP_COUNT];
  wire [SEQ_W-1:0] seq = fe_lp[`RGL_LP_SEQ];
  wire lp_payload = (lp_count != `RGL_COUNT_NOP) & (lp_count != `RGL_COUNT_INIT);
  wire good_flit = active & fe_lp_valid & fe_good & lp_payload & arr_r4_reg;
  wire bad_flit = active & fe_lp_valid & ~fe_good;

  wire [SEQ_W-1:0] seq_dist = seq_minus(seq, rel_reg);
  wire [SEQ_W-1:0] commit_dist = seq_minus(seq, commit_reg);
  wire seq_at_rel = seq == rel_reg;
  wire [SLOT_W-1:0] slot = seq[SLOT_W-1:0];
  // The sender's span is measured from the ack, so the duplicate test is too:
  // every number in half the space before the ack is delivered or held.
  wire older = commit_dist[SEQ_W-1];
  wire in_slot = slot_valid_reg[slot] & (slot_seq_reg[slot] == seq);
  wire releasing = rd_issue & seq_at_rel;
  wire duplicate = good_flit & (older | in_slot | releasing);
  wire fresh = good_flit & ~duplicate;
  wire deliver_now = fresh & seq_at_rel & shown_r4_reg & ~busy;
  wire far = seq_dist >= SLOTS_SEQ;
  // one past the highest held number, the release pointer when none is held
  // hi_reg - rel_reg and the test on it are kept in registers, so that the
  // hold decision starts from them and not from a subtract
  reg [SEQ_W-1:0] hi_raw_reg;
  reg none_held_reg;
  wire [SEQ_W-1:0] hi_raw = hi_raw_reg;
  wire none_held = none_held_reg;
  wire [SEQ_W-1:0] hi_dist = none_held ? {SEQ_W{1'b0}} : hi_raw;
  wire [SEQ_W-1:0] hi_now = none_held ? rel_reg : hi_reg;
  wire [SEQ_W:0] free_slots = SLOTS_COUNT - held_reg;
  wire room = free_slots >= {{(SEQ_W - 8) {1'b0}}, hold_room};
  wire seq_below_hi = seq_less(seq_dist, hi_dist);
  wire fills = seq_at_rel | seq_below_hi;
  wire hold = fresh & ~deliver_now & ~far & (fills | room);
  // A hold only ever finds its slot free, so the slot's number and info are written for
  // every arrival that finds it free, which keeps the late hold decision off their enables.
  wire stash = arr_r4_reg & ~slot_valid_reg[slot];
  wire drop = fresh & ~deliver_now & ~hold;

  assign upk_deliver = active & (rel_r4_reg | deliver_now);
  assign ack_seq = commit_reg;

  // HOLD BUFFER AND UNPACKER INPUT
  generate
    if (LANES >= 16) begin : g_flit
      // The whole flit comes in one beat, always beat 0.
      // verilator lint_off UNUSEDSIGNAL
      wire [`RGL_BEAT_W-1:0] unused_beat = fe_flit_beat;
      wire unused_lead = fe_lead_valid | (|fe_lead_beat) | (|fe_lead_words);
      // verilator lint_on UNUSEDSIGNAL

      assign upk_lead_valid = 1'b0;
      assign upk_lead_beat = {`RGL_BEAT_W{1'b0}};
      assign upk_lead_words = {`RGL_BEAT_BITS{1'b0}};

      assign arrival = fe_flit_valid;
      assign rel_beats = 1'b0;
      assign rel_phase = 1'b1;
      assign upk_valid = active & (rd_r2_reg | fe_flit_valid);
      assign upk_words = rd_r2_reg ? hold_rdata[`RGL_PAY_BITS-1:0] : fe_flit_words;
      assign upk_count = rd_r2_reg ? hold_rdata[`RGL_PAY_BITS+:`RGL_COUNT_W] : fe_flit_count;
      assign upk_beat = {`RGL_BEAT_W{1'b0}};

      always @(posedge clk) begin
        if (fe_flit_valid) data_r3_reg <= {fe_flit_count, fe_flit_words};
        data_r4_reg <= data_r3_reg;
      end

      rgl_hold_buffer #(
          .WIDTH (DATA_W),
          .SLOTS (SLOTS),
          .SLOT_W(SLOT_W)
      ) u_hold (
          .clk     (clk),
          .rst_n   (rst_n),
          .clear   (link_reset),
          .rd_ready(rd_ready),
          .rd_valid(rd_issue),
          .rd_slot (rel_slot),
          .rd_data (hold_rdata),
          .wr_valid(hold),
          .wr_slot (slot),
          .wr_data (data_r4_reg)
      );
    end else begin : g_beat
      // WINDOWS OF BEATS
      // A flit goes to the unpacker as a window of beats in consecutive cycles, from its first
      // beat in R2 up to beat 3. An arrival's window is the one the FEC presents. A hold writes
      // the window's beats two cycles later, from R4, and a release reads the same window back.
      localparam integer LAST_BEAT_I = `RGL_BEATS - 1;
      localparam [`RGL_BEAT_W-1:0] LAST_BEAT = LAST_BEAT_I[`RGL_BEAT_W-1:0];
      localparam INFO_W = `RGL_COUNT_W + `RGL_BEAT_W;

      reg fe_more_reg;  // the FEC's window goes on
      reg shown_more_reg;  // the shown arrival's window goes on
      reg rel_on_reg;  // a release beat is on the unpacker input
      reg [`RGL_BEAT_W-1:0] rel_beat_reg;
      reg [`RGL_COUNT_W-1:0] rel_count_reg;
      reg [`RGL_BEAT_W-1:0] beat_r3_reg;
      reg [`RGL_BEAT_W-1:0] beat_r4_reg;
      reg [INFO_W-1:0] info_reg[0:SLOTS-1];  // count and first beat of each slot's flit

      wire fe_last = fe_flit_beat == LAST_BEAT;
      wire shown_beat = fe_flit_valid & (shown_r2 | shown_more_reg);
      wire [INFO_W-1:0] rel_info = info_reg[rel_slot];

      assign arrival = fe_flit_valid & ~fe_more_reg;
      assign rel_beats = rel_on_reg;

      // RELEASE PHASE
      // Hold beat b of an arrival is written in R4+b and release beat b read in X+b, in the
      // bank of the beat's parity. A release that starts an even number of cycles after an
      // arrival's R2, up to four, could meet that arrival's hold write, so it waits a cycle.
      reg [2:0] since_arrival_reg;  // cycles since the last arrival's R2, saturated

      always @(posedge clk) begin
        if (!rst_n || link_reset) since_arrival_reg <= 3'd7;
        else if (arrival) since_arrival_reg <= 3'd1;
        else if (since_arrival_reg != 3'd7) since_arrival_reg <= since_arrival_reg + 3'd1;
      end

      assign rel_phase = ~arrival & (since_arrival_reg != 3'd2) & (since_arrival_reg != 3'd4);
      assign upk_valid = active & (rel_on_reg | shown_beat);
      assign upk_words = rel_on_reg ? hold_rdata : fe_flit_words;
      assign upk_beat = rel_on_reg ? rel_beat_reg : fe_flit_beat;
      assign upk_count = rel_on_reg ? rel_count_reg : fe_flit_count;

      // The lead beat goes with a shown arrival only, a release never has one.
      assign upk_lead_valid = shown_r2 & fe_lead_valid;
      assign upk_lead_beat = fe_lead_beat;
      assign upk_lead_words = fe_lead_words;

      always @(posedge clk) begin
        if (!rst_n || link_reset) begin
          fe_more_reg <= 1'b0;
          shown_more_reg <= 1'b0;
          rel_on_reg <= 1'b0;
        end else begin
          fe_more_reg <= fe_flit_valid & ~fe_last;
          shown_more_reg <= shown_beat & ~fe_last;
          if (rd_issue) rel_on_reg <= 1'b1;
          else if (rel_beat_reg == LAST_BEAT) rel_on_reg <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (rd_issue) begin
          rel_beat_reg  <= rel_info[`RGL_BEAT_W-1:0];
          rel_count_reg <= rel_info[INFO_W-1:`RGL_BEAT_W];
        end else if (rel_on_reg) begin
          rel_beat_reg <= rel_beat_reg + 1'b1;
        end
        if (fe_flit_valid) begin
          data_r3_reg <= fe_flit_words;
          beat_r3_reg <= fe_flit_beat;
        end
        data_r4_reg <= data_r3_reg;
        beat_r4_reg <= beat_r3_reg;
        if (stash) info_reg[slot] <= {fe_flit_count, beat_r4_reg};
      end

      rgl_hold_beat_buffer #(
          .WIDTH (DATA_W),
          .SLOT_W(SLOT_W)
      ) u_hold (
          .clk     (clk),
          .rst_n   (rst_n),
          .clear   (link_reset),
          .rd_ready(rd_ready),
          .rd_valid(rd_issue),
          .rd_slot (rel_slot),
          .rd_beat (rel_info[`RGL_BEAT_W-1:0]),
          .rd_data (hold_rdata),
          .wr_valid(hold),
          .wr_slot (slot),
          .wr_beat (beat_r4_reg),
          .wr_data (data_r4_reg)
      );
    end
  endgenerate

  // NAK STATE
  reg [SEQ_W-1:0] nak_ptr_reg;  // next number to consider for a selective nak
  reg [SEQ_W-1:0] nak_lim_reg;  // naks are due below this
  reg gbn_pend_reg;  // a go-back-N nak waits for the message register
  reg gbn_out_reg;  // the last go-back-N nak is outstanding
  reg [SEQ_W-1:0] gbn_seq_reg;
  reg [SEQ_W-1:0] run_reg;  // end of the run of held numbers after commit_reg
  reg [SEQ_W-1:0] commit_probe_reg;  // commit_reg + 1
  reg [SEQ_W-1:0] end_probe_reg;  // run_reg + 1
  reg [15:0] retry_reg;
  reg [7:0] repeat_reg;
  reg msg_valid_reg;
  reg [`RGL_MSG_W-1:0] msg_reg;
  reg msg_gbn_reg;
  reg msg_nak_reg;

  // The counts are formed before the late hold and release decisions and only
  // selected by them, to keep the adders off the path from the link payload.
  wire [SEQ_W:0] held_one_down = held_reg - 1'b1;
  wire [SEQ_W:0] held_one_up = held_reg + 1'b1;
  wire [SEQ_W:0] held_down = rd_issue ? held_one_down : held_reg;
  wire [SEQ_W:0] held_up = rd_issue ? held_reg : held_one_up;

  wire rel_step = rd_issue | deliver_now;
  wire [SEQ_W-1:0] rel_one = rel_reg + 1'b1;
  wire [SEQ_W-1:0] rel_next = rel_step ? rel_one : rel_reg;

  // RELEASE LOOKAHEAD
  // Whether the next release number is held is found a cycle ahead, for both
  // outcomes of the late release step and with this cycle's hold, so the
  // release read starts from a register.
  wire [SLOT_W-1:0] rel_one_slot = rel_one[SLOT_W-1:0];
  wire one_held = slot_valid_reg[rel_one_slot] &
      (slot_seq_reg[rel_one_slot][SEQ_W-1:SLOT_W] == rel_one[SEQ_W-1:SLOT_W]);
  wire hold_at_rel = hold & (slot == rel_slot);
  wire hold_at_one = hold & (slot == rel_one_slot);
  wire rel_held_stay = hold_at_rel ? (seq == rel_reg) : rel_held_reg;
  wire rel_held_step = hold_at_one ? (seq == rel_one) : one_held;

  always @(posedge clk) begin
    if (!rst_n || link_reset) rel_held_reg <= 1'b0;
    else rel_held_reg <= rel_step ? rel_held_step : rel_held_stay;
  end

  // HIGHEST HELD NUMBER, DISTANCE AHEAD
  // hi_reg - rel_reg after this cycle, for each outcome of the late hold and
  // release step. The four candidates are selected by and-or after the late
  // decisions, so that synthesis does not move their adders behind them.
  wire hi_take = hold & ~seq_below_hi;
  wire [SEQ_W-1:0] hi_dist_less = hi_dist - 1'b1;
  wire [SEQ_W-1:0] seq_dist_more = seq_dist + 1'b1;
  wire [SEQ_W-1:0] hi_raw_next = ({SEQ_W{hi_take & rel_step}} & seq_dist) |
      ({SEQ_W{hi_take & ~rel_step}} & seq_dist_more) |
      ({SEQ_W{~hi_take & rel_step}} & hi_dist_less) | ({SEQ_W{~hi_take & ~rel_step}} & hi_dist);
  wire [SEQ_W:0] held_next = hold ? held_up : held_down;
  wire none_up = held_up == {(SEQ_W + 1) {1'b0}};
  wire none_down = held_down == {(SEQ_W + 1) {1'b0}};
  wire none_held_next = (hold ? none_up : none_down) | hi_raw_next[SEQ_W-1];

  always @(posedge clk) begin
    if (!rst_n || link_reset) begin
      hi_raw_reg <= {SEQ_W{1'b0}};
      none_held_reg <= 1'b1;
    end else begin
      hi_raw_reg <= hi_raw_next;
      none_held_reg <= none_held_next;
    end
  end

  // SEND DELAY OF THE TAKING FLIT
  // At x1 the link payload is taken in share 14 and sent with share 15, a cycle later than at
  // every other width. The framing width is followed to T3, where the message is taken.
  reg late_t2_reg;
  reg late_t3_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      late_t2_reg <= 1'b0;
      late_t3_reg <= 1'b0;
    end else begin
      late_t2_reg <= (LANES >> tx_width) == 1;
      late_t3_reg <= late_t2_reg;
    end
  end

  wire late_t2 = late_t2_reg;  // a flit that takes a message in the next cycle sends it late
  wire late_t3 = late_t3_reg;  // the flit that takes one now sends it late

  // Both nak pointers trail the release pointer by at most one number, so
  // falling behind is kept in a flag set when the release pointer steps
  // past them. No subtract or add of the release pointer reaches them.
  reg nak_ptr_behind_reg;
  reg nak_lim_behind_reg;
  wire [SEQ_W-1:0] nak_lim_dist = seq_minus(nak_lim_reg, rel_reg);
  wire [SEQ_W-1:0] nak_ptr_now = nak_ptr_behind_reg ? rel_reg : nak_ptr_reg;
  wire [SEQ_W-1:0] nak_lim_now = nak_lim_behind_reg ? rel_reg : nak_lim_reg;
  wire [SEQ_W-1:0] nak_ptr_one = nak_ptr_reg + 1'b1;
  wire [SEQ_W-1:0] nak_ptr_step = nak_ptr_behind_reg ? rel_one : nak_ptr_one;
  wire nak_ptr_at_rel = nak_ptr_behind_reg | (nak_ptr_reg == rel_reg);
  wire nak_lim_at_rel = nak_lim_behind_reg | (nak_lim_reg == rel_reg);
  wire nak_due = nak_ptr_now != nak_lim_now;
  // both candidates looked up in parallel, selected after the compare
  wire [SLOT_W-1:0] nak_slot = nak_ptr_reg[SLOT_W-1:0];
  wire ptr_held = slot_valid_reg[nak_slot] &
      (slot_seq_reg[nak_slot][SEQ_W-1:SLOT_W] == nak_ptr_reg[SEQ_W-1:SLOT_W]);
  wire nak_held = nak_ptr_behind_reg ? rel_held : ptr_held;
  wire gap_open = busy | nak_due | gbn_out_reg | gbn_pend_reg;
  wire retry_due = gap_open & (retry_reg >= nak_retry) & (nak_retry != 16'd0);

  // COMMIT POINT AND HELD RANGE
  // Numbers from rel_reg up to commit_reg are held. run_reg is the last of
  // the run of held numbers after commit_reg, found by a walk of one number
  // a cycle. A walk alone falls behind for good under a steady arrival
  // stream, so both jump to the highest held number whenever the valid-slot
  // count shows that nothing, or only commit_reg, is missing below it.
  wire [SLOT_W-1:0] commit_slot = commit_reg[SLOT_W-1:0];
  wire commit_held = slot_valid_reg[commit_slot] &
      (slot_seq_reg[commit_slot][SEQ_W-1:SLOT_W] == commit_reg[SEQ_W-1:SLOT_W]);
  wire [SEQ_W-1:0] run_dist = run_reg - commit_reg;
  wire run_behind = run_dist[SEQ_W-1] | (run_dist == {SEQ_W{1'b0}});
  wire [SEQ_W-1:0] run_base = run_behind ? commit_reg : run_reg;
  // Both probes are looked up in parallel and selected after the compare. They are kept in
  // registers one ahead of their pointers, so that no add comes before the slot lookups.
  wire [SEQ_W-1:0] commit_probe = commit_probe_reg;
  wire [SEQ_W-1:0] end_probe = end_probe_reg;
  wire [SEQ_W-1:0] commit_probe_one = commit_probe_reg + 1'b1;
  wire [SEQ_W-1:0] end_probe_one = end_probe_reg + 1'b1;
  wire [SEQ_W-1:0] hi_one = hi_reg + 1'b1;
  wire [SLOT_W-1:0] commit_probe_slot = commit_probe[SLOT_W-1:0];
  wire [SLOT_W-1:0] end_probe_slot = end_probe[SLOT_W-1:0];
  wire commit_probe_held = slot_valid_reg[commit_probe_slot] &
      (slot_seq_reg[commit_probe_slot][SEQ_W-1:SLOT_W] == commit_probe[SEQ_W-1:SLOT_W]);
  wire end_probe_held = slot_valid_reg[end_probe_slot] &
      (slot_seq_reg[end_probe_slot][SEQ_W-1:SLOT_W] == end_probe[SEQ_W-1:SLOT_W]);
  wire [SEQ_W-1:0] run_probe = run_behind ? commit_probe : end_probe;
  wire run_more = run_behind ? commit_probe_held : end_probe_held;

  wire [SEQ_W:0] hi_count = {1'b0, hi_dist};
  wire count_all = ~none_held & (held_reg == hi_count);
  wire count_but_one = ~none_held & ((held_reg + 1'b1) == hi_count);
  wire [SEQ_W-1:0] hi_last = hi_reg - 1'b1;

  reg [SEQ_W-1:0] commit_next;
  reg [SEQ_W-1:0] run_next;
  reg [SEQ_W-1:0] commit_probe_next;
  reg [SEQ_W-1:0] end_probe_next;

  always @(*) begin
    if (count_all) begin
      commit_next = hi_reg;
      commit_probe_next = hi_one;
    end else if (commit_held) begin
      commit_next = run_behind ? commit_probe : end_probe;
      commit_probe_next = run_behind ? commit_probe_one : end_probe_one;
    end else if (deliver_now) begin
      commit_next = commit_probe;
      commit_probe_next = commit_probe_one;
    end else begin
      commit_next = commit_reg;
      commit_probe_next = commit_probe;
    end
    if (count_but_one && !commit_held) begin
      run_next = hi_last;
      end_probe_next = hi_reg;
    end else if (run_more) begin
      run_next = run_probe;
      end_probe_next = run_behind ? commit_probe_one : end_probe_one;
    end else begin
      run_next = run_base;
      end_probe_next = run_behind ? commit_probe : end_probe;
    end
  end

  // The second range runs from the highest missing number to the highest
  // held one. It is known from the hold that opened that gap and is dropped
  // once the gap fills, so with two gaps open both runs are acknowledged.
  reg top_valid_reg;
  reg [SEQ_W-1:0] top_gap_reg;  // highest missing number below hi_reg
  reg range_top_reg;  // the next held range is the second one
  wire [SEQ_W-1:0] top_dist = top_gap_reg - commit_reg;
  wire [SEQ_W-1:0] top_span = hi_reg - top_gap_reg;
  wire top_ready = top_valid_reg & ~none_held & ~top_dist[SEQ_W-1] &
      (top_dist != {SEQ_W{1'b0}}) & ~top_span[SEQ_W-1] & (top_span > {{(SEQ_W - 2) {1'b0}}, 2'd1});
  // The first range is ready whenever commit_reg is missing and the number after it is held,
  // and names the run end of the next cycle, so that it does not wait for run_reg to catch up
  // after commit_reg jumps onto a gap.
  wire first_ready = ~commit_held & commit_probe_held;
  wire send_top = top_ready & (range_top_reg | ~first_ready);
  wire held_taken = msg_taken & msg_valid_reg & ~msg_nak_reg;
  wire [8:0] repeat_reach = {1'b0, repeat_reg} + {8'd0, late_t2};
  wire repeat_due = held_taken ? (held_repeat <= 8'd1) : (repeat_reach >= {1'b0, held_repeat});
  wire held_ready = active & (first_ready | top_ready) & repeat_due;

  // GO-BACK-N NAK OUTSTANDING
  // A nak is outstanding from its forming until its number is held or delivered, or the retry.
  // The hold or delivery is caught in the cycle it is decided, with a compare that runs beside
  // the decision, so that a drop in the next cycle sees the nak ended.
  wire gbn_met = (hold | deliver_now) & (seq == gbn_seq_reg);
  wire gbn_form = drop & ~gbn_pend_reg & ~(gbn_out_reg & ~retry_due);

  // MESSAGE LOAD
  wire load = active & (~msg_valid_reg | msg_taken);
  wire load_gbn = load & gbn_pend_reg;
  wire load_sel = load & ~gbn_pend_reg & nak_due & ~nak_held;
  wire load_held = load & ~gbn_pend_reg & ~(nak_due & ~nak_held) & held_ready;
  wire skip_held = active & nak_due & nak_held;

  wire [`RGL_MSG_W-1:0] nak_msg_gbn = {`RGL_KIND_CTRL, `RGL_SUB_NAK, 7'd0, 1'b1, gbn_seq_reg};
  wire [`RGL_MSG_W-1:0] nak_msg_sel = {`RGL_KIND_CTRL, `RGL_SUB_NAK, 7'd0, 1'b0, nak_ptr_now};
  wire [`RGL_MSG_W-1:0] held_msg = send_top ? {`RGL_KIND_HELD, top_gap_reg, hi_last} :
      {`RGL_KIND_HELD, commit_reg, run_next};

  // CONTROL STATE
  always @(posedge clk) begin
    if (!rst_n || link_reset) begin
      rel_reg <= {SEQ_W{1'b0}};
      commit_reg <= {SEQ_W{1'b0}};
      slot_valid_reg <= {SLOTS{1'b0}};
      held_reg <= {(SEQ_W + 1) {1'b0}};
      hi_reg <= {SEQ_W{1'b0}};
      rd_r2_reg <= 1'b0;
      rel_r3_reg <= 1'b0;
      rel_r4_reg <= 1'b0;
      arr_r3_reg <= 1'b0;
      arr_r4_reg <= 1'b0;
      shown_r3_reg <= 1'b0;
      shown_r4_reg <= 1'b0;
      nak_ptr_reg <= {SEQ_W{1'b0}};
      nak_lim_reg <= {SEQ_W{1'b0}};
      nak_ptr_behind_reg <= 1'b0;
      nak_lim_behind_reg <= 1'b0;
      gbn_pend_reg <= 1'b0;
      gbn_out_reg <= 1'b0;
      gbn_seq_reg <= {SEQ_W{1'b0}};
      run_reg <= {SEQ_W{1'b0}};
      commit_probe_reg <= {{(SEQ_W - 1) {1'b0}}, 1'b1};
      end_probe_reg <= {{(SEQ_W - 1) {1'b0}}, 1'b1};
      top_valid_reg <= 1'b0;
      top_gap_reg <= {SEQ_W{1'b0}};
      range_top_reg <= 1'b0;
      retry_reg <= 16'd1;
      repeat_reg <= 8'hff;
      msg_valid_reg <= 1'b0;
      msg_gbn_reg <= 1'b0;
      msg_nak_reg <= 1'b0;
    end else begin
      // pointers
      rel_reg <= rel_next;
      commit_reg <= commit_next;
      commit_probe_reg <= commit_probe_next;

      // slots
      if (rd_issue) slot_valid_reg[rel_slot] <= 1'b0;
      if (hold) slot_valid_reg[slot] <= 1'b1;
      held_reg <= held_next;
      if (hi_take) hi_reg <= seq + 1'b1;
      else hi_reg <= hi_now;

      // pipelines
      rd_r2_reg <= rd_issue;
      rel_r3_reg <= rd_r2_reg;
      rel_r4_reg <= rel_r3_reg;
      arr_r3_reg <= arrival;
      arr_r4_reg <= arr_r3_reg;
      shown_r3_reg <= shown_r2;
      shown_r4_reg <= shown_r3_reg;

      // selective naks
      if (retry_due) begin
        nak_ptr_reg <= rel_reg;
        nak_ptr_behind_reg <= rel_step;
      end else if (load_sel || skip_held) begin
        nak_ptr_reg <= nak_ptr_step;
        nak_ptr_behind_reg <= 1'b0;
      end else begin
        nak_ptr_reg <= nak_ptr_now;
        nak_ptr_behind_reg <= nak_ptr_at_rel & rel_step;
      end
      if (hold && (seq_less(nak_lim_dist, seq_dist) || nak_lim_behind_reg)) begin
        nak_lim_reg <= seq;
        nak_lim_behind_reg <= seq_at_rel & rel_step;
      end else if (bad_flit && nak_ptr_at_rel && nak_lim_at_rel && rel_missing) begin
        nak_lim_reg <= rel_one;
        nak_lim_behind_reg <= 1'b0;
      end else begin
        nak_lim_reg <= nak_lim_now;
        nak_lim_behind_reg <= nak_lim_at_rel & rel_step;
      end

      // go-back-N nak
      if (gbn_form) begin
        gbn_pend_reg <= 1'b1;
        gbn_out_reg  <= 1'b1;
        gbn_seq_reg  <= hi_now;
      end else begin
        if (load_gbn) gbn_pend_reg <= 1'b0;
        if (gbn_met || retry_due) gbn_out_reg <= 1'b0;
      end

      // held-range runs
      run_reg <= run_next;
      end_probe_reg <= end_probe_next;
      if (hold && seq_less(hi_dist, seq_dist)) begin
        top_valid_reg <= 1'b1;
        top_gap_reg   <= seq - 1'b1;
      end else if (hold && seq == top_gap_reg) begin
        top_valid_reg <= 1'b0;
      end
      if (load_held) range_top_reg <= ~send_top;

      // timers
      // Both read 1 in the cycle after their start, so each compare is true in start + limit.
      // The repeat count is kept as if every flit sent its message a fixed number of cycles
      // after taking it, the delay at x4. A range taken at x1 goes a cycle later, so its count
      // starts one lower, and a flit at x1 in T2 adds one to the count it is due by. The count
      // runs one ahead, because a range is loaded a cycle before a flit can take it.
      if (!gap_open || rel_step || retry_due) retry_reg <= 16'd1;
      else retry_reg <= retry_reg + 1'b1;
      if (held_taken) repeat_reg <= late_t3 ? 8'd1 : 8'd2;
      else if (repeat_reg != 8'hff) repeat_reg <= repeat_reg + 1'b1;

      // message register
      if (load) begin
        msg_valid_reg <= load_gbn | load_sel | load_held;
        msg_gbn_reg   <= load_gbn;
        msg_nak_reg   <= load_gbn | load_sel;
      end
    end
  end

  always @(posedge clk) begin
    if (stash) slot_seq_reg[slot] <= seq;
    if (load_gbn) msg_reg <= nak_msg_gbn;
    else if (load_sel) msg_reg <= nak_msg_sel;
    else if (load_held) msg_reg <= held_msg;
  end

  assign msg_valid = msg_valid_reg;
  assign msg = msg_reg;

  // EVENTS
  reg ev_duplicate_reg;
  reg ev_held_reg;
  reg ev_nak_reg;
  reg ev_gbn_reg;
  reg ev_rx_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ev_duplicate_reg <= 1'b0;
      ev_held_reg <= 1'b0;
      ev_nak_reg <= 1'b0;
      ev_gbn_reg <= 1'b0;
      ev_rx_reg <= 1'b0;
    end else begin
      ev_duplicate_reg <= duplicate;
      ev_held_reg <= hold;
      ev_nak_reg <= msg_taken & msg_valid_reg & msg_nak_reg;
      ev_gbn_reg <= msg_taken & msg_valid_reg & msg_gbn_reg;
      ev_rx_reg <= upk_deliver;
    end
  end

  assign ev_duplicate = ev_duplicate_reg;
  assign ev_held = ev_held_reg;
  assign ev_nak_sent = ev_nak_reg;
  assign ev_gbn_nak = ev_gbn_reg;
  assign ev_rx_flit = ev_rx_reg;

  // The acknowledgement and message of a flit belong to the replay unit.
  // verilator lint_off UNUSEDSIGNAL
  wire [`RGL_LP_W-1:16] unused_lp = fe_lp[`RGL_LP_W-1:16];
  // verilator lint_on UNUSEDSIGNAL

endmodule
