`include "rgl_defs.vh"

module rgl_replay_checker #(
    parameter int LANES = 16,
    parameter int ROWS  = 256,
    parameter int ROW_W = 8
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   link_reset,
    input logic [ `RGL_SEQ_W-1:0] next_reg,
    input logic [ `RGL_SEQ_W-1:0] base_reg,
    input logic [ `RGL_SEQ_W-1:0] span_reg,
    input logic [       ROWS-1:0] row_valid_reg,
    input logic [       ROWS-1:0] free_mask,
    input logic [            1:0] side_valid_reg,
    input logic [ `RGL_SEQ_W-1:0] side_seq_reg   [   2],
    input logic [ `RGL_SEQ_W-1:0] row_seq_reg    [ROWS],
    input logic                   decide,
    input logic                   pick_sel,
    input logic                   pick_gbn,
    input logic                   held_resend,
    input logic [ `RGL_SEQ_W-1:0] gbn_eff,
    input logic                   sel_copy,
    input logic [ `RGL_SEQ_W-1:0] queue_head_seq,
    input logic                   t2_write,
    input logic [            4:0] queue_count_reg,
    input logic [            3:0] queue_head_reg,
    input logic [ `RGL_SEQ_W-1:0] queue_reg      [  16],
    input logic                   out_valid,
    input logic                   out_resend,
    input logic                   out_payload,
    input logic [ `RGL_SEQ_W-1:0] out_seq,
    input logic                   slot_new,
    input logic                   row_free,
    input logic [`RGL_LINK_W-1:0] link_state,
    input logic                   rx_lp_valid,
    input logic                   rx_good,
    input logic [  `RGL_LP_W-1:0] rx_lp,
    input logic                   gbn_on_reg,
    input logic [ `RGL_SEQ_W-1:0] gbn_ptr_reg,
    input logic                   gbn_past,
    input logic [       ROWS-1:0] gbn_ahead_reg,
    input logic [            1:0] gbn_side_ahead_reg,
    input logic [           15:0] replay_timer,
    input logic [           15:0] timer_reg,
    input logic                   timer_expiry
);

  localparam int SeqW = `RGL_SEQ_W;

  // WINDOW
  wire [SeqW-1:0] span = next_reg - base_reg;

  a_span_copy :
  assert property (@(posedge clk) disable iff (!rst_n) span_reg == span)
  else $error("span register %0d differs from next minus base %0d", span_reg, span);

  a_window :
  assert property (@(posedge clk) disable iff (!rst_n) {1'b0, span} <= (SeqW + 1)'(`RGL_SEQ_HALF))
  else $error("span from the oldest unacknowledged flit reached %0d", span);

  // ROWS
  // A valid row holds a flit inside the unacknowledged span, and a row is
  // freed only when an ack or held range covers it, when its flit moves to the
  // side store, or when the link goes down.
  logic [ROWS-1:0] outside;
  logic [ROWS-1:0] copy_mask;

  always_comb begin
    for (int r = 0; r < ROWS; r++) begin
      outside[r] = row_valid_reg[r] && (SeqW'(row_seq_reg[r] - base_reg) >= span
          || row_seq_reg[r][ROW_W-1:0] != ROW_W'(r));
    end
    copy_mask = '0;
    if (decide && sel_copy) copy_mask[queue_head_seq[ROW_W-1:0]] = 1'b1;
  end

  a_rows_in_span :
  assert property (@(posedge clk) disable iff (!rst_n) outside == '0)
  else $error("a valid row holds a flit outside the unacknowledged span");

  // coverage by the received link payload, worked out here from its fields
  wire lp_use = rx_lp_valid && rx_good && link_state == `RGL_LINK_ACTIVE &&
      rx_lp[`RGL_LP_COUNT] != `RGL_COUNT_INIT;
  wire [SeqW-1:0] ack_dist = SeqW'(rx_lp[`RGL_LP_ACK] - base_reg);
  wire [`RGL_MSG_W-1:0] lp_msg = rx_lp[`RGL_LP_MSG];
  wire held = lp_use && lp_msg[`RGL_MSG_KIND] == `RGL_KIND_HELD;
  wire [SeqW-1:0] low_dist = SeqW'(lp_msg[`RGL_HELD_MISSING] - base_reg);
  wire [SeqW-1:0] high_dist = SeqW'(lp_msg[`RGL_HELD_HIGH] - base_reg);
  logic [ROWS-1:0] covered;

  always_comb begin
    for (int r = 0; r < ROWS; r++) begin
      automatic logic [SeqW-1:0] d = SeqW'(row_seq_reg[r] - base_reg);
      covered[r] = (lp_use && ack_dist <= span && d < ack_dist)
          || (held && high_dist < span && d > low_dist && d <= high_dist);
    end
  end

  // A reset has no minimum length, so the cycle after a one-cycle reset compares
  // with the state before it and is left out.
  a_row_freed_by_ack :
  assert property (@(posedge clk) disable iff (!rst_n || link_reset) $past(
      rst_n
  ) && !$past(
      link_reset
  ) |-> ($past(
      row_valid_reg
  ) & ~row_valid_reg & ~$past(
      covered | copy_mask
  )) == '0)
  else $error("a row was freed without an acknowledgement covering it");

  // a side entry is freed only by an acknowledgement that covers its flit
  logic [1:0] side_covered;

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      automatic logic [SeqW-1:0] d = SeqW'(side_seq_reg[e] - base_reg);
      side_covered[e] = (lp_use && ack_dist <= span && d < ack_dist)
          || (held && high_dist < span && d > low_dist && d <= high_dist);
    end
  end

  a_side_freed_by_ack :
  assert property (@(posedge clk) disable iff (!rst_n || link_reset) $past(
      rst_n
  ) && !$past(
      link_reset
  ) |-> ($past(
      side_valid_reg
  ) & ~side_valid_reg & ~$past(
      side_covered
  )) == '0)
  else $error("a side entry was freed without an acknowledgement covering it");

  // a valid row keeps its number until it is freed
  logic [ROWS-1:0] row_valid_last;
  logic [SeqW-1:0] row_seq_last[ROWS];
  logic [ROWS-1:0] renumbered;

  always_ff @(posedge clk) begin
    if (!rst_n) row_valid_last <= '0;
    else row_valid_last <= row_valid_reg;
    row_seq_last <= row_seq_reg;
  end

  always_comb begin
    for (int r = 0; r < ROWS; r++) begin
      renumbered[r] = row_valid_last[r] && row_valid_reg[r] && row_seq_reg[r] != row_seq_last[r];
    end
  end

  a_row_keeps_number :
  assert property (@(posedge clk) disable iff (!rst_n) renumbered == '0)
  else $error("a valid row took a second number");

  a_free_only_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (free_mask & ~row_valid_reg) == '0)
  else $error("free mask names an empty row");

  a_write_free_row :
  assert property (@(posedge clk) disable iff (!rst_n) t2_write |-> !row_valid_reg[next_reg[ROW_W-1:0]])
  else $error("new flit written over a valid row");

  // NEW FLITS LEAVE IN SEQUENCE ORDER
  logic [SeqW-1:0] expect_seq;

  always_ff @(posedge clk) begin
    if (!rst_n || link_reset) expect_seq <= '0;
    else if (out_valid && out_payload && !out_resend) expect_seq <= expect_seq + 1'b1;
  end

  a_new_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || link_reset)
      out_valid && out_payload && !out_resend |-> out_seq == expect_seq)
  else $error("new flit %0d out of sequence, %0d expected", out_seq, expect_seq);

  // a resend may have been acknowledged after its slot was decided, so it can
  // be just behind the window, never ahead of it; a slot left over from before
  // a link reset keeps its source but is not sequenced (no payload)
  a_resend_sent :
  assert property (@(posedge clk) disable iff (!rst_n || link_reset)
      out_valid && out_resend && out_payload |->
      SeqW'(next_reg - out_seq - 1'b1) < SeqW'(`RGL_SEQ_HALF))
  else $error("resent flit %0d was never sent", out_seq);

  // side entries hold unacknowledged flits only
  a_side_in_span :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!side_valid_reg[0] || SeqW'(side_seq_reg[0] - base_reg) < span) &&
      (!side_valid_reg[1] || SeqW'(side_seq_reg[1] - base_reg) < span))
  else $error("side store holds an acknowledged flit");

  // side entries hold distinct flits that no row holds
  wire side_twice = side_valid_reg == 2'b11 && side_seq_reg[0] == side_seq_reg[1];
  logic [1:0] side_in_row;

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      side_in_row[e] = side_valid_reg[e] && row_valid_reg[side_seq_reg[e][ROW_W-1:0]] &&
          row_seq_reg[side_seq_reg[e][ROW_W-1:0]] == side_seq_reg[e];
    end
  end

  a_side_one_place :
  assert property (@(posedge clk) disable iff (!rst_n) !side_twice && side_in_row == '0)
  else $error("a flit is held in two places");

  // NO RESEND AFTER ITS ACKNOWLEDGEMENT
  // A held range frees flits inside the span, so each number freed that way
  // is marked until it is written again. A resend is decided in T1 and leaves
  // in T3, and its number must be unacknowledged when it is decided, by every
  // acknowledgement that took effect before.
  wire active = link_state == `RGL_LINK_ACTIVE;
  logic [(1 << SeqW)-1:0] held_acked;

  always_ff @(posedge clk) begin
    if (!rst_n || link_reset) begin
      held_acked <= '0;
    end else begin
      if (held && high_dist < span && low_dist < high_dist) begin
        for (int d = 1; d < `RGL_SEQ_HALF; d++) begin
          if (SeqW'(d) > low_dist && SeqW'(d) <= high_dist) held_acked[SeqW'(base_reg+d)] <= 1'b1;
        end
      end
      if (t2_write) held_acked[next_reg] <= 1'b0;
    end
  end

  // nothing freed by a held range stays stored
  logic [ROWS-1:0] row_held_acked;

  always_comb begin
    for (int r = 0; r < ROWS; r++) begin
      row_held_acked[r] = row_valid_reg[r] && held_acked[row_seq_reg[r]];
    end
  end

  a_stored_unacked :
  assert property (@(posedge clk) disable iff (!rst_n || link_reset) row_held_acked == '0 &&
      !(side_valid_reg[0] && held_acked[side_seq_reg[0]]) &&
      !(side_valid_reg[1] && held_acked[side_seq_reg[1]]))
  else $error("a flit freed by a held range is still stored");

  wire [SeqW-1:0] resend_seq = pick_sel ? queue_head_seq : gbn_eff;
  wire resend_decided = decide && active && (pick_sel || pick_gbn);
  wire resend_unacked = SeqW'(resend_seq - base_reg) < span && !held_acked[resend_seq];

  a_resend_unacked :
  assert property (@(posedge clk) disable iff (!rst_n || link_reset)
      resend_decided |-> resend_unacked)
  else $error("flit %0d resent after its acknowledgement", resend_seq);

  // the slot leaves in T3 with the number decided
  logic [1:0] resend_pipe;
  logic [SeqW-1:0] resend_seq_t2;
  logic [SeqW-1:0] resend_seq_t3;

  always_ff @(posedge clk) begin
    if (!rst_n || link_reset) resend_pipe <= '0;
    else resend_pipe <= {resend_pipe[0], resend_decided};
    resend_seq_t2 <= resend_seq;
    resend_seq_t3 <= resend_seq_t2;
  end

  a_resend_out_decided :
  assert property (@(posedge clk) disable iff (!rst_n || link_reset)
      resend_pipe[1] |-> out_valid && out_resend && out_seq == resend_seq_t3)
  else $error("resend slot left with flit %0d, not %0d as decided", out_seq, resend_seq_t3);

  // SELECTIVE NAK BOUND
  // Every selective nak taken into the queue for an unacknowledged flit is
  // followed, and the flit must be resent in one of the next 16 slots decided
  // while the link is active, unless it is acknowledged first. The held range
  // that stands in for a lost nak names the oldest flit, so its own ack
  // covers that flit whenever it makes progress.
  localparam int Trackers = 32;
  localparam int NakSlots = 16;

  wire nak_sel = lp_use && lp_msg[`RGL_MSG_KIND] == `RGL_KIND_CTRL &&
      lp_msg[`RGL_MSG_SUB] == `RGL_SUB_NAK && !lp_msg[`RGL_NAK_GBN];
  wire [SeqW-1:0] nak_seq = lp_msg[`RGL_NAK_SEQ];
  wire [SeqW-1:0] nak_dist = SeqW'(nak_seq - base_reg);
  wire nak_taken = nak_sel && nak_dist < span && !held_acked[nak_seq] &&
      !(ack_dist <= span && nak_dist < ack_dist) && queue_count_reg < 5'(NakSlots);
  // a held range that queues the resend of the oldest flit counts as its nak,
  // which names the oldest flit that its own ack leaves
  wire [SeqW-1:0] missing_seq = lp_msg[`RGL_HELD_MISSING];
  wire held_taken = held_resend && !held_acked[missing_seq] && queue_count_reg < 5'(NakSlots);
  wire [SeqW-1:0] taken_seq = nak_taken ? nak_seq : missing_seq;

  logic [Trackers-1:0] track_valid;
  logic [SeqW-1:0] track_seq[Trackers];
  logic [4:0] track_slots[Trackers];
  logic [Trackers-1:0] track_late;
  logic track_overflow;

  always_ff @(posedge clk) begin
    if (!rst_n || link_reset) begin
      track_valid <= '0;
      track_overflow <= 1'b0;
    end else begin
      automatic bit placed = !(nak_taken || held_taken);
      for (int k = 0; k < Trackers; k++) begin
        automatic logic [SeqW-1:0] d = SeqW'(track_seq[k] - base_reg);
        automatic bit acked = (lp_use && ack_dist <= span && d < ack_dist)
            || (held && high_dist < span && low_dist < high_dist && d > low_dist && d <= high_dist);
        if (track_valid[k]) begin
          if ((decide && active && pick_sel && queue_head_seq == track_seq[k]) || acked) begin
            track_valid[k] <= 1'b0;
          end else if (decide && active) begin
            track_slots[k] <= track_slots[k] + 1'b1;
          end
        end else if (!placed) begin
          track_valid[k] <= 1'b1;
          track_seq[k] <= taken_seq;
          track_slots[k] <= '0;
          placed = 1'b1;
        end
      end
      track_overflow <= !placed;
    end
  end

  always_comb begin
    for (int k = 0; k < Trackers; k++) begin
      track_late[k] = track_valid[k] && decide && active && track_slots[k] == 5'(NakSlots - 1)
          && !(pick_sel && queue_head_seq == track_seq[k]);
    end
  end

  a_nak_resent :
  assert property (@(posedge clk) disable iff (!rst_n || link_reset) track_late == '0)
  else $error("a selective nak was not resent within %0d slots", NakSlots);

  a_nak_trackers :
  assert property (@(posedge clk) disable iff (!rst_n || link_reset) !track_overflow)
  else $error("more selective naks outstanding than the checker follows");

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count_reg <= 5'd16)
  else $error("selective queue count beyond its depth");

  // the head's number is kept in its own register beside the queue
  a_queue_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_count_reg != 5'd0 |-> queue_head_seq == queue_reg[queue_head_reg])
  else $error("queue head number %0d, entry %0d", queue_head_seq, queue_reg[queue_head_reg]);

  // GO-BACK-N FLAGS
  // While a go-back-N runs, the flag of every stored flit says whether its number lies
  // less than half the sequence space from the pointer (and is not the pointer's own
  // number once that flit is resent).
  function automatic logic ahead_of(logic [SeqW-1:0] number);
    logic [SeqW-1:0] distance = number - gbn_ptr_reg;
    return !distance[SeqW-1] && !(gbn_past && distance == '0);
  endfunction

  logic [ROWS-1:0] ahead_wrong;
  logic [1:0] side_ahead_wrong;

  always_comb begin
    for (int r = 0; r < ROWS; r++) begin
      ahead_wrong[r] = row_valid_reg[r] && gbn_ahead_reg[r] != ahead_of(row_seq_reg[r]);
    end
    for (int e = 0; e < 2; e++) begin
      side_ahead_wrong[e] = side_valid_reg[e] && gbn_side_ahead_reg[e] != ahead_of(side_seq_reg[e]);
    end
  end

  a_gbn_ahead :
  assert property (@(posedge clk) disable iff (!rst_n || link_reset)
      gbn_on_reg |-> ahead_wrong == '0 && side_ahead_wrong == '0)
  else $error("go-back-N flags %h (side %b) differ from the pointer %0d", ahead_wrong,
      side_ahead_wrong, gbn_ptr_reg);

  // REPLAY TIMER
  // Every part of the expiry decision uses the value REPLAY_TIMER held in the
  // cycle before, so a running count sees a write one cycle after the
  // register holds it.
  wire timer_running = active && span != '0;
  wire ack_progress = lp_use && ack_dist <= span && ack_dist != '0;
  wire [16:0] timer_one = {1'b0, timer_reg} + 17'd1;
  logic [15:0] replay_timer_last;

  always_ff @(posedge clk) replay_timer_last <= replay_timer;

  wire expiry_due = timer_running && !ack_progress && replay_timer_last != 16'd0 &&
      timer_one >= {1'b0, replay_timer_last};

  a_timer_expiry :
  assert property (@(posedge clk) disable iff (!rst_n) timer_expiry == expiry_due)
  else
    $error(
        "timer expiry %b with count %0d and REPLAY_TIMER %0d in the cycle before, expected %b",
        $sampled(timer_expiry),
        $sampled(timer_reg),
        $sampled(replay_timer_last),
        $sampled(expiry_due)
    );

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({out_valid, slot_new, row_free}))
  else $error("control output unknown");

endmodule

bind rgl_replay rgl_replay_checker #(
    .LANES(LANES),
    .ROWS (ROWS),
    .ROW_W(ROW_W)
) u_replay_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .link_reset     (link_reset),
    .next_reg       (next_reg),
    .base_reg       (base_reg),
    .span_reg       (span_reg),
    .row_valid_reg  (row_valid_reg),
    .free_mask      (free_mask),
    .side_valid_reg (side_valid_reg),
    .side_seq_reg   (side_seq_reg),
    .row_seq_reg    (row_seq_reg),
    .decide         (decide),
    .pick_sel       (pick_sel),
    .pick_gbn       (pick_gbn),
    .held_resend    (held_resend),
    .gbn_eff        (gbn_eff),
    .sel_copy       (sel_copy),
    .queue_head_seq (queue_head_seq),
    .t2_write       (t2_write),
    .queue_count_reg(queue_count_reg),
    .queue_head_reg (queue_head_reg),
    .queue_reg      (queue_reg),
    .out_valid      (out_valid),
    .out_resend     (out_resend),
    .out_payload    (out_payload),
    .out_seq        (out_seq),
    .slot_new       (slot_new),
    .row_free       (row_free),
    .link_state     (link_state),
    .rx_lp_valid    (rx_lp_valid),
    .rx_good        (rx_good),
    .rx_lp          (rx_lp),
    .gbn_on_reg     (gbn_on_reg),
    .gbn_ptr_reg    (gbn_ptr_reg),
    .gbn_past       (gbn_past),
    .gbn_ahead_reg  (gbn_ahead_reg),
    .gbn_side_ahead_reg(gbn_side_ahead_reg),
    .replay_timer   (replay_timer),
    .timer_reg      (timer_reg),
    .timer_expiry   (ev_timer_expiry)
);
