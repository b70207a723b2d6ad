// TIMER AND LIMIT WRITES WHILE IN USE
// Included into class rgl_tests. Each timer or limit register is written
// while its count or interval runs, from its off value where 0 has one and
// between non-zero values. Where requests meet: the new value is used from
// the next start of that timer or interval, and whether a running count
// sees it is free. So the event that the register governs must fall where
// the old value or the new one puts it (Timers), and never earlier. Every
// part also checks that it reached its case: the count was running at the
// write, and the write took effect in the phase wanted.

longint wr_irq_rise[2][$];  // cycles in which irq rose
longint wr_bad_r0[2][$];  // R0 of each flit received bad, as framed by the receive watch
longint wr_good_r0[2][$];  // R0 of each good flit
longint wr_noninit_r0[2][$];  // R0 of each good non-init flit
int wr_parts;  // parts judged
int wr_off;  // events off the rule
int wr_unreached;  // parts that did not reach their case

// irq at the falling edge, where the ports hold the values of cycle now;
// the receive watch's last flit at the rising edge, once it has framed it
task wr_monitor();
  bit prev[2];
  fork
    forever begin
      @(negedge vif[0].clk);
      #1;
      for (int i = 0; i < 2; i++) begin
        if (vif[i].irq === 1'b1 && !prev[i]) wr_irq_rise[i].push_back(now);
        prev[i] = vif[i].irq === 1'b1;
      end
    end
    forever begin
      @(posedge vif[0].clk);
      #1;
      for (int i = 0; i < 2; i++) wr_flit(i);
    end
  join_none
endtask

function void wr_flit(int i);
  rgl_lp_t lp;
  if (!bl_watch.flit_done[i]) return;
  bl_watch.flit_done[i] = 0;
  if (!bl_watch.flit_good[i]) begin
    wr_bad_r0[i].push_back(now);
    return;
  end
  wr_good_r0[i].push_back(now);
  lp = rgl_flit_codec::lp(bl_watch.flit_f[i]);
  if (lp.count <= TB_PAY_WORDS) wr_noninit_r0[i].push_back(now);
endfunction

// phases of a limit written from off to on, from the expiry it must not hasten
int wr_phases[$] = '{-1, 0, 1, 2};
// phases of the replay timer written to a longer value, from the old expiry
int wr_timer_phases[$] = '{-4, -3, -2, -1};

function string wr_list(const ref longint q[$]);
  string l;
  l = "";
  foreach (q[k]) l = {l, $sformatf(" %0d", q[k])};
  return q.size() ? l : " none";
endfunction

function string wr_ilist(const ref int q[$]);
  string l;
  l = "";
  foreach (q[k]) l = {l, $sformatf(" %0d", q[k])};
  return q.size() ? l : " none";
endfunction

function longint wr_first_after(const ref longint q[$], input longint t);
  foreach (q[k]) if (q[k] > t) return q[k];
  return -1;
endfunction

// a write set up now; returns the first cycle that holds the new value
task wr_write(int i, bit [11:0] addr, bit [31:0] data, output longint eff);
  rgl_apb_req r;
  r = apb[i].push(1, addr, data);
  apb_wait(r);
  if (r.slverr) rgl_report::error($sformatf("%s: PSLVERR writing %h", rgl_ref_model::inst(i), addr));
  eff = r.done_cycle + 1;
endtask

function void wr_judge(bit ok, string what, string why);
  wr_parts++;
  if (ok) rgl_report::info($sformatf("%s: as the rule allows", what));
  else begin
    wr_off++;
    rgl_report::error($sformatf("%s: %s", what, why));
  end
endfunction

function bit wr_reached(bit ok, string what, string why);
  if (!ok) begin
    wr_unreached++;
    rgl_report::error($sformatf("case not reached: %s: %s", what, why));
  end
  return ok;
endfunction

task test_timer_writes();
  if (max_cycles < 400000) max_cycles = 400000;
  err_seed_channels(211);
  bring_up(xt_plusarg_int("delay", $urandom_range(8, 40)));
  model.strict = 0;
  wr_monitor();
  tm_log_start();
  set_traffic(0, 0, 1, 8, 100, 0);

  wr_abandon(0, 300, 900);
  wr_abandon(1, 900, 300);
  wr_answer(0, TB_NARROWEST, 1);
  wr_answer(1, 0, 3);
  wr_replay(0, 120, 400, 0, 200, 2);
  wr_replay(1, 400, 150, 3, 200, 1);
  wr_bad(0, 0, 200, 6);
  wr_bad(1, 12, 200, 4);
  wr_hole(0, 1);
  wr_hole(1, 0);
  wr_init(0, 60, 4000);

  tm_log_on = 0;
  $display("RESULT timer and limit writes: %0d parts judged, %0d off the rule, %0d cases not reached",
           wr_parts, wr_off, wr_unreached);
  for (int i = 0; i < 2; i++) write_reg(i, `RGL_REG_INT_ENABLE, 0);
  set_traffic(20, 15, 1, 256, 80, 0);
  for (int k = 0; k < 2; k++) src[k].max_packets = src[k].generated + 60;
  run_traffic(max_cycles);
  drain(20000);
endtask

// L0P ABANDON LIMIT
// The partner answers nothing (L0P_ACK_LIMIT 1). The own request is sent in
// t and the limit written from a1 to a2 some 20 cycles later, so the
// request is abandoned in t + a1 or t + a2, shown on irq (L0P_FAIL) a cycle
// later.
task wr_abandon(int i, int a1, int a2);
  int p, n0, kq;
  longint t, eff, rise, deadline;
  string what;
  p = 1 - i;
  what = $sformatf("L0P_ABANDON_LIMIT of %s written from %0d to %0d after its request was sent",
                   rgl_ref_model::inst(i), a1, a2);
  xt_quiet(4000, what);
  write_reg(p, `RGL_REG_L0P_ACK_LIMIT, 1);
  write_reg(i, `RGL_REG_L0P_ABANDON_LIMIT, a1);
  write_reg(i, `RGL_REG_INT_STATUS, 32'hff);
  write_reg(i, `RGL_REG_INT_ENABLE, 32'h1 << `RGL_INT_L0P_FAIL);
  n0 = model.l0p_sent[i].size();
  l0p_request(i, TB_NARROWEST, 0);
  deadline = now + 2000;
  kq = -1;
  while (kq < 0 && now < deadline) begin
    for (int k = n0; k < model.l0p_sent[i].size(); k++)
    if (model.l0p_sent[i][k][`RGL_L0P_OP] == `RGL_L0P_OP_REQ) kq = k;
    if (kq < 0) wait_cycles(1);
  end
  if (!wr_reached(kq >= 0, what, "request never sent")) return;
  t = model.l0p_sent_cycle[i][kq];
  while (now < t + 20) wait_cycles(1);
  wr_write(i, `RGL_REG_L0P_ABANDON_LIMIT, a2, eff);
  while (now < t + (a1 > a2 ? a1 : a2) + 60) wait_cycles(1);
  rise = wr_first_after(wr_irq_rise[i], t);
  rgl_report::info($sformatf("%s: request sent in %0d, new value held from %0d, L0P_FAIL on irq in %0d",
                             what, t, eff, rise));
  if (wr_reached(eff > t + 1 && eff < t + (a1 < a2 ? a1 : a2), what, $sformatf(
                 "request sent in %0d, new value held from %0d", t, eff)))
    wr_judge(rise == t + a1 + 1 || rise == t + a2 + 1, what, $sformatf(
             "cycle %0d: request sent in %0d, new value held from %0d; expected L0P_FAIL on irq in %0d (abandon in start + %0d) or %0d (start + %0d), seen %0d",
             rise, t, eff, t + a1 + 1, a1, t + a2 + 1, a2, rise));
  if (!l0p_both_at(0)) rgl_report::error($sformatf("%s: width changed with no answer", what));
  write_reg(p, `RGL_REG_L0P_ACK_LIMIT, `RGL_DEF_L0P_ACK_LIMIT);
  write_reg(i, `RGL_REG_L0P_ABANDON_LIMIT, `RGL_DEF_L0P_ABANDON_LIMIT);
  write_reg(i, `RGL_REG_INT_ENABLE, 0);
endtask

// L0P ACK LIMIT
// The partner p holds L0P_ACK_LIMIT 60, far above its answer delay, and it
// is written to 4000 to take effect lead cycles after the request takes
// effect at p (R4), before the link payload of the answer's flit is formed.
// With either value the answer must be sent, no later than R4 + 60, and
// the width must change.
task wr_answer(int i, int code, int lead);
  int p, n0, kq, ka;
  longint t, r4, eff, t_ans, formed, deadline;
  string what;
  p = 1 - i;
  what = $sformatf("L0P_ACK_LIMIT of %s written from 60 to 4000 while it answers %s's request for %s",
                   rgl_ref_model::inst(p), rgl_ref_model::inst(i), l0p_x(code));
  xt_quiet(4000, what);
  write_reg(p, `RGL_REG_L0P_ACK_LIMIT, 60);
  n0 = model.l0p_sent[i].size();
  l0p_request(i, code, 0);
  deadline = now + 2000;
  kq = -1;
  while (kq < 0 && now < deadline) begin
    for (int k = n0; k < model.l0p_sent[i].size(); k++)
    if (model.l0p_sent[i][k][`RGL_L0P_OP] == `RGL_L0P_OP_REQ) kq = k;
    if (kq < 0) wait_cycles(1);
  end
  if (!wr_reached(kq >= 0, what, "request never sent")) return;
  t = model.l0p_sent_cycle[i][kq];
  // set up in r4 + lead - 2, held from r4 + lead
  r4 = t + phy.ch[i].delay + 4;
  while (now < r4 + lead - 3) wait_cycles(1);
  wr_write(p, `RGL_REG_L0P_ACK_LIMIT, 4000, eff);
  l0p_wait_width(code, 4000, what);
  kq = tm_rcvd_after(p, `RGL_L0P_OP_REQ, t);
  ka = tm_sent_after(p, `RGL_L0P_OP_ACK, t);
  if (!wr_reached(kq >= 0 && ka >= 0, what, "request not received or not acked")) return;
  r4 = model.l0p_rcvd_cycle[p][kq];
  t_ans = model.l0p_sent_cycle[p][ka];
  formed = tm_width_at(p, t_ans) == 1 ? t_ans - TB_SHARE_LAG + 1 : t_ans - TB_SHARE_LAG + 2;
  if (wr_reached(eff > r4 && eff <= formed, what, $sformatf(
                 "request in effect in %0d, answer formed in %0d and sent in %0d, new value held from %0d",
                 r4, formed, t_ans, eff)))
    wr_judge(t_ans <= r4 + 60, what, $sformatf(
             "cycle %0d: request in effect in %0d, new value held from %0d; answer expected no later than %0d, seen %0d",
             t_ans, r4, eff, r4 + 60, t_ans));
  rgl_report::info($sformatf("%s: request in effect in %0d, new value held from %0d, answer sent in %0d",
                             what, r4, eff, t_ans));
  write_reg(p, `RGL_REG_L0P_ACK_LIMIT, `RGL_DEF_L0P_ACK_LIMIT);
endtask

// REPLAY TIMER AND REPLAY LIMIT
// Every flit of i is acknowledged, then i sends one new flit s, whose slot
// starts the timer in its first share cycle. Every copy of s is lost at the
// partner and so are the partner's naks, so nothing makes progress and
// only the timer resends s. REPLAY_TIMER is written from t1 to t2 a few
// cycles after the start, so the first expiry falls in start + t1 or start
// + t2, and each later one t2 after the one before, as an expiry restarts
// the timer. Each expiry is seen on irq (REPLAY) a cycle later, the bit
// being cleared after each. REPLAY_LIMIT is l1 and is written to l2 after
// the expiry numbered after, so the count of expiries in a row is running:
// phy_retrain may pulse only in the cycle after expiry l1 (l1 not 0), or
// after expiry l2.
task wr_replay(int i, int t1, int t2, int l1, int l2, int after);
  int p, s, j0, n, logged, seen, q, sweeps, got[$], tq, tw_val[$], off_rule;
  longint start, eff, eff_t, eff_l, t_end, e[$], pulses[$], ok_pulse, effs[$], tw_eff[$];
  longint s_k, allowed[$];
  string what;
  bit good;
  p = 1 - i;
  what = $sformatf("%s: REPLAY_TIMER written from %0d to %0d after its start, REPLAY_LIMIT from %0d to %0d after expiry %0d",
                   rgl_ref_model::inst(i), t1, t2, l1, l2, after);
  xt_quiet(4000, what);
  bl_set_limit(i, 0);
  bl_set_limit(p, 0);
  write_reg(i, `RGL_REG_REPLAY_TIMER, t1);
  write_reg(i, `RGL_REG_REPLAY_LIMIT, l1);
  write_reg(i, `RGL_REG_INT_STATUS, 32'hff);
  write_reg(i, `RGL_REG_INT_ENABLE, 32'h1 << `RGL_INT_REPLAY);
  wait_cycles(20);
  s = model.tx_next_seq[i];
  phy.ch[i].target(rgl_channel::TGT_SEQ, 1000000, s);
  phy.ch[p].target(rgl_channel::TGT_NAK, 1000000);
  logged = tm_cyc[i].size();
  seen = wr_irq_rise[i].size();
  src[i].max_packets = src[i].generated + 1;
  src[i].enable = 1;
  j0 = -1;
  t_end = now + 2000;
  while (j0 < 0 && now < t_end) begin
    wait_cycles(1);
    for (int j = logged; j < tm_cyc[i].size() && j0 < 0; j++) if (tm_is_resend_of(i, j, s)) j0 = j;
  end
  src[i].enable = 0;
  if (!wr_reached(j0 >= 0, what, $sformatf("flit %0d not sent", s))) return;
  start = tm_first_share(i, j0);
  wr_write(i, `RGL_REG_REPLAY_TIMER, t2, eff_t);
  tw_eff = '{start - 1, eff_t};
  tw_val = '{t1, t2};

  // Expiries, each cleared on irq. The limit is written after the given
  // one. From off it is written to l2 once for each phase in wr_phases
  // from the next expiry, and back to off after that expiry. Otherwise the
  // timer is then written from t2 to t1 (t1 > t2) in each phase of
  // wr_timer_phases before the expiry that t2 gives, and back to t2 a few
  // cycles after the expiry that follows.
  eff_l = -1;
  q = 0;
  tq = 0;
  sweeps = l1 == 0 ? wr_phases.size() : 1;
  t_end = start + (t1 > t2 ? t1 : t2) + (after + sweeps + 2) * t2 + 40;
  if (l1 != 0) t_end += wr_timer_phases.size() * (t1 + t2);
  while (now < t_end) begin
    if (wr_irq_rise[i].size() > seen) begin
      e.push_back(wr_irq_rise[i][seen] - 1);
      seen++;
      write_reg(i, `RGL_REG_INT_STATUS, 32'h1 << `RGL_INT_REPLAY);
      if (e.size() >= after && q < sweeps) begin
        if (l1 == 0) begin
          if (q > 0) write_reg(i, `RGL_REG_REPLAY_LIMIT, 0);
          while (now < e[e.size()-1] + t2 + wr_phases[q] - 3) wait_cycles(1);
        end
        wr_write(i, `RGL_REG_REPLAY_LIMIT, l2, eff);
        if (q == 0) eff_l = eff;
        effs.push_back(eff);
        q++;
      end else if (l1 != 0 && t1 > t2 && q == sweeps && e.size() > after &&
                   tq < 2 * wr_timer_phases.size()) begin
        if (tq % 2 == 0)
          while (now < e[e.size()-1] + t2 + wr_timer_phases[tq/2] - 3) wait_cycles(1);
        wr_write(i, `RGL_REG_REPLAY_TIMER, tq % 2 == 0 ? t1 : t2, eff);
        tw_eff.push_back(eff);
        tw_val.push_back(tq % 2 == 0 ? t1 : t2);
        tq++;
      end
    end else wait_cycles(1);
  end
  foreach (bl_watch.pulses[i][k])
    if (bl_watch.pulses[i][k] >= start) pulses.push_back(bl_watch.pulses[i][k]);

  rgl_report::info($sformatf(
                   "%s: timer started in %0d, REPLAY_TIMER held from%s with values%s, new REPLAY_LIMIT held from%s, expiries (irq rise - 1) in%s, phy_retrain in%s",
                   what, start, wr_list(tw_eff), wr_ilist(tw_val), wr_list(effs), wr_list(e),
                   wr_list(pulses)));

  // the timer
  if (wr_reached(eff_t > start + 1 && eff_t < start + (t1 < t2 ? t1 : t2) && e.size() >= 3, what,
                 $sformatf("timer started in %0d, new value held from %0d, %0d expiries seen",
                           start, eff_t, e.size()))) begin
    // Each expiry ends an interval that began at the start or at the
    // expiry before: it falls that start plus the value held then, or plus
    // a value written in the interval.
    off_rule = 0;
    n = 0;
    for (int k = 0; k < e.size(); k++) begin
      if (pulses.size() != 0 && e[k] >= pulses[0]) break;
      s_k = k == 0 ? start : e[k-1];
      allowed.delete();
      foreach (tw_eff[w])
        if (tw_eff[w] <= s_k && (w + 1 == tw_eff.size() || tw_eff[w+1] > s_k) ||
            tw_eff[w] > s_k && tw_eff[w] <= e[k])
          allowed.push_back(s_k + tw_val[w]);
      n++;
      if (!(e[k] inside {allowed})) begin
        off_rule++;
        rgl_report::info($sformatf("%s: expiry %0d in %0d, interval from %0d, expected in one of%s",
                                   what, k + 1, e[k], s_k, wr_list(allowed)));
      end
    end
    wr_judge(off_rule == 0, $sformatf("%s, REPLAY_TIMER", what), $sformatf(
             "%0d of %0d expiries off the rule (see above); timer started in %0d, REPLAY_TIMER held from%s with values%s, expiries (irq rise - 1) in%s",
             off_rule, n, start, wr_list(tw_eff), wr_ilist(tw_val), wr_list(e)));

    // the phases of the writes from t2 to t1
    for (int w = 2; w < tw_eff.size(); w += 2) begin
      int ph;
      ph = 99;
      foreach (e[k]) if (e[k] < tw_eff[w] && tw_eff[w] - e[k] <= t2) ph = int'(tw_eff[w] - e[k] - t2);
      void'(wr_reached(ph == wr_timer_phases[(w-2)/2], what, $sformatf(
            "REPLAY_TIMER write %0d to %0d held from %0d, %0d cycles from the expiry that %0d gives, %0d wanted",
            w, tw_val[w], tw_eff[w], ph, t2, wr_timer_phases[(w-2)/2])));
    end
    if (l1 != 0 && t1 > t2)
      void'(wr_reached(tw_eff.size() == 2 + 2 * wr_timer_phases.size(), what, $sformatf(
            "only %0d REPLAY_TIMER writes", tw_eff.size())));
  end

  // the limit; from off, every phase must have been reached
  foreach (effs[k])
    foreach (e[j]) if (effs[k] - e[j] >= -2 && effs[k] - e[j] <= 3) got.push_back(int'(effs[k] - e[j]));
  if (l1 == 0)
    foreach (wr_phases[k])
      void'(wr_reached(got.size() == wr_phases.size() && got[k] == wr_phases[k], what, $sformatf(
            "REPLAY_LIMIT not held from expiry + %0d (held from%s, expiries in%s)", wr_phases[k],
            wr_list(effs), wr_list(e))));
  if (wr_reached(e.size() >= after + 2 && eff_l > e[after-1] && eff_l <= e[after], what, $sformatf(
                 "new REPLAY_LIMIT held from %0d, expiries in%s", eff_l, wr_list(e)))) begin
    ok_pulse = l1 != 0 && e.size() >= l1 ? e[l1-1] + 1 : -1;
    good = pulses.size() == 0 || pulses.size() == 1 && pulses[0] == ok_pulse;
    wr_judge(good, $sformatf("%s, REPLAY_LIMIT", what), $sformatf(
             "cycle %0d: new limit held from%s, expiries in%s; expected phy_retrain %s, seen it in%s",
             pulses.size() ? pulses[0] : 0, wr_list(effs), wr_list(e),
             ok_pulse >= 0 ? $sformatf("in %0d or not at all", ok_pulse) : "not at all", wr_list(pulses)));
  end

  phy.ch[0].target(rgl_channel::TGT_NONE, 0);
  phy.ch[1].target(rgl_channel::TGT_NONE, 0);
  write_reg(i, `RGL_REG_INT_ENABLE, 0);
  write_reg(i, `RGL_REG_REPLAY_LIMIT, `RGL_DEF_REPLAY_LIMIT);
  write_reg(i, `RGL_REG_REPLAY_TIMER, `RGL_DEF_REPLAY_TIMER);
  wait_link(20000, what);
  xt_quiet(8000, $sformatf("%s, after the loss", what));
  bl_set_limit(i, `RGL_DEF_BAD_LIMIT);
  bl_set_limit(p, `RGL_DEF_BAD_LIMIT);
endtask

// BAD-FLIT LIMIT
// 30 flits in a row to i are made uncorrectable. BAD_LIMIT of i is l1 and is
// written to l2 once `at` of them have arrived, so the count was running.
// The flit that brings the count to the limit pulses phy_retrain in R5, so
// the pulse may fall only in R5 of bad flit l1 of the run (l1 not 0), or of
// flit l2.
task wr_bad(int i, int l1, int l2, int at);
  int n, first, flits, period;
  longint eff, t0, ok_pulse, pulses[$], run_r0[$], effs[$];
  bit seen_phase[16];
  bit all_phases;
  string what;
  what = $sformatf("BAD_LIMIT of %s written from %0d to %0d during a run of bad flits",
                   rgl_ref_model::inst(i), l1, l2);
  xt_quiet(4000, what);
  bl_set_limit(i, l1);
  wait_cycles(20);
  t0 = now;
  first = wr_bad_r0[i].size();
  flits = 60;
  period = tb_beats_of(0);
  phy.ch[1-i].uncorrectable_flits(flits * period);
  while (wr_bad_r0[i].size() < first + at && now < t0 + 2000) wait_cycles(1);

  // From off, the limit is written on and back to off until the new value
  // has been first held in every phase of the flit period, a cycle more
  // between the pairs each time.
  for (int q = 0; q < (l1 == 0 ? 2 * period + 1 : 1); q++) begin
    if (q > 0) begin
      wr_write(i, `RGL_REG_BAD_LIMIT, 0, eff);
      bl_watch.set_limit(i, 0, now);
      wait_cycles(q % period);
    end
    wr_write(i, `RGL_REG_BAD_LIMIT, l2, eff);
    bl_watch.set_limit(i, l2, now);
    effs.push_back(eff);
  end
  wait_cycles(flits * period + 2 * phy.ch[0].delay + 200);

  // the run: bad flits from the first on, up to the next good one
  for (int k = first; k < wr_bad_r0[i].size(); k++) begin
    longint g;
    if (k > first) begin
      g = wr_first_after(wr_good_r0[i], wr_bad_r0[i][k-1]);
      if (g >= 0 && g < wr_bad_r0[i][k]) break;
    end
    run_r0.push_back(wr_bad_r0[i][k]);
  end
  n = 0;
  foreach (run_r0[k]) if (run_r0[k] + 4 < effs[0]) n++;
  // phase of each write from the R4 of the bad flit before it
  foreach (effs[q])
    for (int k = run_r0.size() - 1; k >= 0; k--)
      if (run_r0[k] + 4 <= effs[q]) begin
        if (effs[q] - run_r0[k] - 4 < period) seen_phase[effs[q] - run_r0[k] - 4] = 1;
        break;
      end
  all_phases = 1;
  for (int k = 0; k < period; k++) if (!seen_phase[k]) all_phases = 0;
  eff = effs[effs.size()-1];
  foreach (bl_watch.pulses[i][k]) if (bl_watch.pulses[i][k] >= t0) pulses.push_back(bl_watch.pulses[i][k]);
  if (wr_reached(n >= 2 && run_r0.size() >= flits - 2 && run_r0.size() < l2 &&
                 run_r0[run_r0.size()-1] > eff + 8 && (l1 != 0 || all_phases), what, $sformatf(
                 "%0d bad flits in a row from R0 %0d to %0d, %0d of them in effect before the first write, new value held from%s%s",
                 run_r0.size(), run_r0.size() ? run_r0[0] : 0,
                 run_r0.size() ? run_r0[run_r0.size()-1] : 0, n, wr_list(effs),
                 l1 == 0 && !all_phases ? ", not in every phase of the flits' R4" : ""))) begin
    ok_pulse = l1 != 0 && run_r0.size() >= l1 ? run_r0[l1-1] + 5 : -1;
    wr_judge(pulses.size() == 0 || pulses.size() == 1 && pulses[0] == ok_pulse, what, $sformatf(
             "cycle %0d: new value held from%s, bad flits in a row from R0 %0d to %0d; expected phy_retrain %s, seen it in%s",
             pulses.size() ? pulses[0] : 0, wr_list(effs), run_r0[0], run_r0[run_r0.size()-1],
             ok_pulse >= 0 ? $sformatf("in %0d (R5 of bad flit %0d) or not at all", ok_pulse, l1) :
             "not at all", wr_list(pulses)));
  end
  rgl_report::info($sformatf(
                   "%s: %0d bad flits in a row from R0 %0d, %0d in effect before the first write, new value held from%s, phy_retrain in%s",
                   what, run_r0.size(), run_r0.size() ? run_r0[0] : 0, n, wr_list(effs),
                   wr_list(pulses)));
  bl_set_limit(i, `RGL_DEF_BAD_LIMIT);
  wait_link(20000, what);
endtask

// NAK RETRY AND HELD-RANGE REPEAT
// One flit of tx is kept bad at rx, so rx holds the flits after it. The
// replay timers and bad-flit limits are off, so the hole stays open.
// naks_lost: the naks of rx are lost on the way, HELD_REPEAT is 255, and
// NAK_RETRY is written from 150 to 500 some 30 cycles after a repeated nak.
// The retry timer restarts only at its own expiry, and each nak goes in the
// first flit without a held range formed at or after its expiry plus a
// fixed delay D. With expiries k 150 apart before the write, the next one
// 150 or 500 later and 500 apart after that, there must be one D that
// places every nak (the method of the nak-retry test across widths).
// Otherwise the naks reach tx, NAK_RETRY is 6000, and HELD_REPEAT is written
// from 30 to 200 a few cycles after a held range is sent. The next held
// range must go in the first flit without a nak sent at or after the one
// before plus 30 or 200, and the ones after that 200 apart.
task wr_hole(int rx, bit naks_lost);
  int tx, s, mb, n1, n2, jp;
  longint eff, settle, t_end, deadline, lo, hi, off, prev_f, f;
  int naks[$], helds[$];
  bit good, found;
  string what;
  tx = 1 - rx;
  n1 = naks_lost ? 150 : 30;
  n2 = naks_lost ? 500 : 200;
  what = $sformatf("%s of %s written from %0d to %0d while a hole is open",
                   naks_lost ? "NAK_RETRY" : "HELD_REPEAT", rgl_ref_model::inst(rx), n1, n2);
  xt_quiet(4000, what);
  for (int k = 0; k < 2; k++) begin
    write_reg(k, `RGL_REG_REPLAY_TIMER, 0);
    bl_set_limit(k, 0);
  end
  write_reg(rx, `RGL_REG_HELD_REPEAT, naks_lost ? 255 : n1);
  write_reg(rx, `RGL_REG_NAK_RETRY, naks_lost ? n1 : 6000);
  s = (model.tx_next_seq[tx] + 1) % TB_SEQ_MOD;
  phy.ch[tx].target(rgl_channel::TGT_SEQ, 1000000, s);
  if (naks_lost) phy.ch[rx].target(rgl_channel::TGT_NAK, 1000000);
  set_traffic(0, 0, 24, 64, 100, 0);
  src[tx].max_packets = src[tx].generated + 16;
  src[tx].enable = 1;
  deadline = now + 4000;
  while (!(src[tx].generated == src[tx].max_packets && src[tx].idle() &&
           src[tx].next_q.size() == 0) && now < deadline)
    wait_cycles(1);
  src[tx].enable = 0;
  while (model.q_w[tx].size() != 0 && now < deadline) wait_cycles(1);
  settle = now + 2 * phy.ch[0].delay + 40;
  while (now < settle) wait_cycles(1);

  // three of the series, then the write
  deadline = now + 8 * n1 + 600;
  while (now < deadline) begin
    naks.delete();
    helds.delete();
    for (int j = 0; j < tm_cyc[rx].size(); j++)
      if (tm_cyc[rx][j] >= settle) begin
        if (tm_is_held(rx, j)) helds.push_back(j);
        else if (tm_is_nak(rx, j)) naks.push_back(j);
      end
    if (naks_lost ? naks.size() >= 3 : helds.size() >= 3) break;
    wait_cycles(1);
  end
  jp = naks_lost ? (naks.size() ? naks[naks.size()-1] : -1) : (helds.size() ? helds[helds.size()-1] : -1);
  if (!wr_reached(jp >= 0 && (naks_lost ? naks.size() : helds.size()) >= 3, what,
                  "fewer than three messages of the series before the write")) begin
    wr_hole_close(rx);
    return;
  end
  while (now < tm_cyc[rx][jp] + (naks_lost ? 30 : 4)) wait_cycles(1);
  wr_write(rx, naks_lost ? `RGL_REG_NAK_RETRY : `RGL_REG_HELD_REPEAT, n2, eff);
  t_end = now + n1 + 4 * n2 + 100;
  while (now < t_end) wait_cycles(1);

  rgl_report::info($sformatf("%s: new value held from %0d, series before it up to cycle %0d",
                             what, eff, tm_cyc[rx][jp]));
  if (naks_lost) begin
    // offsets of the expiries from the first, by nak; the one after the
    // write n1 or n2 after the one before
    mb = 0;
    naks.delete();
    for (int j = 0; j < tm_cyc[rx].size() && tm_cyc[rx][j] <= t_end; j++)
      if (tm_cyc[rx][j] >= settle && tm_is_nak(rx, j) && !tm_msg[rx][j][`RGL_NAK_GBN]) begin
        naks.push_back(j);
        if (tm_cyc[rx][j] < eff) mb++;
      end
    if (!wr_reached(mb >= 3 && naks.size() >= mb + 3 && tm_cyc[rx][naks[mb-1]] + n1 - 40 > eff,
                    what, $sformatf("%0d naks before the write held from %0d and %0d after it",
                                    mb, eff, naks.size() - mb))) begin
      wr_hole_close(rx);
      return;
    end
    found = 0;
    for (int c = 0; c < 2; c++) begin
      int nn;
      nn = c == 0 ? n1 : n2;
      lo = -(64'sd1 << 40);
      hi = 64'sd1 << 40;
      for (int m = 0; m < naks.size(); m++) begin
        off = m < mb ? m * n1 : (mb - 1) * n1 + nn + (m - mb) * n2;
        f = tm_formed(rx, naks[m]);
        prev_f = -1;
        for (int j = naks[m] - 1; j >= 0 && prev_f < 0; j--) if (!tm_is_held(rx, j)) prev_f = tm_formed(rx, j);
        if (prev_f >= 0 && prev_f - off > lo) lo = prev_f - off;
        if (f - off < hi) hi = f - off;
      end
      if (lo < hi) found = 1;
    end
    helds.delete();
    foreach (naks[m]) helds.push_back(tm_cyc[rx][naks[m]]);
    rgl_report::info($sformatf("%s: %0d naks before the write, sent in%s", what, mb, wr_ilist(helds)));
    wr_judge(found, what, $sformatf(
             "new value held from %0d; no fixed delay places the naks sent in%s as expiries %0d apart up to the write, then %0d or %0d, then %0d apart",
             eff, wr_ilist(helds), n1, n1, n2, n2));
  end else begin
    helds.delete();
    for (int j = 0; j < tm_cyc[rx].size() && tm_cyc[rx][j] <= t_end; j++)
      if (tm_cyc[rx][j] >= settle && tm_is_held(rx, j)) helds.push_back(j);
    mb = 0;
    foreach (helds[k]) if (tm_cyc[rx][helds[k]] < eff) mb++;
    if (!wr_reached(mb >= 3 && helds.size() >= mb + 3 && eff < tm_cyc[rx][helds[mb-1]] + n1, what,
                    $sformatf("%0d held ranges before the write held from %0d and %0d after it",
                              mb, eff, helds.size() - mb))) begin
      wr_hole_close(rx);
      return;
    end
    naks.delete();
    foreach (helds[k]) naks.push_back(tm_cyc[rx][helds[k]]);
    rgl_report::info($sformatf("%s: %0d held ranges before the write, sent in%s", what, mb, wr_ilist(naks)));
    good = 1;
    for (int k = mb; k < helds.size(); k++) begin
      int d1, d2;
      d1 = wr_due(rx, helds[k-1], k == mb ? n1 : n2);
      d2 = wr_due(rx, helds[k-1], n2);
      if (helds[k] != d1 && helds[k] != d2) begin
        good = 0;
        rgl_report::info($sformatf("%s: held range sent in %0d after the one in %0d; due in %0d or %0d",
                                   what, tm_cyc[rx][helds[k]], tm_cyc[rx][helds[k-1]],
                                   d1 >= 0 ? tm_cyc[rx][d1] : -1, d2 >= 0 ? tm_cyc[rx][d2] : -1));
      end
    end
    wr_judge(good, what, $sformatf(
             "new value held from %0d, the held range before it sent in %0d; the next held range is due in the first flit without a nak sent at or after %0d or %0d, and those after it %0d apart (see above)",
             eff, tm_cyc[rx][helds[mb-1]], tm_cyc[rx][helds[mb-1]] + n1, tm_cyc[rx][helds[mb-1]] + n2, n2));
  end
  wr_hole_close(rx);
endtask

// first logged flit of rx after flit k, sent at or after its cycle plus h, without a nak
function int wr_due(int rx, int k, int h);
  for (int j = k + 1; j < tm_cyc[rx].size(); j++)
  if (tm_cyc[rx][j] >= tm_cyc[rx][k] + h && !tm_is_nak(rx, j)) return j;
  return -1;
endfunction

// the retrain's go-back-N resends the missing flit
task wr_hole_close(int rx);
  phy.ch[0].target(rgl_channel::TGT_NONE, 0);
  phy.ch[1].target(rgl_channel::TGT_NONE, 0);
  write_reg(1 - rx, `RGL_REG_CONTROL, 1);
  wait_link(4000, "the retrain that closes the hole");
  drain(8000);
  for (int k = 0; k < 2; k++) begin
    write_reg(k, `RGL_REG_REPLAY_TIMER, `RGL_DEF_REPLAY_TIMER);
    write_reg(k, `RGL_REG_NAK_RETRY, `RGL_DEF_NAK_RETRY);
    write_reg(k, `RGL_REG_HELD_REPEAT, `RGL_DEF_HELD_REPEAT);
    bl_set_limit(k, `RGL_DEF_BAD_LIMIT);
  end
endtask

// INIT TIME-OUT
// phy_link_up falls at both ends, the channels are emptied and set to 110
// cycles each way, so that i enters active (its start) some 110 cycles
// before the partner's first non-init flit can take effect. INIT_TIMEOUT of
// i is t1 and is written to t2 about 10 cycles after the start. The link
// goes down in start + INIT_TIMEOUT + 1 if no good non-init flit has taken
// effect by start + INIT_TIMEOUT, so with t1 it goes down in start + t1 + 1
// (LINK_DOWN on irq one cycle later), and with t2 it stays up. The start is
// taken from LINK_UP on irq, which shows in R5 of the flit.
task wr_init(int i, int t1, int t2);
  int dly, seen;
  longint up, start, eff, down, first_ni, deadline;
  string what;
  what = $sformatf("INIT_TIMEOUT of %s written from %0d to %0d after it entered active",
                   rgl_ref_model::inst(i), t1, t2);
  xt_quiet(4000, what);
  dly = 110;
  phy.flush_while_down = 1;
  phy.set_link_up(0, 0);
  phy.set_link_up(1, 0);
  wait_cycles(20);
  phy.ch[0].set_delay(dly);
  phy.ch[1].set_delay(dly);
  write_reg(i, `RGL_REG_INIT_TIMEOUT, t1);
  write_reg(i, `RGL_REG_INT_STATUS, 32'hff);
  write_reg(i, `RGL_REG_INT_ENABLE, (32'h1 << `RGL_INT_LINK_UP) | (32'h1 << `RGL_INT_LINK_DOWN));
  wait_cycles(4);
  phy.set_link_up(0, 1);
  phy.set_link_up(1, 1);
  seen = wr_irq_rise[i].size();
  deadline = now + 4000;
  while (wr_irq_rise[i].size() == seen && now < deadline) wait_cycles(1);
  if (!wr_reached(wr_irq_rise[i].size() > seen, what, "never entered active")) return;
  up = wr_irq_rise[i][seen];
  start = up - 1;
  // LINK_UP cleared first, so that an exit at the write shows as a rise
  write_reg(i, `RGL_REG_INT_STATUS, 32'h1 << `RGL_INT_LINK_UP);
  wr_write(i, `RGL_REG_INIT_TIMEOUT, t2, eff);
  while (now < start + 4 * dly + 100) wait_cycles(1);
  down = wr_first_after(wr_irq_rise[i], up);
  first_ni = wr_first_after(wr_noninit_r0[i], start - 4);
  if (wr_reached(eff > start + 1 && eff < start + t1 && (first_ni < 0 || first_ni + 4 > start + t1),
                 what, $sformatf(
                 "start %0d, new value held from %0d, first good non-init flit in effect in %0d",
                 start, eff, first_ni < 0 ? -1 : first_ni + 4)))
    wr_judge(down < 0 || down == start + t1 + 2, what, $sformatf(
             "cycle %0d: start %0d, new value held from %0d, first good non-init flit in effect in %0d; expected LINK_DOWN on irq in %0d (down in start + %0d + 1) or not at all, seen %0d",
             down, start, eff, first_ni < 0 ? -1 : first_ni + 4, start + t1 + 2, t1, down));
  rgl_report::info($sformatf("%s: start %0d, new value held from %0d, first good non-init flit in effect in %0d, LINK_DOWN on irq in %0d",
                             what, start, eff, first_ni < 0 ? -1 : first_ni + 4, down));
  write_reg(i, `RGL_REG_INT_ENABLE, 0);
  write_reg(i, `RGL_REG_INIT_TIMEOUT, `RGL_DEF_INIT_TIMEOUT);
  phy.flush_while_down = 0;
  wait_link(20000, what);
endtask
