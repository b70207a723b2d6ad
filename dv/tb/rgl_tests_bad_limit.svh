// BAD-FLIT LIMIT
// Included into class rgl_tests. The receive watch (rgl_rx_watch) runs in
// every test from the first cycle and checks each bad-flit retrain request
// it predicts; tests that write BAD_LIMIT do so through bl_set_limit so that
// the watch knows the value.

rgl_rx_watch bl_watch;

task bl_start();
  if (bl_watch != null) return;
  bl_watch = new();
  fork
    bl_monitor();
  join_none
endtask

// PORT MONITOR, rising edge
task bl_monitor();
  phy_vec_t rxd, txd;
  forever begin
    @(posedge vif[0].clk);
    for (int i = 0; i < 2; i++) begin
      rxd = vif[i].phy_rx_data;
      txd = vif[i].phy_tx_data;
      bl_watch.observe(i, now, vif[i].rst_n === 1'b1, vif[i].phy_ready === 1'b1,
                       vif[i].phy_rx_valid === 1'b1, rxd, vif[i].phy_retrain === 1'b1,
                       vif[i].phy_tx_valid === 1'b1, txd, vif[i].phy_lane_idle, phy.rx_w[i],
                       phy.rx_b[i], phy.ch[1-i].delay, model.is_active(i, now));
      if (bl_watch.misframed_at[i] == now)
        model.lp_unseen_until[1-i] = now + rgl_ref_model::UNSEEN_CYCLES;
    end
    ex_judge();
  end
endtask

// LINK EXIT DURING AN L0P CHANGE
// An exit from active in cycle E with the transmitter's switch pending or
// the receiver armed pulses phy_retrain in E + 1, and one with neither asks
// for nothing then. Where the model knows E only within bounds (an exit on
// a received init flit or the init time-out), the rule is checked when it
// gives the same answer over the whole range, against the pulses of the
// matching range. A pulse that a predicted bad-flit retrain or a software
// request explains is not charged to the exit.
int ex_judged[2];
int ex_retrains_seen;  // exits that pulsed phy_retrain as required
int ex_quiet_seen;  // exits that asked for nothing, as required

function void ex_judge();
  longint lo, hi;
  int want, quiet, n;
  bit other;
  for (int i = 0; i < 2; i++)
  while (ex_judged[i] < model.exit_lo[i].size() &&
         now >= model.exit_hi[i][ex_judged[i]] + 12) begin
    lo = model.exit_lo[i][ex_judged[i]];
    hi = model.exit_hi[i][ex_judged[i]];
    ex_judged[i]++;
    want  = 0;
    quiet = 0;
    for (longint e = lo; e <= hi; e++)
    if (model.pending_at(i, e) || bl_watch.armed_at(i, e)) want++;
    else quiet++;
    n = bl_pulses(i, lo + 1, hi + 1);
    other = bl_watch.predicted(i, lo - 2, hi + 8, 0) != 0 ||
        (model.sw_retrain_at[i] >= lo - 60 && model.sw_retrain_at[i] <= hi + 1);
    if (quiet == 0 && n == 0)
      rgl_report::error($sformatf(
                        "%s left active in cycle %0d%s with %s, but phy_retrain did not pulse in the cycle after",
                        rgl_ref_model::inst(
                            i
                        ),
                        hi,
                        lo == hi ? "" : $sformatf(" (from %0d)", lo),
                        model.pending_at(
                            i, hi
                        ) ? "its transmit switch pending" : "its receiver armed"
                        ));
    else if (want == 0 && n != 0 && !other)
      rgl_report::error($sformatf(
                        "%s left active in cycle %0d%s with no transmit switch pending and its receiver not armed, yet phy_retrain pulsed in the cycle after",
                        rgl_ref_model::inst(
                            i
                        ),
                        hi,
                        lo == hi ? "" : $sformatf(" (from %0d)", lo)
                        ));
    else if (quiet == 0) ex_retrains_seen++;
    else if (want == 0) ex_quiet_seen++;
    if (want != 0)
      rgl_report::info($sformatf(
                       "%s left active in cycle %0d%s during an L0p change (switch pending %0d, armed %0d): %0d phy_retrain pulses in the cycle after",
                       rgl_ref_model::inst(
                           i
                       ),
                       hi,
                       lo == hi ? "" : $sformatf(" (from %0d)", lo),
                       model.pending_at(
                           i, hi
                       ),
                       bl_watch.armed_at(
                           i, hi
                       ),
                       n
                       ));
  end
endfunction

