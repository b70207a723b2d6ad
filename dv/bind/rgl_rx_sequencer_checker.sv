`include "rgl_defs.vh"

module rgl_rx_sequencer_checker #(
    parameter int SLOTS  = 256,
    parameter int SLOT_W = 8
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  link_reset,
    input logic [`RGL_SEQ_W-1:0] rel_reg,
    input logic [     SLOTS-1:0] slot_valid_reg,
    input logic [`RGL_SEQ_W-1:0] slot_seq_reg  [SLOTS],
    input logic [  `RGL_SEQ_W:0] held_reg,
    input logic                  rd_issue,
    input logic                  rel_r4_reg,
    input logic                  deliver_now,
    input logic                  hold,
    input logic [    SLOT_W-1:0] slot,
    input logic                  upk_deliver,
    input logic                  upk_valid,
    input logic [`RGL_SEQ_W-1:0] seq,
    input logic [`RGL_SEQ_W-1:0] commit_reg,
    input logic [`RGL_SEQ_W-1:0] commit_probe_reg,
    input logic [`RGL_SEQ_W-1:0] run_reg,
    input logic [`RGL_SEQ_W-1:0] end_probe_reg,
    input logic [`RGL_SEQ_W-1:0] held_lo,
    input logic [`RGL_SEQ_W-1:0] held_hi,
    input logic                  load_held,
    input logic                  msg_valid,
    input logic                  msg_taken,
    input logic [`RGL_MSG_W-1:0] msg,
    input logic                  held_taken,
    input logic                  late_t3,
    input logic [           7:0] held_repeat,
    input logic                  load,
    input logic                  load_gbn,
    input logic                  load_sel,
    input logic                  repeat_due,
    input logic                  drop,
    input logic                  gbn_form,
    input logic                  gbn_pend_reg,
    input logic                  retry_due,
    input logic [`RGL_SEQ_W-1:0] hi_now
);

  localparam int SeqW = `RGL_SEQ_W;

  // RESET GUARD
  // The disable condition reads rst_n after the clock edge, so a reset of one cycle has already
  // ended when the edge that applies it is checked, and the next check sees the reset state.
  // A property that spans cycles therefore also takes rst_n, sampled, in its antecedent, and
  // a $past term waits until it reaches back to a cycle after the reset. since_reset counts
  // the cycles since the last reset or link reset, up to 2.
  logic [1:0] since_reset;

  always_ff @(posedge clk) begin
    if (!rst_n || link_reset) since_reset <= 2'd0;
    else if (since_reset != 2'd2) since_reset <= since_reset + 2'd1;
  end

  // next number to deliver
  logic [SeqW-1:0] rp_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || link_reset) rp_reg <= '0;
    else if (upk_deliver) rp_reg <= rp_reg + 1'b1;
  end

  // SLOTS
  logic [SLOTS-1:0] far;
  int unsigned count;

  always_comb begin
    count = 0;
    for (int s = 0; s < SLOTS; s++) begin
      far[s] = slot_valid_reg[s] && (SeqW'(slot_seq_reg[s] - rel_reg) >= SeqW'(SLOTS)
          || slot_seq_reg[s][SLOT_W-1:0] != SLOT_W'(s));
      count += slot_valid_reg[s];
    end
  end

  a_slots_in_reach :
  assert property (@(posedge clk) disable iff (!rst_n) far == '0)
  else $error("a hold slot holds a number outside the hold distance");

  a_held_count :
  assert property (@(posedge clk) disable iff (!rst_n) held_reg == (SeqW + 1)'(count))
  else $error("held count %0d differs from %0d valid slots", held_reg, count);

  a_hold_empty_slot :
  assert property (@(posedge clk) disable iff (!rst_n) hold |-> !slot_valid_reg[slot])
  else $error("flit held into a valid slot");

  // RELEASE IN ORDER
  // A release read of number n is delivered three cycles later, as number n.
  logic [SeqW-1:0] rel_seq[3];
  logic [2:0] rel_on;

  always_ff @(posedge clk) begin
    if (!rst_n || link_reset) rel_on <= '0;
    else rel_on <= {rel_on[1:0], rd_issue};
    rel_seq[0] <= rel_reg;
    rel_seq[1] <= rel_seq[0];
    rel_seq[2] <= rel_seq[1];
  end

  // The link reset is also in the antecedents, sampled: a link exit discards a release in flight
  // and a pending message, and the disable condition has already fallen when the cycle after
  // the pulse is checked.
  a_release_delivered :
  assert property (@(posedge clk) disable iff (!rst_n || link_reset)
      rel_on[2] && !link_reset |-> rel_r4_reg && upk_deliver)
  else $error("released flit not delivered");

  a_release_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || link_reset) rel_on[2] |-> rp_reg == rel_seq[2])
  else $error("released flit %0d delivered while %0d expected", rel_seq[2], rp_reg);

  a_one_delivery :
  assert property (@(posedge clk) disable iff (!rst_n) !(deliver_now && rel_r4_reg))
  else $error("arrival and release delivered in one cycle");

  a_release_behind :
  assert property (@(posedge clk) disable iff (!rst_n) SeqW'(rel_reg - rp_reg) <= SeqW'(3))
  else $error("release pointer ran ahead of delivery");

  // COMMIT POINT
  // The ack acknowledges every number before commit_reg, so each number from
  // the release pointer up to it must be held, and a held range built now
  // acknowledges every number after its missing one up to its highest, so
  // each of those must be held.
  logic [SLOTS-1:0] commit_gap;
  logic [SLOTS-1:0] range_gap;
  logic [SLOTS-1:0] held_at;  // held numbers by distance from the release pointer
  int unsigned held_end;  // one past the distance of the highest held number
  logic commit_here;
  logic after_here;
  logic only_commit_missing;  // the commit point is the one number missing below the highest held
  logic [SeqW-1:0] last_held;

  always_comb begin
    held_end = 0;
    for (int d = 0; d < SLOTS; d++) begin
      logic [SeqW-1:0] n;
      logic here;
      n = SeqW'(rel_reg + SeqW'(d));
      here = slot_valid_reg[n[SLOT_W-1:0]] && slot_seq_reg[n[SLOT_W-1:0]] == n;
      held_at[d] = here;
      if (here) held_end = d + 1;
      commit_gap[d] = SeqW'(d) < SeqW'(commit_reg - rel_reg) && !here;
      range_gap[d] = SeqW'(n - held_lo) >= SeqW'(1) &&
          SeqW'(n - held_lo) <= SeqW'(held_hi - held_lo) && !here;
    end
    commit_here = slot_valid_reg[commit_reg[SLOT_W-1:0]] &&
        slot_seq_reg[commit_reg[SLOT_W-1:0]] == commit_reg;
    after_here = slot_valid_reg[commit_probe_reg[SLOT_W-1:0]] &&
        slot_seq_reg[commit_probe_reg[SLOT_W-1:0]] == commit_probe_reg;
    only_commit_missing = !commit_here && held_end > int'(SeqW'(commit_reg - rel_reg)) + 1;
    for (int d = 0; d < SLOTS; d++)
    if (d > int'(SeqW'(commit_reg - rel_reg)) && d < held_end && !held_at[d])
      only_commit_missing = 1'b0;
    last_held = SeqW'(rel_reg + SeqW'(held_end) - 1'b1);
  end

  a_commit_in_reach :
  assert property (@(posedge clk) disable iff (!rst_n) SeqW'(commit_reg - rel_reg) <= SeqW'(SLOTS))
  else $error("commit point %0d is beyond the hold slots from %0d", commit_reg, rel_reg);

  a_probes_one_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_probe_reg == SeqW'(commit_reg + 1'b1) && end_probe_reg == SeqW'(run_reg + 1'b1))
  else $error("probe registers %0d and %0d are not one ahead of %0d and %0d",
              commit_probe_reg, end_probe_reg, commit_reg, run_reg);

  a_commit_held :
  assert property (@(posedge clk) disable iff (!rst_n) commit_gap == '0)
  else $error("number before the commit point %0d is not held", commit_reg);

  a_held_range_held :
  assert property (@(posedge clk) disable iff (!rst_n || link_reset) load_held |-> range_gap == '0)
  else $error("held range after %0d up to %0d names a number not held", held_lo, held_hi);

  a_held_range_order :
  assert property (@(posedge clk) disable iff (!rst_n || link_reset)
      load_held |-> SeqW'(held_lo - commit_reg) < SeqW'(SLOTS) &&
      SeqW'(held_hi - held_lo) >= SeqW'(1) && SeqW'(held_hi - held_lo) < SeqW'(SLOTS))
  else $error("held range after %0d up to %0d is out of order", held_lo, held_hi);

  // HELD RANGE DUE
  // While the commit point is missing and the number after it is held, a held range is loaded
  // in every load that no nak takes once the repeat is due. While the commit point is the one
  // number missing below the highest held one, a range names it and the highest held number.
  a_held_range_due :
  assert property (@(posedge clk) disable iff (!rst_n || link_reset)
      load && !load_gbn && !load_sel && repeat_due && !commit_here && after_here |-> load_held)
  else $error("no held range loaded while %0d is missing and %0d held", $sampled(commit_reg),
              $sampled(commit_probe_reg));

  a_held_range_last :
  assert property (@(posedge clk) disable iff (!rst_n || link_reset)
      load_held && only_commit_missing |-> held_lo == commit_reg && held_hi == last_held)
  else $error("held range after %0d up to %0d, while only %0d is missing below %0d",
              $sampled(held_lo), $sampled(held_hi), $sampled(commit_reg), $sampled(last_held));

  // GO-BACK-N NAK
  // A go-back-N nak is outstanding from its forming until the number it names is held or lies
  // before the release pointer, or until the nak retry. A drop forms a nak exactly when none is
  // outstanding and none waits for the message register.
  logic gbn_live;  // formed and not ended by the retry
  logic gbn_name_met;
  logic [SeqW-1:0] gbn_name;
  logic name_here;
  logic name_passed;
  logic gbn_outstanding;

  assign name_here = slot_valid_reg[gbn_name[SLOT_W-1:0]] &&
      slot_seq_reg[gbn_name[SLOT_W-1:0]] == gbn_name;
  assign name_passed = SeqW'(gbn_name - rel_reg) >= SeqW'(1 << (SeqW - 1));
  assign gbn_outstanding = gbn_live && !gbn_name_met && !name_here && !name_passed;

  always_ff @(posedge clk) begin
    if (!rst_n || link_reset) begin
      gbn_live <= 1'b0;
      gbn_name_met <= 1'b0;
    end else if (gbn_form) begin
      gbn_live <= 1'b1;
      gbn_name_met <= 1'b0;
      gbn_name <= hi_now;
    end else begin
      if (retry_due) gbn_live <= 1'b0;
      if (name_here || name_passed) gbn_name_met <= 1'b1;
    end
  end

  a_gbn_once :
  assert property (@(posedge clk) disable iff (!rst_n || link_reset)
      drop && gbn_outstanding && !retry_due |-> !gbn_form)
  else $error("second go-back-N nak while the one for %0d is outstanding", $sampled(gbn_name));

  a_gbn_formed :
  assert property (@(posedge clk) disable iff (!rst_n || link_reset)
      drop && !gbn_pend_reg && !(gbn_outstanding && !retry_due) |-> gbn_form)
  else $error("flit dropped with no go-back-N nak outstanding, and none formed");

  // MESSAGES
  a_msg_stable :
  assert property (@(posedge clk) disable iff (!rst_n || link_reset)
      msg_valid && !msg_taken && !link_reset && rst_n |=> msg_valid && $stable(
      msg
  ))
  else $error("message changed before it was taken");

  // HELD-RANGE REPEAT
  // A flit at x1 sends its message a cycle later after taking it than a flit at any other
  // width, so take cycle plus that cycle orders the sends. HELD_REPEAT can be written between
  // two ranges, and the least value over the interval is the spacing that must hold.
  longint unsigned cycle;
  longint unsigned held_sent;
  logic held_seen;
  logic [7:0] repeat_least;
  logic [7:0] repeat_bound;
  longint unsigned held_now;

  assign held_now = cycle + longint'(late_t3);
  assign repeat_bound = (held_repeat < repeat_least) ? held_repeat : repeat_least;

  always_ff @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
    if (!rst_n || link_reset) begin
      held_seen <= 1'b0;
      held_sent <= 0;
      repeat_least <= 8'hff;
    end else if (held_taken) begin
      held_seen <= 1'b1;
      held_sent <= held_now;
      repeat_least <= held_repeat;
    end else begin
      repeat_least <= repeat_bound;
    end
  end

  a_held_repeat :
  assert property (@(posedge clk) disable iff (!rst_n || link_reset)
      held_taken && held_seen |-> held_now - held_sent >= longint'(repeat_bound))
  else $error("held range sent %0d cycles after the last, HELD_REPEAT %0d",
              $sampled(held_now) - $sampled(held_sent), $sampled(repeat_bound));

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({upk_deliver, msg_valid}))
  else $error("control output unknown");

  // DELIVERY, also proved formally at the small build
  a_delivery_shown :
  assert property (@(posedge clk) disable iff (!rst_n || link_reset)
      upk_deliver && since_reset == 2'd2 |-> $past(upk_valid, 2))
  else $error("flit delivered whose words were not shown");

  a_arrival_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || link_reset)
      deliver_now |-> seq == rp_reg)
  else $error("arrival %0d delivered while %0d expected", seq, rp_reg);

endmodule

bind rgl_rx_sequencer rgl_rx_sequencer_checker #(
    .SLOTS (SLOTS),
    .SLOT_W(SLOT_W)
) u_rx_sequencer_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .link_reset    (link_reset),
    .rel_reg       (rel_reg),
    .slot_valid_reg(slot_valid_reg),
    .slot_seq_reg  (slot_seq_reg),
    .held_reg      (held_reg),
    .rd_issue      (rd_issue),
    .rel_r4_reg    (rel_r4_reg),
    .deliver_now   (deliver_now),
    .hold          (hold),
    .slot          (slot),
    .upk_deliver   (upk_deliver),
    .upk_valid     (upk_valid),
    .seq           (seq),
    .commit_reg    (commit_reg),
    .commit_probe_reg(commit_probe_reg),
    .run_reg       (run_reg),
    .end_probe_reg (end_probe_reg),
    .held_lo       (held_msg[`RGL_HELD_MISSING]),
    .held_hi       (held_msg[`RGL_HELD_HIGH]),
    .load_held     (load_held),
    .msg_valid     (msg_valid),
    .msg_taken     (msg_taken),
    .msg           (msg),
    .held_taken    (held_taken),
    .late_t3       (late_t3),
    .held_repeat   (held_repeat),
    .load          (load),
    .load_gbn      (load_gbn),
    .load_sel      (load_sel),
    .repeat_due    (repeat_due),
    .drop          (drop),
    .gbn_form      (gbn_form),
    .gbn_pend_reg  (gbn_pend_reg),
    .retry_due     (retry_due),
    .hi_now        (hi_now)
);
