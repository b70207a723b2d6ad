// REPLAY_TIMER WRITTEN WHILE THE REPLAY TIMER RUNS
// Included into class rgl_tests, after the replay rules, whose port monitor
// and acknowledgement hook it uses. A tracker follows A's replay timer from
// the ports alone: its starts (R4 of an acknowledgement that makes progress
// while flits stay unacknowledged, the first share cycle of a new flit while
// none is, its own expiry), the value of REPLAY_TIMER in every cycle as
// written on A's APB port, and its expiries, which irq shows one cycle late
// with INT_ENABLE 0x08. A running count may or may not see a new value, so
// an expiry in cycle E of a timer started in S is wrong when no value held
// from S to E is non-zero, or when E - S is below the least non-zero value
// held from S to E.

localparam int TW_LAG = RR_LAG + 12;  // cycles the tracker runs behind the ports
localparam int TW_START_ACK = 1;
localparam int TW_START_NEW = 2;
localparam int TW_START_EXPIRY = 3;

// counters of A that an expiry, resend or retraining moves
localparam int TW_COUNTERS[5] = '{
    `RGL_CNT_TIMER_EXPIRIES,
    `RGL_CNT_GBN_RESENDS,
    `RGL_CNT_SEL_RESENDS,
    `RGL_CNT_RETRAINS,
    `RGL_CNT_LINK_DOWNS
};

// first offset after a new flit's first share cycle, as the flit is framed
// from its last beat on phy_tx
localparam int TW_NEW_OFFSET = TB_SHARE_LAG + 16 / TB_LANES + 4;
localparam int TW_GAPS[4] = '{0, 60, 85, 99};  // A's idle beats in phase 2, percent

typedef struct {
  longint cyc;  // first cycle that holds the new value
  int old_value;
  int new_value;
  bit unacked;  // flits unacknowledged in that cycle
  longint start;  // the timer's last start, -1 if stopped
  int why;  // what started it
} tw_change_t;

bit tw_on;
longint tw_done = -1;
int tw_ack_eff[longint];  // A's received acknowledgements, by R4

// REPLAY_TIMER of A, from the cycle each write takes effect
longint tw_value_from[$];
int tw_value_new[$];
int tw_written = `RGL_DEF_REPLAY_TIMER;  // after the last write seen
int tw_value = `RGL_DEF_REPLAY_TIMER;  // in the tracker's cycle
longint tw_value_changed_at = -1;

// TRACKER OF A'S SENDER AND REPLAY TIMER
int tw_oldest;
int tw_next;
bit tw_run;
longint tw_start = -1;
int tw_why;
int tw_least;  // least non-zero value held since the start, 0 if none
longint tw_stop_at = -1;
tw_change_t tw_changes[$];

// JUDGING
bit tw_judge;
int tw_max_count;  // longest run of the timer without a start, while judged
longint tw_max_count_at;
int tw_expiries;
int tw_resends;
int tw_inits;
int tw_pulses;
bit tw_irq_seen;  // the test clears INT_STATUS bit 3 when set

function string tw_why_text(int why);
  case (why)
    TW_START_ACK: return "an acknowledgement that made progress";
    TW_START_NEW: return "a new flit while none was unacknowledged";
    TW_START_EXPIRY: return "an expiry";
    default: return "nothing";
  endcase
endfunction

// REPLAY_TIMER values held from a cycle after s up to e, for messages; a
// change in e itself is not logged yet when an expiry in e is judged
function string tw_values_text(longint s, longint e);
  string t;
  t = "";
  foreach (tw_changes[k])
  if (tw_changes[k].cyc > s && tw_changes[k].cyc <= e)
    t = {
      t,
      $sformatf(
          "; %0d from cycle %0d (write of cycle %0d)",
          tw_changes[k].new_value,
          tw_changes[k].cyc,
          tw_changes[k].cyc - 1
      )
    };
  if (tw_value_changed_at == e)
    t = {t, $sformatf("; %0d from cycle %0d (write of cycle %0d)", tw_value, e, e - 1)};
  return t;
endfunction

task tw_monitor();
  forever begin
    @(posedge vif[0].clk);
    tw_observe(now);
    while (tw_done < now - TW_LAG) begin
      tw_done++;
      tw_process(tw_done);
    end
  end
endtask

// The replay monitor logs each acknowledgement by its R4 when the flit
// arrives and drops it RR_LAG cycles after that R4, so a copy is taken here.
function void tw_observe(longint n);
  int v;
  for (longint r = n - 2; r <= n + 4; r++) if (rr_ack_eff.exists(r)) tw_ack_eff[r] = rr_ack_eff[r];
  if (vif[0].rst_n === 1'b1 && vif[0].psel === 1'b1 && vif[0].penable === 1'b1 &&
      vif[0].pwrite === 1'b1 && vif[0].pready === 1'b1 &&
      vif[0].paddr[11:2] == `RGL_REG_REPLAY_TIMER >> 2) begin
    v = tw_written;
    if (vif[0].pstrb[0]) v[7:0] = vif[0].pwdata[7:0];
    if (vif[0].pstrb[1]) v[15:8] = vif[0].pwdata[15:8];
    tw_written = v;
    tw_value_from.push_back(n + 1);
    tw_value_new.push_back(v);
  end