task bl_set_limit(int i, int v);
  bit e;
  apb_write(i, `RGL_REG_BAD_LIMIT, v, 4'hf, e);
  if (e) rgl_report::error($sformatf("%s: PSLVERR writing BAD_LIMIT", rgl_ref_model::inst(i)));
  bl_watch.set_limit(i, v, now);
endtask

// phy_retrain pulses of instance i in cycles [from, to]
function int bl_pulses(int i, longint from, longint to);
  int k;
  k = 0;
  for (int j = 0; j < bl_watch.pulses[i].size(); j++)
  if (bl_watch.pulses[i][j] >= from && bl_watch.pulses[i][j] <= to) k++;
  return k;
endfunction

// every phy_retrain pulse of both ends in [from, to] is a predicted
// bad-flit retrain in its cycle and the reverse; returns the count
function int bl_expect_only_predicted(longint from, longint to, string what);
  int n;
  n = 0;
  for (int i = 0; i < 2; i++) begin
    int p, u;
    p = bl_watch.predicted(i, from, to);
    u = bl_watch.predicted(i, from, to, 0) - p;
    if (bl_pulses(i, from, to) < p || bl_pulses(i, from, to) > p + u)
      rgl_report::error($sformatf(
                        "%s: %s: %0d phy_retrain pulses in cycles %0d to %0d, %0d bad-flit retrains predicted%s",
                        what,
                        rgl_ref_model::inst(
                            i
                        ),
                        bl_pulses(
                            i, from, to
                        ),
                        from,
                        to,
                        p,
                        u != 0 ? $sformatf(
                            " and %0d more possible", u
                        ) : ""
                        ));
    n += bl_pulses(i, from, to);
  end
  return n;
endfunction

// the next n flits of direction d are made uncorrectable, from a flit's
// first beat; returns when the last of them has left
task bl_bad_flits(int d, int n);
  @(negedge vif[0].clk);
  while (model.tx_b[d] != 0) @(negedge vif[0].clk);
  phy.ch[d].uncorrectable_flits(n * (16 / model.tx_w[d]));
  while (phy.ch[d].uncorrectable_pending != 0) @(negedge vif[0].clk);
endtask

// beats of both directions that leave in cycles [from, from + k) are lost
task bl_lose_beats(longint from, int k);
  int lost;
  lost = 0;
  while (now < from + k + 2) begin
    @(negedge vif[0].clk);
    for (int d = 0; d < 2; d++)
    for (int s = 0; s < rgl_channel::DEPTH; s++)
    if (phy.ch[d].line_valid[s] && phy.ch[d].line_cycle[s] >= from &&
            phy.ch[d].line_cycle[s] < from + k) begin
      phy.ch[d].line_valid[s] = 0;
      lost++;
    end
  end
  rgl_report::info($sformatf("%0d beats lost in the channels", lost));
endtask

// counter RETRAINS and INT_STATUS RETRAIN of instance i
task bl_expect_retrains(int i, int unsigned base, int want, string what, int more = 0);
  int unsigned v;
  read_counter(i, `RGL_CNT_RETRAINS, v);
  if (v - base < want || v - base > want + more)
    rgl_report::error($sformatf(
                      "%s: %s: RETRAINS rose by %0d, expected %0d%s",
                      what,
                      rgl_ref_model::inst(
                          i
                      ),
                      v - base,
                      want,
                      more != 0 ? $sformatf(
                          " to %0d", want + more
                      ) : ""
                      ));
  if (v != base)
    expect_reg(i, `RGL_REG_INT_STATUS, 32'h1 << `RGL_INT_RETRAIN, 32'h1 << `RGL_INT_RETRAIN, {
               what, ": INT_STATUS RETRAIN"});
endtask

