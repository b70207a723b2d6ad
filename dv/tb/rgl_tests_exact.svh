// EXACT CYCLES AND VALUES
// Included into class rgl_tests: the held-range repeat interval, the credit
// returns that each update carries, resets of one cycle and retrain requests
// in consecutive cycles.

function int xt_plusarg_int(string name, int dflt);
  int v;
  if ($value$plusargs({name, "=%d"}, v)) return v;
  return dflt;
endfunction

// FLITS SENT BY ONE INSTANCE
// Falling edge plus 1 ps: the beat on phy_tx and phy_ready are those of
// cycle now, and the model has not taken the beat yet. Each non-init flit
// is logged in the cycle of its last beat, which is the cycle its message
// is sent in.
int xt_inst = -1;  // instance watched, -1 for none
longint xt_cyc[$];
bit [21:0] xt_msg[$];
bit [9:0] xt_ack[$];
longint xt_low[$];  // cycles with phy_ready low
bit xt_running;

task xt_monitor();
  flit_t f;
  rgl_lp_t lp;
  forever begin
    @(negedge vif[0].clk);
    #1;
    if (xt_inst < 0) continue;
    if (vif[xt_inst].phy_ready !== 1'b1) xt_low.push_back(now);
    if (vif[xt_inst].rst_n !== 1'b1 || vif[xt_inst].phy_tx_valid !== 1'b1) continue;
    if (!peek_tx_flit(xt_inst, f)) continue;
    lp = rgl_flit_codec::lp(f);
    if (lp.count == `RGL_COUNT_INIT || lp.count > TB_PAY_WORDS) continue;
    xt_cyc.push_back(now);
    xt_msg.push_back(lp.msg);
    xt_ack.push_back(lp.ack);
  end
endtask

task xt_watch(int i);
  if (!xt_running) begin
    xt_running = 1;
    fork
      xt_monitor();
    join_none
  end
  xt_cyc.delete();
  xt_msg.delete();
  xt_ack.delete();
  xt_low.delete();
  xt_inst = i;
endtask

function string xt_list(const ref longint q[$]);
  string t;
  t = "";
  foreach (q[k]) t = {t, k ? " " : "", $sformatf("%0d", q[k])};
  return t;
endfunction

function bit xt_is_held(int k);
  return xt_msg[k][`RGL_MSG_KIND] == `RGL_KIND_HELD;
endfunction

function bit xt_is_nak(int k);
  return xt_msg[k][`RGL_MSG_KIND] == `RGL_KIND_CTRL && xt_msg[k][`RGL_MSG_SUB] == `RGL_SUB_NAK;
endfunction

// first cycle with phy_ready low in (a, b], -1 if none
function longint xt_low_in(longint a, longint b);
  foreach (xt_low[k]) if (xt_low[k] > a && xt_low[k] <= b) return xt_low[k];
  return -1;
endfunction

// HELD-RANGE REPEAT
// A flit of the sender is kept bad at the receiver (every copy of its
// number is made uncorrectable), so the receiver holds the flits after it
// and sends held ranges. The receiver's naks are lost on the way back, the
// sender's replay timer is off and the receiver's nak retry interval is the
// longest, so nothing else asks for the receiver's message field. Timers
// (held-range repeat): the next held range is sent from start +
// HELD_REPEAT, start being the cycle the last one was sent, with nak
// priority. So each held range is in the first flit sent at or after start
// + HELD_REPEAT whose message is not a nak (the order between naks and held
// ranges is free). That is exactly HELD_REPEAT cycles on the large build at
// x16, and the next flit of the 4-cycle cadence on the small build. In the
// middle of each round a software retrain drops phy_ready with the hole
// open. Retraining keeps the hold state, and no two held ranges may then be
// closer than HELD_REPEAT; the exact rule is checked for every pair whose
// due flit left before phy_ready fell. Every held range names the missing
// flit, equal to the acknowledgement of its flit, and, once the sender's
// last flit has arrived, that flit as highest. The rounds alternate the end
// and take several values of HELD_REPEAT; the hole is then closed by a
// retrain, whose go-back-N resends the missing flit.
int xt_pairs_exact;
int xt_pairs_retrain;

task test_held_repeat_spacing();
  int values[$], hr, rx, tx, s, h, delay, packets;
  longint settle, rise;
  int base[2];
  values = '{4, 5, 9, 16, 25, 45};
  if ($test$plusargs("held_repeat")) values = '{xt_plusarg_int("held_repeat", 16)};
  delay = xt_plusarg_int("delay", $urandom_range(8, 60));
  err_seed_channels(171);
  bring_up(delay);
  model.strict = 0;
  for (int i = 0; i < 2; i++) begin
    write_reg(i, `RGL_REG_REPLAY_TIMER, 0);
    write_reg(i, `RGL_REG_NAK_RETRY, 16'hffff);
  end
  set_traffic(0, 0, 24, 64, 100, 0);
  foreach (values[v]) begin
    hr = values[v];
    rx = v % 2;
    tx = 1 - rx;
    xt_quiet(3000, $sformatf("before round %0d", v));
    write_reg(rx, `RGL_REG_HELD_REPEAT, hr);
    for (int d = 0; d < 2; d++) base[d] = model.st_delivered[d];
    // the hole: the second new flit from now
    s = (model.tx_next_seq[tx] + 1) % TB_SEQ_MOD;
    phy.ch[tx].target(rgl_channel::TGT_SEQ, 100000, s);
    phy.ch[rx].target(rgl_channel::TGT_NAK, 100000);
    xt_watch(rx);
    packets = xt_plusarg_int("packets", 16);
    src[tx].max_packets = src[tx].generated + packets;
    src[tx].enable = 1;
    while (!(src[tx].generated == src[tx].max_packets && src[tx].idle() &&
             src[tx].next_q.size() == 0))
      wait_cycles(1);
    src[tx].enable = 0;
    // flits after the hole that the receiver holds: the sender's last new
    // flit is the highest once it has arrived
    while (model.q_w[tx].size() != 0) wait_cycles(1);
    wait_cycles(2 * TB_TX_LATENCY + 16);
    h = (model.tx_next_seq[tx] + TB_SEQ_MOD - 1) % TB_SEQ_MOD;
    settle = now + delay + 40;
    rgl_report::info($sformatf(
                     "round %0d: hole at %0d in %s's receiver, held flits up to %0d, HELD_REPEAT %0d",
                     v,
                     s,
                     rgl_ref_model::inst(
                         rx
                     ),
                     h,
                     hr
                     ));
    if ((h - s + TB_SEQ_MOD) % TB_SEQ_MOD < 2 || (h - s + TB_SEQ_MOD) % TB_SEQ_MOD > 200)
      finish($sformatf("round %0d: no run of flits after the hole at %0d (last new flit %0d)", v, s,
                       h));
    wait_cycles(delay + 12 * hr + 200);
    // retrain with the hole open
    write_reg(tx, `RGL_REG_CONTROL, 1);
    while (phy.ready) wait_cycles(1);
    while (!phy.ready) wait_cycles(1);
    rise = now;
    wait_cycles(delay + 12 * hr + 200);
    xt_inst = -1;
    xt_judge_held(v, rx, hr, s, h, settle, rise);
    // close the hole: the retrain's go-back-N resends the missing flit
    phy.ch[0].target(rgl_channel::TGT_NONE, 0);
    phy.ch[1].target(rgl_channel::TGT_NONE, 0);
    write_reg(tx, `RGL_REG_CONTROL, 1);
    wait_link(4000, $sformatf("the retrain that closes hole %0d", v));
    drain(4000);
    if (model.st_delivered[tx] - base[tx] != packets)
      rgl_report::error($sformatf(
                        "round %0d: direction %0d delivered %0d packets after the hole closed, expected %0d",
                        v,
                        tx,
                        model.st_delivered[tx] - base[tx],
                        packets
                        ));
  end
  $display(
      "RESULT held-range repeat: %0d pairs checked for the exact cycle, %0d pairs across a retrain checked for the minimum spacing",
      xt_pairs_exact, xt_pairs_retrain);
  if (xt_pairs_exact < 8 * values.size())
    rgl_report::error($sformatf(
                      "only %0d pairs of held ranges checked for the exact cycle, %0d expected",
                      xt_pairs_exact,
                      8 * values.size()
                      ));
  for (int i = 0; i < 2; i++) begin
    write_reg(i, `RGL_REG_REPLAY_TIMER, `RGL_DEF_REPLAY_TIMER);
    write_reg(i, `RGL_REG_NAK_RETRY, `RGL_DEF_NAK_RETRY);
  end
  set_traffic(20, 15, 1, 256, 80, 0);
  for (int k = 0; k < 2; k++) src[k].max_packets = src[k].generated + 100;
  run_traffic(max_cycles);
  drain(20000);
