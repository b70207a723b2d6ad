// Formal harness of the replay unit: row ownership, acknowledgements, resends, the nak bound and the replay timer.

`include "rgl_defs.vh"

module rgl_replay_formal #(
    parameter LANES = 4,
    parameter STEP  = 1
) (
    input wire clk,
    input wire rst_n,

    input wire [`RGL_LINK_W-1:0] link_state,
    input wire                   phy_ready,
    input wire [           15:0] replay_timer,
    input wire [            7:0] replay_limit,

    // FRAMING CHOICES
    input wire       run_in,    // slots run from this boundary on
    input wire [1:0] width_in,  // width code of a slot that starts

    // PACKER
    input wire [`RGL_COUNT_W-1:0] pk_flit_count,
    input wire [ `RGL_BEAT_W-1:0] pk_beat,
    input wire                    pk_beat_done,
    input wire                    pk_beat_early,

    // RECEIVED LINK PAYLOAD
    input wire                 rx_lp_valid,
    input wire                 rx_good,
    input wire [`RGL_LP_W-1:0] rx_lp,

    // WATCHED NUMBER AND NAK
    input wire [`RGL_SEQ_W-1:0] watch_seq,
    input wire                  watch_nak
);

  localparam SEQ_W = `RGL_SEQ_W;
  localparam ROWS = (LANES >= 16) ? 256 : 64;
  localparam ROW_W = (LANES >= 16) ? 8 : 6;
  localparam QUEUE = 16;
  localparam WORDS_W = (LANES >= 16) ? `RGL_PAY_BITS : `RGL_BEAT_BITS;

  // RESET AT THE START
  reg first_reg = 1'b1;
  reg [SEQ_W-1:0] watch_first_reg;

  always @(posedge clk) begin
    first_reg <= 1'b0;
    watch_first_reg <= watch_seq;
  end

  // One number is watched for the whole trace. It is free, so every number is
  // covered.
  always @(*) begin
    if (first_reg) assume (!rst_n);
    if (!first_reg) assume (watch_seq == watch_first_reg);
    assume (link_state != 2'd3);
    assume (width_in != 2'd3);
  end

  // LINK RESET
  // The flow control raises it in the first cycle out of active.
  reg active_reg;

  always @(posedge clk) begin
    if (!rst_n) active_reg <= 1'b0;
    else active_reg <= link_state == `RGL_LINK_ACTIVE;
  end

  wire active = link_state == `RGL_LINK_ACTIVE;
  wire link_reset = active_reg & ~active;

  // FRAMING
  // A slot has 4, 8 or 16 shares in consecutive cycles (x4, x2, x1). Slots may
  // follow each other or leave gaps, and a started slot always completes.
  reg       in_slot_reg;
  reg [3:0] share_reg;
  reg [3:0] last_reg;

  wire       tx_run = in_slot_reg | run_in;
  wire       tx_slot_start = tx_run & ~in_slot_reg;
  wire [3:0] tx_share = in_slot_reg ? share_reg : 4'd0;
  wire [3:0] start_last = (4'd4 << width_in) - 4'd1;
  wire [3:0] last_share = in_slot_reg ? last_reg : start_last;
  wire       tx_slot_end = tx_run & (tx_share == last_share);

  always @(posedge clk) begin
    if (!rst_n) begin
      in_slot_reg <= 1'b0;
      share_reg <= 4'd0;
      last_reg <= 4'd0;
    end else begin
      in_slot_reg <= tx_run & ~tx_slot_end;
      share_reg <= tx_share + 4'd1;
      last_reg <= last_share;
    end
  end

  // The packer shows each share one cycle later, in T2.
  reg       pk_share_valid_reg;
  reg [3:0] pk_share_reg;
  reg       pk_flit_done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pk_share_valid_reg <= 1'b0;
      pk_share_reg <= 4'd0;
      pk_flit_done_reg <= 1'b0;
    end else begin
      pk_share_valid_reg <= tx_run;
      pk_share_reg <= tx_share;
      pk_flit_done_reg <= tx_slot_end;
    end
  end

  // UNIT
  wire             out_valid;
  wire             out_resend;
  wire [SEQ_W-1:0] out_seq;

  rgl_replay #(
      .LANES(LANES)
  ) u_replay (
      .clk            (clk),
      .rst_n          (rst_n),
      .link_state     (link_state),
      .link_reset     (link_reset),
      .phy_ready      (phy_ready),
      .replay_timer   (replay_timer),
      .replay_limit   (replay_limit),
      .tx_run         (tx_run),
      .tx_slot_start  (tx_slot_start),
      .tx_slot_end    (tx_slot_end),
      .tx_share       (tx_share),
      .slot_new       (),
      .row_free       (),
      .pk_flit_words  ({WORDS_W{1'b0}}),
      .pk_flit_count  (pk_flit_count),
      .pk_share_valid (pk_share_valid_reg),
      .pk_share       (pk_share_reg),
      .pk_flit_done   (pk_flit_done_reg),
      .pk_beat        (pk_beat),
      .pk_beat_done   (pk_beat_done),
      .pk_beat_early  (pk_beat_early),
      .pay_crc        (64'd0),
      .pay_parity     (48'd0),
      .rx_lp_valid    (rx_lp_valid),
      .rx_good        (rx_good),
      .rx_lp          (rx_lp),
      .out_valid      (out_valid),
      .out_resend     (out_resend),
      .out_payload    (),
      .out_seq        (out_seq),
      .out_words      (),
      .out_count      (),
      .out_crc        (),
      .out_parity     (),
      .out_share      (),
      .retrain_req    (),
      .ev_sel_resend  (),
      .ev_gbn_resend  (),
      .ev_nak_received(),
      .ev_nak_ignored (),
      .ev_timer_expiry(),
      .ev_retrain     ()
  );

  // UNIT STATE
  wire [ SEQ_W-1:0] next_seq = u_replay.next_reg;
  wire [ SEQ_W-1:0] base_seq = u_replay.base_reg;
  wire [  ROWS-1:0] row_valid = u_replay.row_valid_reg;
  wire [       1:0] side_valid = u_replay.side_valid_reg;
  wire [ SEQ_W-1:0] side_seq0 = u_replay.side_seq_reg[0];
  wire [ SEQ_W-1:0] side_seq1 = u_replay.side_seq_reg[1];
  wire [ SEQ_W-1:0] watch_row_seq = u_replay.row_seq_reg[watch_seq[ROW_W-1:0]];
  wire              t2_write = u_replay.t2_write;
  wire              decide = u_replay.decide;
  wire              pick_sel = u_replay.pick_sel;
  wire              pick_gbn = u_replay.pick_gbn;
  wire [ SEQ_W-1:0] head_seq = u_replay.queue_head_seq;
  wire [ SEQ_W-1:0] gbn_seq = u_replay.gbn_eff;
  wire [       4:0] queue_count = u_replay.queue_count_reg;
  wire [ SEQ_W-1:0] queue_head_entry = u_replay.queue_reg[u_replay.queue_head_reg];

  // ACKNOWLEDGEMENT OF THE WATCHED NUMBER
  // Worked out from the link payload fields by the rules of the specification.
  wire lp_use = rx_lp_valid & rx_good & active & (rx_lp[`RGL_LP_COUNT] != `RGL_COUNT_INIT);
  wire [`RGL_MSG_W-1:0] lp_msg = rx_lp[`RGL_LP_MSG];
  wire [SEQ_W-1:0] span = next_seq - base_seq;
  wire [SEQ_W-1:0] ack_dist = rx_lp[`RGL_LP_ACK] - base_seq;
  wire [SEQ_W-1:0] low_dist = lp_msg[`RGL_HELD_MISSING] - base_seq;
  wire [SEQ_W-1:0] high_dist = lp_msg[`RGL_HELD_HIGH] - base_seq;
  wire [SEQ_W-1:0] watch_dist = watch_seq - base_seq;
  wire ack_valid = lp_use & (ack_dist <= span);
  wire held_valid = lp_use & (lp_msg[`RGL_MSG_KIND] == `RGL_KIND_HELD) & (low_dist < span) &
      (high_dist < span) & (low_dist < high_dist);
  wire watch_covered = (ack_valid & (watch_dist < ack_dist)) |
      (held_valid & (watch_dist > low_dist) & (watch_dist <= high_dist));

  // A held range frees a flit inside the span, so the span alone does not say
  // whether the watched flit is acknowledged.
  reg watch_acked_reg;

  always @(posedge clk) begin
    if (!rst_n || link_reset) watch_acked_reg <= 1'b0;
    else if (t2_write && next_seq == watch_seq) watch_acked_reg <= 1'b0;
    else if (watch_covered) watch_acked_reg <= 1'b1;
  end

  wire watch_unacked = (watch_dist < span) & ~watch_acked_reg;

  // STORAGE OF THE WATCHED NUMBER
  wire watch_in_row = row_valid[watch_seq[ROW_W-1:0]] & (watch_row_seq == watch_seq);
  wire watch_in_side0 = side_valid[0] & (side_seq0 == watch_seq);
  wire watch_in_side1 = side_valid[1] & (side_seq1 == watch_seq);
  wire watch_stored = watch_in_row | watch_in_side0 | watch_in_side1;

  reg watch_in_row_reg;
  reg watch_covered_reg;
  reg watch_check_reg;

  always @(posedge clk) begin
    watch_in_row_reg <= watch_in_row;
    watch_covered_reg <= watch_covered;
    watch_check_reg <= rst_n & ~link_reset;
  end

  // RESENDS
  // The slot is decided in T1 and leaves in T3. An ack that arrives after the
  // decision takes effect too late to stop it, so the watched number must be
  // unacknowledged when its resend slot is decided.
  reg decide_r2_reg;
  reg decide_r3_reg;
  reg unacked_r2_reg;
  reg unacked_r3_reg;

  always @(posedge clk) begin
    if (!rst_n || link_reset) begin
      decide_r2_reg <= 1'b0;
      decide_r3_reg <= 1'b0;
    end else begin
      decide_r2_reg <= decide & active;
      decide_r3_reg <= decide_r2_reg;
    end
    unacked_r2_reg <= watch_unacked;
    unacked_r3_reg <= unacked_r2_reg;
  end

  // SELECTIVE NAK BOUND
  // One selective nak for the watched number, taken into the queue while the
  // number is unacknowledged, is followed. It must be resent in one of the
  // next QUEUE slots decided while the link is active.
  wire nak_sel = lp_use & (lp_msg[`RGL_MSG_KIND] == `RGL_KIND_CTRL) &
      (lp_msg[`RGL_MSG_SUB] == `RGL_SUB_NAK) & ~lp_msg[`RGL_NAK_GBN];
  wire nak_watched = nak_sel & (lp_msg[`RGL_NAK_SEQ] == watch_seq) & watch_unacked &
      ~(ack_valid & (watch_dist < ack_dist)) & (queue_count < QUEUE);
  // a held range that queues the resend of a lost nak is followed the same way
  wire held_watched = u_replay.held_resend & (lp_msg[`RGL_HELD_MISSING] == watch_seq) &
      watch_unacked & ~watch_covered & (queue_count < QUEUE);
  wire resend_watched = decide & active & pick_sel & (head_seq == watch_seq);

  reg       nak_on_reg;
  reg [4:0] nak_slots_reg;  // slots decided since the nak

  always @(posedge clk) begin
    if (!rst_n || link_reset) begin
      nak_on_reg <= 1'b0;
      nak_slots_reg <= 5'd0;
    end else if (nak_on_reg) begin
      if (resend_watched || watch_covered) nak_on_reg <= 1'b0;
      if (decide && active) nak_slots_reg <= nak_slots_reg + 5'd1;
    end else if (watch_nak && (nak_watched || held_watched)) begin
      nak_on_reg <= 1'b1;
      nak_slots_reg <= 5'd0;
    end
  end

  // INVARIANTS
  // Kept as assertions so that induction may assume them. A valid row holds an
  // unacknowledged number that maps to it, side entries hold distinct
  // unacknowledged numbers that no row holds, and a new-data slot that has not
  // written yet owns a free row inside the window.
  reg [ROWS-1:0] row_owned;
  integer r;

  always @(*) begin
    for (r = 0; r < ROWS; r = r + 1) begin
      row_owned[r] = !row_valid[r] ||
          (u_replay.row_seq_reg[r][ROW_W-1:0] == r[ROW_W-1:0] &&
           (u_replay.row_seq_reg[r] - base_seq) < span);
    end
  end

  wire [SEQ_W-1:0] side_dist0 = side_seq0 - base_seq;
  wire [SEQ_W-1:0] side_dist1 = side_seq1 - base_seq;
  wire side0_in_row = row_valid[side_seq0[ROW_W-1:0]] &
      (u_replay.row_seq_reg[side_seq0[ROW_W-1:0]] == side_seq0);
  wire side1_in_row = row_valid[side_seq1[ROW_W-1:0]] &
      (u_replay.row_seq_reg[side_seq1[ROW_W-1:0]] == side_seq1);
  wire new_pending = (in_slot_reg & (u_replay.slot_kind_reg == 2'd1)) |
      (u_replay.t2_valid_reg & (u_replay.t2_kind_reg == 2'd1));

  // The watched nak's queue entry is close enough to the head.
  reg nak_entry;
  reg [3:0] nak_offset;
  integer q;

  always @(*) begin
    nak_entry = 1'b0;
    for (q = 0; q < QUEUE; q = q + 1) begin
      nak_offset = q[3:0] - u_replay.queue_head_reg;
      if ({1'b0, nak_offset} < queue_count && u_replay.queue_reg[q] == watch_seq &&
          {1'b0, nak_offset} + nak_slots_reg <= QUEUE - 1) begin
        nak_entry = 1'b1;
      end
    end
  end

  // PROOF GROUPS
  // The proofs form a chain. Proof STEP asserts its own group and assumes the
  // groups of the proofs before it: 1 rows, 2 side store, 3 storage of the
  // watched number, 4 resends, 5 the nak bound. STEP 6 assumes them all and
  // checks the cover points. STEP 7, the replay timer, stands apart and
  // assumes none of them.
  localparam G_ROWS = 1;
  localparam G_SIDE = 2;
  localparam G_STORE = 3;
  localparam G_RESEND = 4;
  localparam G_NAK = 5;
  localparam G_COVER = 6;
  localparam G_TIMER = 7;

  wire check = rst_n & ~link_reset;
  wire [ROW_W-1:0] watch_row = watch_seq[ROW_W-1:0];
  wire [ROW_W-1:0] next_row = next_seq[ROW_W-1:0];

  // rows
  // Proved for the row of the watched number, which is free, so they hold for
  // every row, and the later proofs assume them for all rows.
  wire p_span = {1'b0, span} <= `RGL_SEQ_HALF;
  wire p_span_copy = u_replay.span_reg == span;
  wire p_queue = queue_count <= QUEUE;
  // the head's number is kept apart from the queue, so it is tied to the entry here
  wire p_queue_head = queue_count == 5'd0 || head_seq == queue_head_entry;
  wire p_new_span = !new_pending || {1'b0, span} < `RGL_SEQ_HALF;
  wire p_row_owned = !row_valid[watch_row] ||
      (watch_row_seq[ROW_W-1:0] == watch_row && (watch_row_seq - base_seq) < span);
  wire p_new_row = !(new_pending && next_row == watch_row) || !row_valid[watch_row];
  wire p_write_free_row = !(t2_write && next_row == watch_row) || !row_valid[watch_row];

  // side store
  wire p_side = (!side_valid[0] || (side_dist0 < span && !side0_in_row)) &&
      (!side_valid[1] || (side_dist1 < span && !side1_in_row)) &&
      !(side_valid == 2'b11 && side_seq0 == side_seq1);

  // storage of the watched number
  wire p_row_freed_by_ack = !(watch_check_reg && watch_in_row_reg && !watch_in_row) ||
      watch_covered_reg || watch_in_side0 || watch_in_side1;
  wire p_stored_until_acked = watch_stored == watch_unacked;
  wire p_one_place = !(watch_in_side0 && watch_in_side1) &&
      !(watch_in_row && (watch_in_side0 || watch_in_side1));

  // resends
  wire p_resend_unacked = !(decide && active && ((pick_sel && head_seq == watch_seq) ||
      (pick_gbn && gbn_seq == watch_seq))) || watch_unacked;
  wire p_resend_t2 = !(decide_r2_reg && u_replay.t2_first_reg && u_replay.t2_seq_reg == watch_seq &&
      (u_replay.t2_kind_reg == 2'd2 || u_replay.t2_kind_reg == 2'd3)) || unacked_r2_reg;
  wire p_resend_out_unacked = !(out_valid && out_resend && decide_r3_reg && out_seq == watch_seq) ||
      unacked_r3_reg;

  // nak bound
  wire p_nak_queued = !nak_on_reg ||
      (nak_entry && watch_unacked && active_reg && nak_slots_reg <= QUEUE - 1);
  wire p_nak_resent = !(nak_on_reg && decide && active && nak_slots_reg == QUEUE - 1) ||
      resend_watched;

  // replay timer
  // Every part of the expiry decision uses the value REPLAY_TIMER held in the
  // cycle before. The unit's own run and progress terms are taken, because its
  // ack test rests on the span invariants of the chain, which this proof does
  // not assume.
  reg [15:0] replay_timer_last;

  always @(posedge clk) replay_timer_last <= replay_timer;

  wire timer_running = u_replay.timer_run;
  wire ack_progress = u_replay.ack_progress;
  wire [16:0] timer_one = {1'b0, u_replay.timer_reg} + 17'd1;
  wire expiry_due = timer_running & ~ack_progress & (replay_timer_last != 16'd0) &
      (timer_one >= {1'b0, replay_timer_last});
  wire p_timer_expiry = u_replay.timer_expire == expiry_due;

  // Only the groups that a proof uses are built, so each model keeps only
  // the logic that its properties read.
  generate
    if (STEP == G_ROWS) begin : g_rows
      always @(*) begin
        if (check) begin
          i_span : assert (p_span);
          i_span_copy : assert (p_span_copy);
          i_queue : assert (p_queue);
          a_queue_head : assert (p_queue_head);
          i_new_span : assert (p_new_span);
          i_row_owned : assert (p_row_owned);
          i_new_row : assert (p_new_row);
          a_write_free_row : assert (p_write_free_row);
        end
      end
    end else if (STEP <= G_COVER) begin : g_rows_assumed
      always @(*) begin
        if (check) begin
          assume (p_span && p_span_copy && p_queue && p_queue_head && p_new_span);
          assume (&row_owned);
          assume (!new_pending || !row_valid[next_row]);
        end
      end
    end

    if (STEP == G_SIDE) begin : g_side
      always @(*) if (check) i_side : assert (p_side);
    end else if (STEP > G_SIDE && STEP <= G_COVER) begin : g_side_assumed
      always @(*) if (check) assume (p_side);
    end

    if (STEP == G_STORE) begin : g_store
      always @(*) begin
        if (check) begin
          a_row_freed_by_ack : assert (p_row_freed_by_ack);
          a_stored_until_acked : assert (p_stored_until_acked);
          a_one_place : assert (p_one_place);
        end
      end
    end else if (STEP > G_STORE && STEP <= G_COVER) begin : g_store_assumed
      always @(*) if (check) assume (p_row_freed_by_ack && p_stored_until_acked && p_one_place);
    end

    if (STEP == G_RESEND) begin : g_resend
      always @(*) begin
        if (check) begin
          a_resend_unacked : assert (p_resend_unacked);
          i_resend_t2 : assert (p_resend_t2);
          a_resend_out_unacked : assert (p_resend_out_unacked);
        end
      end
    end else if (STEP > G_RESEND && STEP <= G_COVER) begin : g_resend_assumed
      always @(*) if (check) assume (p_resend_unacked && p_resend_t2 && p_resend_out_unacked);
    end

    if (STEP == G_NAK) begin : g_nak
      always @(*) begin
        if (check) begin
          i_nak_queued : assert (p_nak_queued);
          a_nak_resent : assert (p_nak_resent);
        end
      end
    end else if (STEP > G_NAK && STEP <= G_COVER) begin : g_nak_assumed
      always @(*) if (check) assume (p_nak_queued && p_nak_resent);
    end

    if (STEP == G_TIMER) begin : g_timer
      always @(*) if (rst_n) a_timer_expiry : assert (p_timer_expiry);
    end
  endgenerate

  // REACH
  // The assumptions of the proofs still let the unit reach the cases that the
  // properties are about.
  generate
    if (STEP == G_COVER) begin : g_reach
      reg nak_waited_reg;

      always @(posedge clk) begin
        if (!rst_n || link_reset || !nak_on_reg) nak_waited_reg <= 1'b0;
        else if (decide && active && !resend_watched) nak_waited_reg <= 1'b1;
      end

      always @(*) begin
        if (check) begin
          c_row_freed_by_held : cover (watch_in_row && held_valid && watch_covered && !ack_valid);
          c_resend_from_side : cover (decide && active && pick_sel && head_seq == watch_seq &&
                                      watch_in_side0);
          c_gbn_resend : cover (decide && active && pick_gbn && gbn_seq == watch_seq);
          c_nak_waits : cover (nak_on_reg && nak_waited_reg && resend_watched);
        end
      end
    end
  endgenerate

endmodule