// A run of BAD_LIMIT - 1 bad flits asks for nothing, a good flit clears the
// run, a run of BAD_LIMIT asks for exactly one retrain with phy_retrain in R5
// of the flit that reaches the limit, and a limit of 0 never asks. Then
// phy_link_up of A falls in the middle of a flit at x4 while beats of both
// directions are lost, so both receivers are out of step with the flits:
// the bad-flit limit asks for retraining, and the link comes back at full
// width and carries traffic checked by the scoreboard.
task test_bad_limit_retrain();
  int unsigned base[2];
  longint t0, t1;
  int limit, n;
  bl_start();
  err_seed_channels(151);
  bring_up(l0p_plusarg_int("delay", 24));
  model.strict = 0;
  l0p_read_counts();
  set_traffic(20, 10, 1, 256, 100, -1);
  src[0].enable = 1;
  src[1].enable = 1;
  wait_cycles(300);
  limit = `RGL_DEF_BAD_LIMIT;
  expect_reg(0, `RGL_REG_BAD_LIMIT, '1, limit, "BAD_LIMIT after reset");

  // BAD_LIMIT - 1 bad flits towards A, twice, one good flit between
  for (int i = 0; i < 2; i++) read_counter(i, `RGL_CNT_RETRAINS, base[i]);
  n  = phy.requested_trainings;
  t0 = now;
  bl_bad_flits(1, limit - 1);
  @(posedge vif[0].clk);
  bl_bad_flits(1, limit - 1);
  wait_cycles(200);
  t1 = now;
  if (bl_watch.max_run[0] != limit - 1)
    rgl_report::error($sformatf(
                      "longest run of bad flits at A %0d, %0d intended (case not reached)",
                      bl_watch.max_run[0],
                      limit - 1
                      ));
  if (bl_expect_only_predicted(
          t0, t1, "runs of BAD_LIMIT - 1"
      ) != 0 || phy.requested_trainings != n)
    rgl_report::error(
        $sformatf(
        "runs of BAD_LIMIT - 1 bad flits: %0d retrain requests", phy.requested_trainings - n));
  for (int i = 0; i < 2; i++) bl_expect_retrains(i, base[i], 0, "runs of BAD_LIMIT - 1");

  // BAD_LIMIT bad flits towards A
  write_reg(0, `RGL_REG_INT_STATUS, 32'hff);
  t0 = now;
  bl_bad_flits(1, limit);
  wait_cycles(100);
  t1 = now;
  n  = bl_expect_only_predicted(t0, t1, "a run of BAD_LIMIT");
  if (n != 1 || bl_watch.predicted(0, t0, t1) != 1)
    rgl_report::error($sformatf(
                      "a run of BAD_LIMIT bad flits at A: %0d retrain requests (%0d predicted at A), exactly 1 expected",
                      n,
                      bl_watch.predicted(
                          0, t0, t1
                      )
                      ));
  wait_link(20000, "a run of BAD_LIMIT bad flits");
  bl_expect_retrains(0, base[0], 1, "a run of BAD_LIMIT");
  bl_expect_retrains(1, base[1], 0, "a run of BAD_LIMIT");
  wait_cycles(300);

  // a smaller limit at B, runs of it and one short of it
  bl_set_limit(1, 5);
  expect_reg(1, `RGL_REG_BAD_LIMIT, '1, 5, "BAD_LIMIT of B");
  for (int i = 0; i < 2; i++) read_counter(i, `RGL_CNT_RETRAINS, base[i]);
  write_reg(1, `RGL_REG_INT_STATUS, 32'hff);
  t0 = now;
  bl_bad_flits(0, 4);
  wait_cycles(50);
  bl_bad_flits(0, 5);
  wait_cycles(100);
  t1 = now;
  n  = bl_expect_only_predicted(t0, t1, "BAD_LIMIT 5 at B");
  if (n != 1 || bl_watch.predicted(1, t0, t1) != 1)
    rgl_report::error($sformatf(
                      "runs of 4 and 5 bad flits at B with BAD_LIMIT 5: %0d retrain requests, exactly 1 expected",
                      n
                      ));
  wait_link(20000, "BAD_LIMIT 5 at B");
  bl_expect_retrains(1, base[1], 1, "BAD_LIMIT 5 at B");
  bl_set_limit(1, `RGL_DEF_BAD_LIMIT);
  wait_cycles(300);

  // limit 0: a run of 300 bad flits asks for nothing
  bl_set_limit(0, 0);
  for (int i = 0; i < 2; i++) read_counter(i, `RGL_CNT_RETRAINS, base[i]);
  n  = phy.requested_trainings;
  t0 = now;
  bl_bad_flits(1, 300);
  wait_cycles(100);
  t1 = now;
  if (bl_watch.max_run[0] < 300)
    rgl_report::error($sformatf(
                      "longest run of bad flits at A %0d, 300 intended", bl_watch.max_run[0]));
  void'(bl_expect_only_predicted(t0, t1, "BAD_LIMIT 0"));
  if (phy.requested_trainings != n)
    rgl_report::error($sformatf(
                      "BAD_LIMIT 0: %0d retrain requests during a run of 300 bad flits",
                      phy.requested_trainings - n
                      ));
  bl_expect_retrains(0, base[0], 0, "BAD_LIMIT 0");
  bl_set_limit(0, `RGL_DEF_BAD_LIMIT);
  wait_link(20000, "BAD_LIMIT 0");
  wait_cycles(300);

  bl_link_lost(0);
  bl_after_link_lost();
endtask

// The same fall of phy_link_up at x4 with both sources running. The lost
// beats start 40 cycles of arrivals before the fall, so that no flit sent
// just before the sender left active is delivered, and the fall is placed
// in the middle of one of A's flits on phy_tx.
task test_bad_limit_link_lost_traffic();
  err_seed_channels(152);
  bring_up(l0p_plusarg_int("delay", 24));
  model.strict = 0;
  l0p_read_counts();
  set_traffic(20, 10, 1, 256, 100, -1);
  src[0].enable = 1;
  src[1].enable = 1;
  wait_cycles(300);
  bl_link_lost(1);
  bl_after_link_lost();
endtask

// phy_link_up of A falls in the middle of a flit at x4 while beats of both
// directions are lost, a number that is not a whole number of x4 flits, so
// both receivers are out of step. Without traffic the sources stop first,
// so that no packet is in flight when the link is lost.
int unsigned bl_base[2];
longint bl_fall;

task bl_link_lost(bit traffic);
  longint t1, from, deadline;
  int n, lose, total, bpf, delay;
  l0p_change(0, 2, "shrink to x4");
  wait_cycles(200);
  if (!traffic) begin
    src[0].enable = 0;
    src[1].enable = 0;
    deadline = now + 5000;
    while (!(src[0].idle() && src[1].idle() && model.pending(
        0, 1
    ) == 0 && model.pending(
        1, 1
    ) == 0)) begin
      if (now > deadline) finish("packets still in flight 5000 cycles after the sources stopped");
      wait_cycles(1);
    end
    wait_cycles(100);
  end
  for (int i = 0; i < 2; i++) begin
    read_counter(i, `RGL_CNT_RETRAINS, bl_base[i]);
    write_reg(i, `RGL_REG_INT_STATUS, 32'hff);
  end
  n = phy.trainings;
  lose = l0p_plusarg_int("lose", 42);
  bpf = 16 / model.tx_w[0];
  delay = phy.ch[0].delay;
  if (!traffic) begin
    while (bl_watch.nb[0] != 2) wait_cycles(1);
    bl_fall = now;
    from = now;
    total = lose;
  end else begin
    bl_fall = now + delay + 60;
    bl_fall += (2 - (model.tx_b[0] + bl_fall - now) % bpf + bpf) % bpf;
    from  = bl_fall - delay - 40;
    total = delay + 40 + lose;
  end
  total += (2 - total % bpf + bpf) % bpf;
  fork
    bl_lose_beats(from, total);
  join_none
  while (now < bl_fall) wait_cycles(1);
  rgl_report::info($sformatf(
                   "phy_link_up of A falls in cycle %0d at beat %0d of the flit on its phy_rx and beat %0d on its phy_tx; beats of both directions leaving in cycles %0d to %0d are lost",
                   bl_fall,
                   bl_watch.nb[0],
                   model.tx_b[0],
                   from,
                   from + total - 1
                   ));
  phy.set_link_up(0, 0);
  wait_cycles(lose);
  phy.set_link_up(0, 1);
  while (phy.trainings == n && now < bl_fall + 4000) wait_cycles(1);
  t1 = now + 10;
  if (phy.trainings == n) finish("no retraining within 4000 cycles of the fall of phy_link_up");
  wait_cycles(10);
  n = bl_expect_only_predicted(bl_fall, t1, "fall of phy_link_up at x4");
  if (n < 1 || bl_watch.predicted(0, bl_fall, t1, 0) + bl_watch.predicted(1, bl_fall, t1, 0) < 1)
    rgl_report::error(
        "fall of phy_link_up at x4: the retraining was not a predicted bad-flit retrain");
  rgl_report::info($sformatf(
                   "retraining in cycle %0d; flits framed out of step A %0d B %0d, bad flits A %0d B %0d",
                   t1 - 10,
                   bl_watch.out_of_step[0],
                   bl_watch.out_of_step[1],
                   bl_watch.bad[0],
                   bl_watch.bad[1]
                   ));
  wait_link(20000, "retraining after the fall of phy_link_up");
  l0p_wait_width(0, 2000, "retraining after the fall of phy_link_up");
  l0p_out[0] = L0P_OUT_DONE;
  l0p_expect_status(0, "retraining after the fall of phy_link_up");
  for (int i = 0; i < 2; i++)
    bl_expect_retrains(i, bl_base[i], bl_watch.predicted(i, bl_fall, t1),
                       "fall of phy_link_up at x4", bl_watch.predicted(i, bl_fall, t1, 0
                       ) - bl_watch.predicted(i, bl_fall, t1));
endtask

// traffic after the link came back, checked by the scoreboard
task bl_after_link_lost();
  int base[2];
  for (int d = 0; d < 2; d++) base[d] = model.st_delivered[d];
  src[0].enable = 1;
  src[1].enable = 1;
  wait_cycles(500);
  l0p_finish_traffic();
  err_read_counters();
  for (int d = 0; d < 2; d++)
    if (model.st_delivered[d] - base[d] < 20)
      rgl_report::error($sformatf(
                        "direction %0d: only %0d packets delivered after the link came back",
                        d,
                        model.st_delivered[d] - base[d]
                        ));
endtask