endtask

// wait until no packet is in flight and both sources are idle
task xt_quiet(int limit, string what);
  longint deadline;
  deadline = now + limit;
  while (!(src[0].idle() && src[1].idle() && model.pending(0, 1) == 0 && model.pending(1, 1) == 0)
         ) begin
    if (now > deadline) finish($sformatf("%s: packets still in flight after %0d cycles", what, limit));
    wait_cycles(1);
  end
  wait_cycles(2 * phy.ch[0].delay + 64);
endtask

// the held ranges logged from instance rx in one round
function void xt_judge_held(int v, int rx, int hr, int s, int h, longint settle, longint rise);
  int n, exact, across, due, next, gap, gmin, gmax, off, close, after;
  longint fall;
  string gaps, around;
  n = 0;
  exact = 0;
  across = 0;
  off = 0;
  close = 0;
  after = -1;
  gmin = 1 << 30;
  gmax = 0;
  gaps = "";
  around = "";
  for (int k = 0; k < xt_cyc.size(); k++) begin
    if (!xt_is_held(k)) continue;
    n++;
    if (xt_msg[k][`RGL_HELD_MISSING] != 10'(s) || xt_ack[k] != 10'(s))
      rgl_report::error($sformatf(
                        "round %0d: held range of %s sent in cycle %0d names missing %0d with acknowledgement %0d, expected %0d for both",
                        v,
                        rgl_ref_model::inst(
                            rx
                        ),
                        xt_cyc[k],
                        xt_msg[k][`RGL_HELD_MISSING],
                        xt_ack[k],
                        s
                        ));
    else if (xt_cyc[k] >= settle && xt_msg[k][`RGL_HELD_HIGH] != 10'(h))
      rgl_report::error($sformatf(
                        "round %0d: held range of %s sent in cycle %0d names highest %0d, expected %0d (held since before cycle %0d)",
                        v,
                        rgl_ref_model::inst(
                            rx
                        ),
                        xt_cyc[k],
                        xt_msg[k][`RGL_HELD_HIGH],
                        h,
                        settle
                        ));
    // the next held range and the flit it is due in
    next = -1;
    for (int j = k + 1; j < xt_cyc.size(); j++)
    if (xt_is_held(j)) begin
      next = j;
      break;
    end
    due = -1;
    for (int j = k + 1; j < xt_cyc.size(); j++)
    if (xt_cyc[j] >= xt_cyc[k] + hr && !xt_is_nak(j)) begin
      due = j;
      break;
    end
    if (next < 0) begin
      // the log ends with the hole still open: a due flit well before the
      // end must carry a held range
      if (due >= 0 && xt_cyc[due] < xt_cyc[xt_cyc.size()-1] - 16)
        rgl_report::error($sformatf(
                          "round %0d: cycle %0d: %s sent no held range after the one in cycle %0d; expected one in cycle %0d (HELD_REPEAT %0d), seen none up to cycle %0d",
                          v,
                          xt_cyc[due],
                          rgl_ref_model::inst(
                              rx
                          ),
                          xt_cyc[k],
                          xt_cyc[due],
                          hr,
                          xt_cyc[xt_cyc.size()-1]
                          ));
      break;
    end
    gap = int'(xt_cyc[next] - xt_cyc[k]);
    if (gap < gmin) gmin = gap;
    if (gap > gmax) gmax = gap;
    if (n <= 12) gaps = {gaps, $sformatf(" %0d", gap)};
    if (after >= 0 && after < 3) begin
      around = {around, $sformatf(" %0d (%0d to %0d)", gap, xt_cyc[k], xt_cyc[next])};
      after++;
    end
    if (gap < hr) close++;
    if (gap < hr && close == 1)
      rgl_report::error($sformatf(
                        "round %0d: cycle %0d: held range of %s %0d cycles after the one sent in cycle %0d; expected no earlier than cycle %0d (HELD_REPEAT %0d), seen in cycle %0d",
                        v,
                        xt_cyc[next],
                        rgl_ref_model::inst(
                            rx
                        ),
                        gap,
                        xt_cyc[k],
                        xt_cyc[k] + hr,
                        hr,
                        xt_cyc[next]
                        ));
    fall = xt_low_in(xt_cyc[k], xt_cyc[next]);
    if (fall >= 0 && (due < 0 || xt_cyc[due] >= fall)) begin
      across++;
      if (after < 0) begin
        around = $sformatf(" %0d (%0d to %0d)", gap, xt_cyc[k], xt_cyc[next]);
        after = 1;
      end
      continue;
    end
    exact++;
    if (next != due) off++;
    if (next != due && off == 1)
      rgl_report::error($sformatf(
                        "round %0d: cycle %0d: held range of %s after the one sent in cycle %0d; expected in cycle %0d, the first flit without a nak sent at or after cycle %0d (HELD_REPEAT %0d), seen in cycle %0d",
                        v,
                        xt_cyc[due],
                        rgl_ref_model::inst(
                            rx
                        ),
                        xt_cyc[k],
                        xt_cyc[due],
                        xt_cyc[k] + hr,
                        hr,
                        xt_cyc[next]
                        ));
  end
  xt_pairs_exact += exact;
  xt_pairs_retrain += across;
  rgl_report::info($sformatf(
                   "round %0d: %s sent %0d held ranges, spacings%s%s (least %0d, most %0d), %0d checked exactly, %0d across the retrain (phy_ready rose in cycle %0d), spacings from the last before it:%s",
                   v,
                   rgl_ref_model::inst(
                       rx
                   ),
                   n,
                   gaps,
                   n > 13 ? " ..." : "",
                   gmin,
                   gmax,
                   exact,
                   across,
                   rise,
                   around
                   ));
  if (off > 1)
    rgl_report::error($sformatf(
                      "round %0d: %0d of %0d held ranges of %s checked exactly were not in the flit due (HELD_REPEAT %0d), the first reported above",
                      v,
                      off,
                      exact,
                      rgl_ref_model::inst(
                          rx
                      ),
                      hr
                      ));
  if (close > 1)
    rgl_report::error($sformatf(
                      "round %0d: %0d pairs of held ranges of %s closer than HELD_REPEAT %0d, the first reported above",
                      v,
                      close,
                      rgl_ref_model::inst(
                          rx
                      ),
                      hr
                      ));
  if (across == 0)
    rgl_report::error($sformatf(
                      "round %0d: no pair of held ranges across the retrain (case not reached)", v));
  if (exact < 8)
    rgl_report::error($sformatf(
                      "round %0d: only %0d pairs of held ranges checked exactly, 8 expected", v, exact
                      ));