endfunction

// TRACKER, cycle c: the value held, the expiry judged against the start
// before c, then acknowledgements, the slot and the restart by the expiry
function void tw_process(longint c);
  int a, k, span, kind, seq, old_value;
  bit changed, expiry;

  // value held in c
  changed = 0;
  old_value = tw_value;
  while (tw_value_from.size() != 0 && tw_value_from[0] <= c) begin
    tw_value = tw_value_new.pop_front();
    void'(tw_value_from.pop_front());
    changed = tw_value != old_value;
  end
  if (changed) tw_value_changed_at = c;
  if (tw_value != 0 && (tw_least == 0 || tw_value < tw_least)) tw_least = tw_value;

  // expiry, irq rising one cycle after it
  expiry = !rr_irq_hist[c%4096] && rr_irq_hist[(c+1)%4096];
  if (expiry && tw_judge) begin
    tw_expiries++;
    if (tw_start < 0 || (!tw_run && tw_stop_at < c))
      rgl_report::error($sformatf(
                        "A: replay timer expiry in cycle %0d (irq high from %0d, INT_ENABLE 0x08) while the timer is stopped (every flit acknowledged since cycle %0d; next new number %0d)%s",
                        c,
                        c + 1,
                        tw_stop_at,
                        tw_next,
                        tw_values_text(
                            c - 400, c
                        )
                        ));
    else if (tw_least == 0)
      rgl_report::error($sformatf(
                        "A: replay timer expiry in cycle %0d (irq high from %0d, INT_ENABLE 0x08), timer started in cycle %0d by %s, with REPLAY_TIMER 0 (off) in every cycle since; expected none",
                        c,
                        c + 1,
                        tw_start,
                        tw_why_text(
                            tw_why
                        )
                        ));
    else if (c - tw_start < tw_least)
      rgl_report::error($sformatf(
                        "A: replay timer expiry in cycle %0d (irq high from %0d, INT_ENABLE 0x08), %0d cycles after its start in cycle %0d by %s; expected none before cycle %0d = start + %0d, the least non-zero REPLAY_TIMER held since the start (REPLAY_TIMER %0d in the start cycle%s); oldest unacknowledged %0d, next new %0d",
                        c,
                        c + 1,
                        c - tw_start,
                        tw_start,
                        tw_why_text(
                            tw_why
                        ),
                        tw_start + tw_least,
                        tw_least,
                        tw_value_at_start(),
                        tw_values_text(
                            tw_start, c
                        ),
                        tw_oldest,
                        tw_next
                        ));
  end

  // acknowledgement
  if (tw_ack_eff.exists(c)) begin
    a = tw_ack_eff[c];
    span = (tw_next - tw_oldest + TB_SEQ_MOD) % TB_SEQ_MOD;
    k = (a - tw_oldest + TB_SEQ_MOD) % TB_SEQ_MOD;
    if (k > 0 && k <= span) begin
      tw_oldest = a;
      if (tw_oldest != tw_next) tw_restart(c, TW_START_ACK);
      else begin
        tw_run = 0;
        tw_stop_at = c;
      end
    end
    tw_ack_eff.delete(c);
  end

  // slot whose first share cycle is c
  if (rr_kind.exists(c)) begin
    kind = rr_kind[c];
    seq  = rr_seq[c];
    if (kind == RR_INIT) begin
      tw_oldest = 0;
      tw_next = 0;
      tw_run = 0;
      tw_stop_at = c;
      if (tw_judge) begin
        tw_inits++;
        if (tw_inits == 1)
          rgl_report::error($sformatf(
                            "A: slot with first share cycle %0d carries an init flit, expected none (the link was retrained)",
                            c
                            ));
      end
    end
    if (kind == RR_RESEND && tw_judge) begin
      tw_resends++;
      if (tw_resends == 1)
        rgl_report::error($sformatf(
                          "A: slot with first share cycle %0d resends flit %0d, expected no resend (no nak and no allowed expiry; oldest unacknowledged %0d, next new %0d, timer started in cycle %0d by %s)",
                          c,
                          seq,
                          tw_oldest,
                          tw_next,
                          tw_start,
                          tw_why_text(
                              tw_why
                          )
                          ));
    end
    if (kind == RR_NEW) begin
      if (tw_oldest == tw_next) tw_restart(c, TW_START_NEW);
      tw_next = (seq + 1) % TB_SEQ_MOD;
    end
  end

  // the write as it found the timer, before any expiry in its cycle
  if (changed) begin
    tw_change_t ch;
    ch.cyc = c;
    ch.old_value = old_value;
    ch.new_value = tw_value;
    ch.unacked = tw_oldest != tw_next;
    ch.start = tw_run ? tw_start : -1;
    ch.why = tw_why;
    tw_changes.push_back(ch);
  end
  if (tw_changes.size() > 4000) void'(tw_changes.pop_front());

  if (expiry) tw_restart(c, TW_START_EXPIRY);

  if (tw_judge && tw_run && c - tw_start > tw_max_count) begin
    tw_max_count = c - tw_start;
    tw_max_count_at = c;
  end

  // retraining
  if (tw_judge && rr_pulse.exists(c)) begin
    tw_pulses++;
    if (tw_pulses == 1)
      rgl_report::error($sformatf(
                        "A: phy_retrain pulses in cycle %0d, expected none (REPLAY_LIMIT 1, no expiry allowed)",
                        c
                        ));
  end