endfunction

// CREDIT RETURNS IN EVERY UPDATE
// Bodies of 1 to 4 words both ways, m_rx taken on 60% of the cycles and the
// non-posted releases soon after the last word or in its cycle, so that
// returns are made in most cycles. The reference model checks every credit
// update on phy_tx against Credits (Receiver): the limit holds the pool
// size plus every return made before the cycle its link payload was formed,
// and may leave out only the returns of that cycle.
task test_credits_exact_returns();
  int cycles;
  cycles = xt_plusarg_int("cycles", 3000);
  bring_up(xt_plusarg_int("delay", $urandom_range(8, 60)));
  set_traffic(0, 0, 1, 4, xt_plusarg_int("ready", 60), -1);
  for (int i = 0; i < 2; i++) begin
    snk[i].np_delay_max = 6;
    snk[i].np_same_cycle_pct = 40;
  end
  src[0].enable = 1;
  src[1].enable = 1;
  wait_cycles(cycles);
  drain(20000);
  end_checks();
  $display(
      "RESULT credit updates checked A %0d, B %0d; short of returns made before their link payload was formed: A %0d (up to %0d cycles), B %0d (up to %0d cycles)",
      model.st_return_checks[0], model.st_return_checks[1], model.st_return_late[0],
      model.st_return_lag_max[0], model.st_return_late[1], model.st_return_lag_max[1]);
  for (int i = 0; i < 2; i++) begin
    if (model.st_return_checks[i] < 200)
      rgl_report::error($sformatf(
                        "%s: only %0d credit updates checked, 200 expected",
                        rgl_ref_model::inst(
                            i
                        ),
                        model.st_return_checks[i]
                        ));
    if (model.st_delivered[1-i] < 1000)
      rgl_report::error($sformatf(
                        "%s: only %0d packets taken from m_rx, 1000 expected",
                        rgl_ref_model::inst(
                            i
                        ),
                        model.st_delivered[1-i]
                        ));
  end
endtask

// RESET OF ONE CYCLE
// rst_n of instance i is low for exactly one clock edge: at power-up (the
// first edge; the partner has the usual reset), then twice under traffic.
// Registers hold their reset values in the first cycle after reset, so
// phy_tx_valid, phy_retrain and irq are low and phy_lane_idle is zero then,
// and phy_retrain is high in the second cycle after reset and in no other
// cycle of the first six (Ports, Link state). An APB read is set up in the
// first cycle after each reset. The link must come back and carry traffic
// both ways, with every check and bound assertion on.
task test_reset_one_cycle(int i);
  int base[2], delay;
  // the only edge that samples rst_n low is the one before cycle 0
  rst_release[i] = 0;
  seen_reset[i] = 1;
  last_reset_cycle = 0;
  xt_reset_outputs(i, "the reset at power-up");
  // bring_up waits on the release of A alone
  delay = xt_plusarg_int("delay", $urandom_range(8, 60));
  phy.ch[0].set_delay(delay);
  phy.ch[1].set_delay(delay);
  rgl_report::info($sformatf("channel delay %0d cycles each way", delay));
  while (now < rst_release[0] + 4 || now < rst_release[1] + 4) wait_cycles(1);
  check_probe(0, "the first reset");
  check_probe(1, "the first reset");
  wait_link(20000, "reset");
  xt_retrain_after_reset(i, "the reset at power-up");
  set_traffic(20, 15, 1, 256, 70, -1);
  src[0].enable = 1;
  src[1].enable = 1;
  for (int k = 0; k < 2; k++) begin
    wait_cycles($urandom_range(200, 600));
    if (k == 1)
      for (int t = 0; t < 2000 && !snk[1-i].parser.open; t++) wait_cycles(1);
    fork
      xt_reset_outputs(i, $sformatf("reset %0d under traffic", k));
    join_none
    rgl_report::info($sformatf("rst_n of %s low in cycle %0d only", rgl_ref_model::inst(i), now + 1));
    reset_instance(i, 0);
    xt_retrain_after_reset(i, $sformatf("reset %0d under traffic", k));
    wait_link(20000, $sformatf("one-cycle reset %0d of %s", k, rgl_ref_model::inst(i)));
    model.strict = 1;
    for (int d = 0; d < 2; d++) base[d] = model.st_delivered[d];
    wait_cycles(800);
    for (int d = 0; d < 2; d++)
      if (model.st_delivered[d] - base[d] < 50)
        rgl_report::error($sformatf(
                          "direction %0d delivered only %0d packets in 800 cycles after one-cycle reset %0d",
                          d,
                          model.st_delivered[d] - base[d],
                          k
                          ));
  end
  for (int k = 0; k < 2; k++) src[k].max_packets = src[k].generated + 100;
  run_traffic(max_cycles);
  drain(20000);