endfunction

function void tw_restart(longint c, int why);
  tw_run = 1;
  tw_start = c;
  tw_why = why;
  tw_least = tw_value;
endfunction

function int tw_value_at_start();
  int v;
  v = `RGL_DEF_REPLAY_TIMER;
  foreach (tw_changes[k]) if (tw_changes[k].cyc <= tw_start) v = tw_changes[k].new_value;
  return v;
endfunction

task tw_start_monitor(int delay);
  if (!tw_on) begin
    tw_on = 1;
    fork
      tw_monitor();
    join_none
  end
  rr_start(delay);
endtask

task tw_processed(longint c);
  while (tw_done < c) wait_cycles(1);
endtask

// counters and INT_STATUS of A that any expiry, resend or retraining moves
task tw_clear_counts();
  write_reg(0, `RGL_REG_INT_STATUS, 32'hff);
  foreach (TW_COUNTERS[k]) write_reg(0, `RGL_REG_CNT_BASE + 4 * TW_COUNTERS[k], 0);
endtask

function string tw_counter_name(int k);
  case (k)
    0: return "TIMER_EXPIRIES";
    1: return "GBN_RESENDS";
    2: return "SEL_RESENDS";
    3: return "RETRAINS";
    default: return "LINK_DOWNS";
  endcase
endfunction

task tw_expect_counts(string phase);
  int unsigned v;
  bit [31:0] d;
  bit e;
  foreach (TW_COUNTERS[k]) begin
    read_counter(0, TW_COUNTERS[k], v);
    if (v != 0)
      rgl_report::error($sformatf(
                        "A: %s reads %0d after %s, expected 0", tw_counter_name(k), v, phase));
  end
  apb_read(0, `RGL_REG_INT_STATUS, d, e);
  if (e || (d & 32'h1e) != 0)
    rgl_report::error($sformatf(
                      "A: INT_STATUS reads %h after %s, expected bits 1 to 4 clear (no link down, bad flit, expiry or retraining)",
                      d,
                      phase
                      ));
endtask

// INT_STATUS bit 3 cleared once seen, so that irq shows the next expiry
task tw_clear_irq();
  if (vif[0].irq === 1'b1) write_reg(0, `RGL_REG_INT_STATUS, 32'h08);
endtask

// ITEM: REPLAY_TIMER WRITTEN FROM 0 WHILE THE TIMER COUNTS
// REPLAY_LIMIT 1 and REPLAY_TIMER 0 while A sends without pause and B sends
// at random. In each round of the first phase B's acknowledgement is held
// (rewritten on the way, CRC and parity recomputed), so the last
// acknowledgement that makes progress starts A's timer in its R4, P, and no
// other start follows while flits stay unacknowledged. REPLAY_TIMER is then
// written to a value far above the time between acknowledgements, to be
// held from P + k, k = -2 to 12; the acknowledgement is released 40 cycles
// later and the register written back to 0. Six more rounds start the timer
// by a lone new flit after every flit is acknowledged and place the write a
// few cycles after that flit's first share cycle. A second phase writes
// random values, 0 or at least the floor value, at random cycles while both
// ends send at random with their acknowledgements. No expiry may come
// before the rule allows, and with every non-zero value above the longest
// run of the timer between starts, no expiry, resend or retraining may come
// at all.
task test_replay_timer_write();
  int floor_value, round_value, lo_count, at_load, wanted, after_new, v, base;
  int zero_to_value, zero_after_new, value_to_zero, value_to_value, zero_free;
  longint p, t, n;
  rgl_apb_req w;
  int delay;
  delay = rv_plusarg_int("delay", 24);
  // the longest gap between timer starts here is about a round trip
  floor_value = 4 * delay + 200;
  tw_start_monitor(delay);
  write_reg(0, `RGL_REG_REPLAY_LIMIT, 1);
  write_reg(0, `RGL_REG_REPLAY_TIMER, 0);
  write_reg(0, `RGL_REG_INT_ENABLE, 32'h08);
  tw_clear_counts();
  rr_source_a(0, 4, 64);
  src[1].gap_pct = 60;
  src[1].partial_pct = 10;
  src[1].len_min = 1;
  src[1].len_max = 32;
  src[1].max_packets = -1;
  src[0].enable = 1;
  src[1].enable = 1;
  wait_cycles(200);
  tw_judge = 1;
  tw_max_count = 0;

  // PHASE 1, WRITE PLACED AFTER THE LAST PROGRESS
  base = tw_changes.size();
  wanted = 0;
  lo_count = 0;
  at_load = 0;
  for (int k = -2; k <= 12; k++) begin
    wait_cycles($urandom_range(40, 47));
    round_value = floor_value + $urandom_range(0, 3000);
    rr_hold_acks();
    p = rr_frozen_r4();
    t = p + k - 3;
    if (now >= t) finish($sformatf("test sequencing: offset %0d needs a write set up in cycle %0d", k, t));
    rr_until(t);
    w = apb[0].push(1, `RGL_REG_REPLAY_TIMER, round_value);
    apb_wait(w);
    if (w.done_cycle != p + k - 1)
      rgl_report::error($sformatf(
                        "test sequencing: the write of offset %0d ended in cycle %0d, not %0d",
                        k,
                        w.done_cycle,
                        p + k - 1
                        ));
    wait_cycles(40);
    rr_release_acks();
    wait_cycles(40);
    write_reg(0, `RGL_REG_REPLAY_TIMER, 0);
    tw_processed(now);
    tw_clear_irq();

    // where the write landed
    n = w.done_cycle + 1;
    foreach (tw_changes[j])
    if (tw_changes[j].cyc == n) begin
      tw_change_t ch;
      int count;
      ch = tw_changes[j];
      count = ch.start >= 0 ? int'(n - ch.start) : -1;
      rgl_report::info($sformatf(
                       "offset %0d: REPLAY_TIMER %0d to %0d from cycle %0d; last progress expected in %0d; timer %s; flits %s",
                       k,
                       ch.old_value,
                       ch.new_value,
                       n,
                       p,
                       ch.start >= 0 ? $sformatf("started in %0d by %s, count %0d", ch.start,
                                                 tw_why_text(ch.why), count) : "stopped",
                       ch.unacked ? "unacknowledged" : "all acknowledged"
                       ));
      if (ch.old_value == 0 && ch.new_value != 0 && ch.unacked && ch.why == TW_START_ACK) begin
        if (count >= 2 && count <= 16) wanted++;
        else if (count == 1) lo_count++;
        else if (count == 0) at_load++;
      end
    end
    if (tw_pulses != 0 || tw_inits != 0) wait_link(20000, "a retraining");
  end
  rgl_report::info($sformatf(
                   "placed writes from 0 while flits were unacknowledged: %0d with a count of 2 to 16 after a progress start, %0d with a count of 1, %0d in the start cycle",
                   wanted,
                   lo_count,
                   at_load
                   ));
  if (wanted < 10 || lo_count < 1 || at_load < 1)
    rgl_report::error($sformatf(
                      "case not reached: %0d placed writes from 0 landed with a count of 2 to 16 after a progress start (10 needed), %0d with a count of 1 and %0d in the start cycle (1 each needed)",
                      wanted,
                      lo_count,
                      at_load
                      ));

  // PHASE 1B, WRITE PLACED AFTER A START BY A NEW FLIT
  // Every flit of A acknowledged, then one short packet. Its slot starts the
  // timer in its first share cycle t1, which is seen once the flit is on
  // phy_tx, and the write is placed to take effect in t1 + k.
  after_new = 0;
  for (int k = 0; k < 6; k++) begin
    int seen_next;
    src[0].len_min = 4;
    src[0].len_max = 4;
    src[0].max_packets = src[0].generated;
    rr_wait_acked(3000);
    seen_next = rr_obs_next;
    round_value = floor_value + $urandom_range(0, 3000);
    src[0].max_packets = src[0].generated + 1;
    t = now + 1000;
    while (rr_obs_next == seen_next) begin
      if (now > t) finish("A sent no new flit within 1000 cycles of its packet");
      wait_cycles(1);
    end
    p = rr_last_pay_t1;
    t = p + TW_NEW_OFFSET + k;
    if (rr_last_pay_kind != RR_NEW || now >= t - 3)
      finish($sformatf("test sequencing: new flit in slot %0d, write for cycle %0d", p, t));
    rr_until(t - 3);
    w = apb[0].push(1, `RGL_REG_REPLAY_TIMER, round_value);
    apb_wait(w);
    wait_cycles(150);
    write_reg(0, `RGL_REG_REPLAY_TIMER, 0);
    tw_processed(now);
    tw_clear_irq();
    foreach (tw_changes[j])
    if (tw_changes[j].cyc == w.done_cycle + 1) begin
      tw_change_t ch;
      ch = tw_changes[j];
      rgl_report::info($sformatf(
                       "after a new flit, offset %0d: REPLAY_TIMER %0d to %0d from cycle %0d; new flit in slot %0d; timer %s; flits %s",
                       TW_NEW_OFFSET + k,
                       ch.old_value,
                       ch.new_value,
                       ch.cyc,
                       p,
                       ch.start >= 0 ? $sformatf("started in %0d by %s, count %0d", ch.start,
                                                 tw_why_text(ch.why), ch.cyc - ch.start) : "stopped",
                       ch.unacked ? "unacknowledged" : "all acknowledged"
                       ));
      if (ch.old_value == 0 && ch.new_value != 0 && ch.unacked && ch.why == TW_START_NEW &&
          ch.cyc - ch.start >= 2)
        after_new++;
    end
    if (tw_pulses != 0 || tw_inits != 0) wait_link(20000, "a retraining");
  end
  if (after_new < 4)
    rgl_report::error($sformatf(
                      "case not reached: %0d of 6 writes from 0 placed after a new flit landed with that flit unacknowledged and a count of 2 or more (4 needed)",
                      after_new
                      ));
  tw_expect_counts("the placed writes");
  src[0].max_packets = -1;

  // PHASE 2, RANDOM WRITES UNDER TRAFFIC
  tw_clear_counts();
  v = 0;
  base = tw_changes.size();
  for (int r = 0; r < 320; r++) begin
    // from saturating to sparse, where every flit is acknowledged before
    // the next one starts the timer
    if (r % 80 == 0) begin
      src[0].gap_pct = TW_GAPS[r/80];
      src[0].len_min = 1;
      src[0].len_max = 48;
    end
    wait_cycles($urandom_range(0, 3) == 0 ? 0 : $urandom_range(1, 24));
    // mostly a change between 0 and non-zero, some between non-zero values
    if ($urandom_range(0, 9) < (v == 0 ? 2 : 6)) v = 0;
    else if ($urandom_range(0, 1)) v = floor_value + $urandom_range(0, 300);
    else v = $urandom_range(floor_value, 65535);
    write_reg(0, `RGL_REG_REPLAY_TIMER, v);
    tw_clear_irq();
  end
  wait_cycles(200);
  tw_processed(now);
  tw_judge = 0;
  zero_to_value = 0;
  zero_after_new = 0;
  value_to_zero = 0;
  value_to_value = 0;
  zero_free = 0;
  for (int j = base; j < tw_changes.size(); j++) begin
    tw_change_t ch;
    ch = tw_changes[j];
    if (ch.old_value == 0 && ch.new_value != 0) begin
      if (ch.unacked && ch.start >= 0 && ch.cyc - ch.start >= 2) begin
        zero_to_value++;
        if (ch.why == TW_START_NEW) zero_after_new++;
      end
      else zero_free++;
    end else if (ch.new_value == 0) value_to_zero++;
    else value_to_value++;
  end
  rgl_report::info($sformatf(
                   "random writes: %0d from 0 with flits unacknowledged and a count of 2 or more (%0d of them after a start by a new flit), %0d other writes from 0, %0d to 0, %0d between non-zero values; longest count between starts %0d (cycle %0d), least non-zero value %0d",
                   zero_to_value,
                   zero_after_new,
                   zero_free,
                   value_to_zero,
                   value_to_value,
                   tw_max_count,
                   tw_max_count_at,
                   floor_value
                   ));
  if (zero_to_value < 20 || zero_after_new < 2 || value_to_zero < 20 || value_to_value < 10)
    rgl_report::error($sformatf(
                      "case not reached: %0d random writes from 0 landed with flits unacknowledged and a count of 2 or more (20 needed), %0d of them after a start by a new flit (2 needed), %0d to 0 (20 needed), %0d between non-zero values (10 needed)",
                      zero_to_value,
                      zero_after_new,
                      value_to_zero,
                      value_to_value
                      ));
  if (tw_max_count >= floor_value)
    rgl_report::error($sformatf(
                      "case disturbed: A's timer ran %0d cycles without a start (cycle %0d), not below the least non-zero REPLAY_TIMER %0d, so an expiry could be allowed",
                      tw_max_count,
                      tw_max_count_at,
                      floor_value
                      ));
  tw_expect_counts("the random writes");
  rgl_report::info($sformatf(
                   "A: %0d expiries seen on irq, %0d resends, %0d init flits and %0d phy_retrain pulses while judged",
                   tw_expiries,
                   tw_resends,
                   tw_inits,
                   tw_pulses
                   ));

  write_reg(0, `RGL_REG_INT_ENABLE, 0);
  write_reg(0, `RGL_REG_REPLAY_TIMER, `RGL_DEF_REPLAY_TIMER);
  write_reg(0, `RGL_REG_REPLAY_LIMIT, `RGL_DEF_REPLAY_LIMIT);
  rr_finish_traffic(100);
endtask