endtask

// the registered outputs of instance i in the first cycle after its next
// release from reset
task xt_reset_outputs(int i, string what);
  longint r;
  @(negedge vif[0].clk);
  #1;
  while (rst_req[i] || !rst_drv[i]) begin
    @(negedge vif[0].clk);
    #1;
  end
  r = now;
  if (vif[i].phy_tx_valid !== 1'b0 || vif[i].phy_retrain !== 1'b0 || vif[i].irq !== 1'b0 ||
      vif[i].phy_lane_idle !== '0)
    rgl_report::error($sformatf(
                      "%s: cycle %0d, the first after %s: phy_tx_valid %b phy_retrain %b irq %b phy_lane_idle %h, expected all 0",
                      rgl_ref_model::inst(
                          i
                      ),
                      r,
                      what,
                      vif[i].phy_tx_valid,
                      vif[i].phy_retrain,
                      vif[i].irq,
                      vif[i].phy_lane_idle
                      ));
endtask

// phy_retrain of instance i after the reset that ended in release_cycle[i]
task xt_retrain_after_reset(int i, string what);
  longint r;
  int got;
  r = release_cycle[i];
  while (now < r + 8) wait_cycles(1);
  got = 0;
  foreach (bl_watch.pulses[i][m])
  if (bl_watch.pulses[i][m] >= r && bl_watch.pulses[i][m] <= r + 6) begin
    got++;
    if (bl_watch.pulses[i][m] != r + 1)
      rgl_report::error($sformatf(
                        "%s: cycle %0d: phy_retrain high after %s (first cycle after it %0d); expected only in cycle %0d, seen in %0d",
                        rgl_ref_model::inst(
                            i
                        ),
                        bl_watch.pulses[i][m],
                        what,
                        r,
                        r + 1,
                        bl_watch.pulses[i][m]
                        ));
  end
  if (got == 0)
    rgl_report::error($sformatf(
                      "%s: cycle %0d: no phy_retrain after %s (first cycle after it %0d); expected in cycle %0d, seen in none of cycles %0d to %0d",
                      rgl_ref_model::inst(
                          i
                      ),
                      r + 1,
                      what,
                      r,
                      r + 1,
                      r,
                      r + 6
                      ));
endtask

// RETRAIN REQUESTS IN CONSECUTIVE FLITS
// BAD_LIMIT 1 at the receiving end and three bad flits in a row: each flit
// brings the count to BAD_LIMIT, so each pulses phy_retrain in its R5
// (Link state, bad-flit limit), three requests counted in RETRAINS. On the
// large build the flits arrive in consecutive cycles and phy_retrain is high
// three cycles running; on the small build the pulses are four cycles
// apart. The PHY model here lowers phy_ready 12 cycles after the first
// request, so all three pulses fall while it is high. Once for each end.
task test_bad_limit_consecutive();
  int unsigned base, v;
  longint t0, t1, want[$], seen[$];
  int i;
  bl_start();
  err_seed_channels(181);
  bring_up(xt_plusarg_int("delay", $urandom_range(8, 60)));
  model.strict = 0;
  set_traffic(20, 10, 1, 256, 100, -1);
  src[0].enable = 1;
  src[1].enable = 1;
  wait_cycles(300);
  for (int r = 0; r < 2; r++) begin
    i = r;
    phy.retrain_lag = 12;
    read_counter(i, `RGL_CNT_RETRAINS, base);
    write_reg(i, `RGL_REG_INT_STATUS, 32'hff);
    bl_set_limit(i, 1);
    wait_cycles(20);
    t0 = now;
    bl_bad_flits(1 - i, 3);
    wait_cycles(phy.ch[1-i].delay + 40);
    t1 = now;
    want.delete();
    seen.delete();
    foreach (bl_watch.pred_log[i][k])
    if (bl_watch.pred_log[i][k] >= t0 && bl_watch.pred_log[i][k] <= t1)
      want.push_back(bl_watch.pred_log[i][k]);
    foreach (bl_watch.pulses[i][k])
    if (bl_watch.pulses[i][k] >= t0 && bl_watch.pulses[i][k] <= t1)
      seen.push_back(bl_watch.pulses[i][k]);
    rgl_report::info($sformatf(
                     "%s: BAD_LIMIT 1, three bad flits: phy_retrain expected in cycles %s, high in %s",
                     rgl_ref_model::inst(
                         i
                     ),
                     xt_list(
                         want
                     ),
                     xt_list(
                         seen
                     )
                     ));
    if (want.size() != 3 || (!TB_SMALL && (want[1] != want[0] + 1 || want[2] != want[1] + 1)))
      rgl_report::error($sformatf(
                        "%s: the receive watch framed %0d bad flits reaching BAD_LIMIT 1 (R5 in cycles %s), three in a row intended (case not reached)",
                        rgl_ref_model::inst(
                            i
                        ),
                        want.size(),
                        xt_list(
                            want
                        )
                        ));
    else if (seen != want)
      rgl_report::error($sformatf(
                        "%s: cycle %0d: phy_retrain after three bad flits with BAD_LIMIT 1; expected high in cycles %s (R5 of each), seen high in %s",
                        rgl_ref_model::inst(
                            i
                        ),
                        want[0],
                        xt_list(
                            want
                        ),
                        xt_list(
                            seen
                        )
                        ));
    wait_link(20000, $sformatf("three bad flits at %s", rgl_ref_model::inst(i)));
    phy.retrain_lag = 0;
    bl_set_limit(i, `RGL_DEF_BAD_LIMIT);
    read_counter(i, `RGL_CNT_RETRAINS, v);
    if (v - base != 3)
      rgl_report::error($sformatf(
                        "%s: cycle %0d: RETRAINS after three bad-flit retrain requests; expected %0d more, seen %0d more",
                        rgl_ref_model::inst(
                            i
                        ),
                        now,
                        3,
                        v - base
                        ));
    expect_reg(i, `RGL_REG_INT_STATUS, 32'h1 << `RGL_INT_RETRAIN, 32'h1 << `RGL_INT_RETRAIN,
               "INT_STATUS RETRAIN after three bad-flit retrain requests");
    wait_cycles(300);
  end
  for (int k = 0; k < 2; k++) src[k].max_packets = src[k].generated + 200;
  run_traffic(max_cycles);
  drain(20000);
endtask
