// L0P TESTS
// Included into class rgl_tests. Width changes are requested over APB with
// L0P_REQUEST, and the reference model follows each transmitter's width from
// its own announcements and the echoes it receives, so the placement rule,
// the Tx and Rx latency and the scoreboard run at every width. Counts and
// outcomes are read from the registers.

localparam int L0P_OUT_NONE = 0;
localparam int L0P_OUT_DONE = 1;
localparam int L0P_OUT_REJECTED = 2;
localparam int L0P_OUT_ABANDONED = 3;

longint l0p_irq_rise[2] = '{-1, -1};
bit l0p_irq_armed[2];
int unsigned l0p_cnt[2][3];  // done, rejected, abandoned at the last read
int l0p_out[2];  // last outcome of each end's own requests

function int l0p_code_of(int lanes);
  for (int c = 0; c < 4; c++) if ((TB_LANES >> c) == lanes) return c;
  return -1;
endfunction

function string l0p_x(int code);
  return $sformatf("x%0d", TB_LANES >> code);
endfunction

// first cycle irq is high after l0p_arm_irq
task l0p_irq_watch();
  forever begin
    @(posedge vif[0].clk);
    for (int i = 0; i < 2; i++)
    if (l0p_irq_armed[i] && vif[i].irq === 1'b1) begin
      l0p_irq_rise[i]  = now;
      l0p_irq_armed[i] = 0;
    end
  end
endtask

task l0p_arm_irq(int i, int bit_index);
  write_reg(i, `RGL_REG_INT_STATUS, 32'hff);
  write_reg(i, `RGL_REG_INT_ENABLE, 32'h1 << bit_index);
  l0p_irq_rise[i]  = -1;
  l0p_irq_armed[i] = 1;
endtask

task l0p_request(int i, int code, bit prio);
  rgl_report::info(
      $sformatf(
      "%s requests %s%s", rgl_ref_model::inst(i), l0p_x(code), prio ? " with priority" : ""));
  write_reg(i, `RGL_REG_L0P_REQUEST, {1'b1, 28'h0, prio, 2'(code)});
endtask

// both requests set up in the same cycle
task l0p_request_both(int code_a, bit prio_a, int code_b, bit prio_b);
  rgl_apb_req r[2];
  r[0] = apb[0].push(1, `RGL_REG_L0P_REQUEST, {1'b1, 28'h0, prio_a, 2'(code_a)});
  r[1] = apb[1].push(1, `RGL_REG_L0P_REQUEST, {1'b1, 28'h0, prio_b, 2'(code_b)});
  apb_wait(r[0]);
  apb_wait(r[1]);
  if (r[0].setup_cycle != r[1].setup_cycle)
    rgl_report::error($sformatf(
                      "crossing requests set up in cycles %0d and %0d, not in one cycle",
                      r[0].setup_cycle,
                      r[1].setup_cycle
                      ));
  rgl_report::info($sformatf(
                   "A requests %s%s and B requests %s%s in cycle %0d",
                   l0p_x(
                       code_a
                   ),
                   prio_a ? " with priority" : "",
                   l0p_x(
                       code_b
                   ),
                   prio_b ? " with priority" : "",
                   r[0].done_cycle
                   ));
endtask

function bit l0p_both_at(int code);
  return model.tx_w[0] == (TB_LANES >> code) && model.tx_w[1] == (TB_LANES >> code);
endfunction

task l0p_read_counts();
  for (int i = 0; i < 2; i++) begin
    read_counter(i, `RGL_CNT_L0P_DONE, l0p_cnt[i][0]);
    read_counter(i, `RGL_CNT_L0P_REJECTED, l0p_cnt[i][1]);
    read_counter(i, `RGL_CNT_L0P_ABANDONED, l0p_cnt[i][2]);
  end
endtask

// the counters moved by exactly the given amounts since the last read
task l0p_expect_counts(int done_a, int rej_a, int ab_a, int done_b, int rej_b, int ab_b,
                       string what);
  int unsigned prev[2][3];
  int want[2][3];
  string names[3] = '{"L0P_DONE", "L0P_REJECTED", "L0P_ABANDONED"};
  prev = l0p_cnt;
  want = '{'{done_a, rej_a, ab_a}, '{done_b, rej_b, ab_b}};
  l0p_read_counts();
  for (int i = 0; i < 2; i++)
    for (int k = 0; k < 3; k++)
      if (l0p_cnt[i][k] - prev[i][k] != want[i][k])
        rgl_report::error($sformatf(
                          "%s: %s: counter %s rose by %0d, expected %0d",
                          what,
                          rgl_ref_model::inst(
                              i
                          ),
                          names[k],
                          l0p_cnt[i][k] - prev[i][k],
                          want[i][k]
                          ));
endtask

// L0P_STATUS and STATUS of both ends once the change has settled
task l0p_expect_status(int code, string what);
  int outs[2];
  outs = l0p_out;
  for (int i = 0; i < 2; i++) begin
    expect_reg(i, `RGL_REG_L0P_STATUS, 32'h7f, {25'h0, 2'(code), 2'(outs[i]), 3'h0}, $sformatf(
               "L0P_STATUS after %s (idle, outcome %0d, width %s)", what, outs[i], l0p_x(code)));
    expect_reg(i, `RGL_REG_STATUS, 32'h1f, {27'h0, 2'(code), 1'b1, `RGL_LINK_ACTIVE}, $sformatf(
               "STATUS after %s (active, width %s)", what, l0p_x(code)));
  end
endtask

// Unused lanes are reported idle at both ends. An end's lanes go idle once
// its receiver has switched too, a channel delay after the partner's
// transmitter, so the wait allows that delay and 64 cycles more; the cycle
// of a shrink's rise is then checked exactly.
task l0p_expect_lanes(int code, string what);
  bit [TB_LANES-1:0] want;
  longint last, deadline;
  bit ok;
  want = '1;
  want = want << (TB_LANES >> code);
  last = 0;
  for (int i = 0; i < 2; i++)
    if (model.sw_cycle[i].size() != 0 && model.sw_cycle[i][$] > last) last = model.sw_cycle[i][$];
  deadline = last + phy.ch[0].delay + 64;
  do begin
    ok = vif[0].phy_lane_idle === want && vif[1].phy_lane_idle === want;
    if (!ok) wait_cycles(1);
  end while (!ok && now <= deadline);
  for (int i = 0; i < 2; i++)
    if (vif[i].phy_lane_idle !== want)
      rgl_report::error($sformatf(
                        "%s: %s: phy_lane_idle is %h at %s in cycle %0d, expected %h (last switch on phy_tx in %0d)",
                        what,
                        rgl_ref_model::inst(
                            i
                        ),
                        vif[i].phy_lane_idle,
                        l0p_x(
                            code
                        ),
                        now,
                        want,
                        last
                        ));
  for (int i = 0; i < 2; i++) l0p_expect_idle_rise(i, code, what);
endtask

// SHRINK: THE CYCLE phy_lane_idle RISES
// A lane that the new width does not use rises on phy_lane_idle of instance
// i in the cycle after the later of its own last beat at the old width on
// phy_tx and R1 of the last flit it receives at the old width, as framed by
// the receive watch. Each switch of the end's transmitter is looked at
// once.
int l0p_tx_seen[2];
int l0p_rises_checked;

task l0p_expect_idle_rise(int i, int code, string what);
  int nw, ntx, k, ow_tx, ow_rx;
  longint c_tx, tx_last, rx_r1, prev, rise, first, early, t_end;
  nw  = TB_LANES >> code;
  ntx = model.sw_cycle[i].size();
  // a new switch of this end's transmitter to the width, not undone by a
  // retraining since
  if (ntx == l0p_tx_seen[i]) return;
  l0p_tx_seen[i] = ntx;
  if (model.sw_lanes[i][ntx-1] != nw) return;
  c_tx = model.sw_cycle[i][ntx-1];
  if (bl_watch.ready_fell(i, c_tx - 16, now)) return;
  prev = ntx > 1 ? model.sw_cycle[i][ntx-2] : 0;
  ow_tx = (ntx > 1 && !bl_watch.ready_fell(i, prev, c_tx)) ? model.sw_lanes[i][ntx-2] : TB_LANES;
  // the receive switch of the same change: the last one to the width, from
  // a little before this end's own switch on
  k = -1;
  for (int j = bl_watch.sw_r1[i].size() - 1; j >= 0 && k < 0; j--)
    if (bl_watch.sw_to[i][j] == nw && bl_watch.sw_r1[i][j] > c_tx - 400) k = j;
  if (k < 0) begin
    if (ow_tx > nw)
      rgl_report::error($sformatf(
                        "%s: %s: shrink to %s on phy_tx in cycle %0d, but no receive switch to it",
                        what,
                        rgl_ref_model::inst(
                            i
                        ),
                        l0p_x(
                            code
                        ),
                        c_tx
                        ));
    return;
  end
  ow_rx = bl_watch.sw_from[i][k];
  if (ow_tx <= nw && ow_rx <= nw) return;
  tx_last = bl_watch.tx_before(i, c_tx);
  rx_r1   = bl_watch.sw_r1[i][k];
  if (bl_watch.ready_fell(i, (c_tx < rx_r1 ? c_tx : rx_r1) - 16, now)) begin
    rgl_report::info($sformatf(
                     "%s: %s: retraining near the shrink, lane idle cycle not checked",
                     what,
                     rgl_ref_model::inst(
                         i
                     )
                     ));
    return;
  end
  for (int l = nw; l < TB_LANES; l++) begin
    t_end = -1;
    if (l < ow_tx) t_end = tx_last;
    if (l < ow_rx && rx_r1 > t_end) t_end = rx_r1;
    if (t_end < 0) continue;
    rise  = t_end + 1;
    // the last cycle in which the lane was in use, and any earlier idle cycle
    first = -1;
    early = -1;
    for (longint t = bl_watch.seen_upto; t >= t_end - 200 && t >= 0; t--)
    if (bl_watch.idle_hist[i][t%rgl_rx_watch::HIST][l] == 0) begin
      first = t + 1;
      break;
    end
    for (longint t = t_end - 200; t < first - 1; t++)
    if (t >= 0 && early < 0 && bl_watch.idle_hist[i][t%rgl_rx_watch::HIST][l] == 1) early = t;
    if (early >= 0)
      rgl_report::error($sformatf(
                        "%s: %s: lane %0d idle on phy_lane_idle in cycle %0d, before the shrink left it (expected from %0d)",
                        what,
                        rgl_ref_model::inst(
                            i
                        ),
                        l,
                        early,
                        rise
                        ));
    else if (first != rise)
      rgl_report::error($sformatf(
                        "%s: %s: lane %0d rises on phy_lane_idle in cycle %0d, expected %0d (last beat at x%0d on phy_tx in %0d, R1 of the last flit at x%0d received in %0d)",
                        what,
                        rgl_ref_model::inst(
                            i
                        ),
                        l,
                        first,
                        rise,
                        ow_tx,
                        tx_last,
                        ow_rx,
                        rx_r1
                        ));
  end
  l0p_rises_checked++;
  rgl_report::info($sformatf(
                   "%s: %s: lanes %0d to %0d idle from cycle %0d (last beat at x%0d on phy_tx in %0d, R1 of the last flit at x%0d received in %0d)",
                   what,
                   rgl_ref_model::inst(
                       i
                   ),
                   nw,
                   (ow_tx > ow_rx ? ow_tx : ow_rx) - 1,
                   (tx_last > rx_r1 ? tx_last : rx_r1) + 1,
                   ow_tx,
                   tx_last,
                   ow_rx,
                   rx_r1
                   ));
endtask

// Wait until both transmitters send at the width, then for the width
// controls to go idle; check registers and idle lanes.
task l0p_wait_width(int code, int limit, string what);
  longint deadline;
  bit [31:0] v;
  bit e;
  deadline = now + limit;
  while (!l0p_both_at(
      code
  )) begin
    if (now > deadline)
      finish($sformatf(
             "%s: phy_tx of A at x%0d and of B at x%0d %0d cycles later, expected %s",
             what,
             model.tx_w[0],
             model.tx_w[1],
             limit,
             l0p_x(
                 code
             )
             ));
    wait_cycles(1);
  end
  for (int i = 0; i < 2; i++) begin
    do begin
      apb_read(i, `RGL_REG_L0P_STATUS, v, e);
      if (now > deadline + 400)
        finish($sformatf(
               "%s: L0P_STATUS of %s still shows state %0d", what, rgl_ref_model::inst(i), v[2:0]));
    end while (v[2:0] != 0);
  end
  wait_cycles(16);
  l0p_expect_lanes(code, what);
endtask

// a change requested by instance i under way; returns when done and idle
task l0p_change(int i, int code, string what, int limit = 3000);
  l0p_request(i, code, 0);
  l0p_wait_width(code, limit, what);
  l0p_out[i] = L0P_OUT_DONE;
  l0p_expect_status(code, what);
endtask

task l0p_saturate();
  set_traffic(0, 0, 8, 256, 100, -1);
  src[0].enable = 1;
  src[1].enable = 1;
endtask

task l0p_finish_traffic();
  drain(40000);
  for (int d = 0; d < 2; d++)
    if (model.st_delivered[d] < 50)
      rgl_report::error($sformatf(
                        "direction %0d delivered only %0d packets", d, model.st_delivered[d]));
endtask

function void l0p_width_table(string what);
  rgl_report::info(
      $sformatf("%s: %0d shrinks checked for the cycle phy_lane_idle rises", what, l0p_rises_checked
      ));
  for (int d = 0; d < 2; d++)
  rgl_report::info($sformatf(
                   "%s %s: new flits x16 %0d x8 %0d x4 %0d x2 %0d x1 %0d; exact Tx %0d/%0d/%0d/%0d/%0d, exact Rx %0d/%0d/%0d/%0d/%0d; switches %0d, announcements %0d",
                   what,
                   d ? "B to A" : "A to B",
                   model.st_tx_new_width[d][0],
                   model.st_tx_new_width[d][1],
                   model.st_tx_new_width[d][2],
                   model.st_tx_new_width[d][3],
                   model.st_tx_new_width[d][4],
                   model.st_on_accept_w[d][0],
                   model.st_on_accept_w[d][1],
                   model.st_on_accept_w[d][2],
                   model.st_on_accept_w[d][3],
                   model.st_on_accept_w[d][4],
                   model.st_rx_checked_w[d][0],
                   model.st_rx_checked_w[d][1],
                   model.st_rx_checked_w[d][2],
                   model.st_rx_checked_w[d][3],
                   model.st_rx_checked_w[d][4],
                   model.st_switches[d],
                   model.st_announces[d]
                   ));
endfunction

// channel delay each way: +delay, else drawn from the seed
function int l0p_delay();
  return l0p_plusarg_int("delay", $urandom_range(8, 60));
endfunction

function int l0p_plusarg_int(string name, int dflt);
  int v;
  if ($value$plusargs({name, "=%d"}, v)) return v;
  return dflt;
endfunction

// EVERY WIDTH AND EVERY CHANGE
// Saturating traffic in both directions. The two tests together make all
// twelve changes among the four widths, requested by A and B in turn.
task test_l0p_widths(int part);
  int seq_a[] = '{1, 2, 3, 0, 2, 0};
  int seq_b[] = '{3, 1, 3, 2, 1, 0};
  int seq  [];
  int from, nchanges;
  bring_up(l0p_delay());
  l0p_read_counts();
  l0p_saturate();
  wait_cycles(200);
  seq = part ? seq_b : seq_a;
  if (TB_SMALL) seq = part ? '{2, 1, 0} : '{1, 2, 0};
  foreach (seq[k]) begin
    from = l0p_code_of(model.tx_w[0]);
    l0p_change(k % 2, seq[k], $sformatf("change %0d, %s to %s", k, l0p_x(from), l0p_x(seq[k])));
    l0p_expect_counts(k % 2 == 0, 0, 0, k % 2 == 1, 0, 0, $sformatf("change %0d", k));
    // traffic at the new width for a while
    wait_cycles(150);
  end
  l0p_finish_traffic();
  l0p_width_table("widths");
  for (int d = 0; d < 2; d++)
    for (int w = 0; w <= TB_NARROWEST; w++) begin
      int wi;
      wi = rgl_ref_model::widx(TB_LANES >> w);
      if (model.st_tx_new_width[d][wi] < 20)
        rgl_report::error(
            $sformatf(
            "direction %0d: only %0d new flits at %s", d, model.st_tx_new_width[d][wi], l0p_x(w)));
    end
  end_checks();
endtask

// IDLE SLOTS PER x16 TO x8 AND BACK CHANGE
// An idle slot is a NOP flit, or a flit's worth of missing beats, on phy_tx
// while both sources present saturating traffic. Each round trip is counted
// from the request to 64 cycles after both directions are back at full
// width; a window of the same length without a change gives the baseline.
task test_l0p_idle_slots();
  int rounds;
  real idle[2], base_idle[2], worst, worst_base;
  int  start_nop [2];
  real start_miss[2];
  longint t_start, span;
  rounds = l0p_plusarg_int("rounds", 2);
  bring_up(l0p_delay());
  l0p_read_counts();
  l0p_saturate();
  wait_cycles(300);
  worst = 0;
  worst_base = 0;
  for (int r = 0; r < rounds; r++) begin
    for (int i = 0; i < 2; i++) begin
      start_nop[i]  = model.st_tx_nop[i];
      start_miss[i] = model.st_missing_slots[i];
    end
    t_start = now;
    l0p_change(r % 2, 1, $sformatf("round %0d, x16 to x8", r));
    wait_cycles(100);
    l0p_change((r + 1) % 2, 0, $sformatf("round %0d, x8 to x16", r));
    wait_cycles(64);
    span = now - t_start;
    for (int i = 0; i < 2; i++) begin
      idle[i] = real'(model.st_tx_nop[i] - start_nop[i]) + model.st_missing_slots[i] - start_miss[i];
      if (idle[i] > worst) worst = idle[i];
    end
    // baseline window of the same length at x16, after the first round
    if (r == 0) begin
      for (int i = 0; i < 2; i++) begin
        start_nop[i]  = model.st_tx_nop[i];
        start_miss[i] = model.st_missing_slots[i];
      end
      wait_cycles(int'(span));
      for (int i = 0; i < 2; i++) begin
        base_idle[i] = real'(model.st_tx_nop[i] - start_nop[i]) + model.st_missing_slots[i] -
            start_miss[i];
        if (base_idle[i] > worst_base) worst_base = base_idle[i];
      end
    end
    rgl_report::info($sformatf(
                     "round %0d: %0d cycles, idle slots A %0.2f B %0.2f, baseline A %0.2f B %0.2f",
                     r,
                     span,
                     idle[0],
                     idle[1],
                     base_idle[0],
                     base_idle[1]
                     ));
    l0p_expect_counts(1, 0, 0, 1, 0, 0, $sformatf("round %0d", r));
  end
  $display(
      "RESULT L0p idle flit slots per x16 to x8 and back change under saturating traffic: worst %0.2f per direction over %0d rounds (limit 2), baseline without a change %0.2f",
      worst, rounds, worst_base);
  if (worst > 2.0)
    rgl_report::error(
        $sformatf("an x16 to x8 and back change cost %0.2f idle flit slots (at most 2)", worst));
  if (worst_base > 0.0)
    rgl_report::error(
        $sformatf(
        "%0.2f idle slots without a change: the traffic did not saturate the link", worst_base));
  l0p_finish_traffic();
  end_checks();
endtask

// CROSSING REQUESTS
// Both ends write L0P_REQUEST in the same cycle, each for a width other than
// the one in force. The higher width wins unless only the lower carries
// priority; the winner counts done and the other end rejected, and both
// directions end at the winning width. Each case starts from the width the
// one before left: no flag, only the lower, both, only the higher.
task test_l0p_crossing();
  int ca[] = '{1, 3, 2, 0, 1, 3};
  bit pa[] = '{0, 1, 1, 1, 0, 0};
  int cb[] = '{2, 0, 1, 2, 2, 1};
  bit pb[] = '{0, 0, 1, 0, 1, 0};
  int win, win_end;
  string what;
  if (TB_SMALL) begin
    ca = '{1, 2, 1, 1};
    pa = '{0, 1, 1, 0};
    cb = '{2, 0, 0, 2};
    pb = '{0, 0, 1, 1};
  end
  bring_up(l0p_delay());
  l0p_read_counts();
  set_traffic(40, 10, 1, 128, 100, -1);
  src[0].enable = 1;
  src[1].enable = 1;
  wait_cycles(100);
  foreach (ca[k]) begin
    what = $sformatf(
        "crossing %0d from x%0d: A %s%s, B %s%s",
        k,
        model.tx_w[0],
        l0p_x(
            ca[k]
        ),
        pa[k] ? " with priority" : "",
        l0p_x(
            cb[k]
        ),
        pb[k] ? " with priority" : ""
    );
    if (pa[k] != pb[k]) win = pa[k] ? ca[k] : cb[k];
    else win = ca[k] < cb[k] ? ca[k] : cb[k];
    win_end = win == ca[k] ? 0 : 1;
    l0p_request_both(ca[k], pa[k], cb[k], pb[k]);
    l0p_wait_width(win, 3000, what);
    l0p_out[0] = win_end == 0 ? L0P_OUT_DONE : L0P_OUT_REJECTED;
    l0p_out[1] = win_end == 1 ? L0P_OUT_DONE : L0P_OUT_REJECTED;
    l0p_expect_status(win, what);
    l0p_expect_counts(win_end == 0, win_end == 1, 0, win_end == 1, win_end == 0, 0, what);
    wait_cycles(100);
  end
  l0p_change(0, 0, "back to full width");
  l0p_expect_counts(1, 0, 0, 0, 0, 0, "back to full width");
  l0p_finish_traffic();
  end_checks();
endtask

// index of the first L0p message with op sent by i from position from of
// its log, or -1
function int l0p_find_sent(int i, int op, int from);
  for (int k = from; k < model.l0p_sent[i].size(); k++)
  if (model.l0p_sent[i][k][`RGL_L0P_OP] == op) return k;
  return -1;
endfunction

function int l0p_find_rcvd(int i, int op, int from);
  for (int k = from; k < model.l0p_rcvd[i].size(); k++)
  if (model.l0p_rcvd[i][k][`RGL_L0P_OP] == op) return k;
  return -1;
endfunction

// TIMERS
// The answer limit: B's natural answer delay k is measured from R4 of A's
// request; with L0P_ACK_LIMIT = k - 1 an answer that is not sent in time
// is not sent and A abandons, with L0P_ACK_LIMIT = k it is sent in
// exactly k cycles. The abandon limit: A abandons in exactly send +
// L0P_ABANDON_LIMIT, seen on irq (L0P_FAIL) one cycle later, both when
// the partner does not answer in time and when every request is lost.
task test_l0p_timeouts();
  int s0[2], r0, k_req, k_rcv, k_ans, k, abandon;
  longint t_sent, t_r4, t_ans;
  bit answered;
  fork
    l0p_irq_watch();
  join_none
  abandon = l0p_plusarg_int("abandon", 300);
  bring_up(l0p_delay());
  l0p_read_counts();
  set_traffic(60, 10, 1, 64, 100, -1);
  src[0].enable = 1;
  src[1].enable = 1;
  wait_cycles(100);

  // natural answer delay
  s0[0] = model.l0p_sent[0].size();
  s0[1] = model.l0p_sent[1].size();
  r0 = model.l0p_rcvd[1].size();
  l0p_change(0, 1, "answer delay, x16 to x8");
  k_req = l0p_find_sent(0, `RGL_L0P_OP_REQ, s0[0]);
  k_rcv = l0p_find_rcvd(1, `RGL_L0P_OP_REQ, r0);
  k_ans = l0p_find_sent(1, `RGL_L0P_OP_ACK, s0[1]);
  if (k_req < 0 || k_rcv < 0 || k_ans < 0) begin
    finish("request, its arrival or the ack not seen on the PHY ports");
    return;
  end
  t_r4 = model.l0p_rcvd_cycle[1][k_rcv];
  t_ans = model.l0p_sent_cycle[1][k_ans];
  k = int'(t_ans - t_r4);
  rgl_report::info($sformatf(
                   "A's request sent in cycle %0d, in effect at B in %0d, B's ack sent in %0d (%0d cycles)",
                   model.l0p_sent_cycle[0][k_req],
                   t_r4,
                   t_ans,
                   k
                   ));
  if (k > `RGL_DEF_L0P_ACK_LIMIT || k < 0)
    rgl_report::error($sformatf(
                      "B answered %0d cycles after the request took effect (L0P_ACK_LIMIT %0d)",
                      k,
                      `RGL_DEF_L0P_ACK_LIMIT
                      ));
  l0p_expect_counts(1, 0, 0, 0, 0, 0, "answer delay");
  l0p_change(1, 0, "back to x16");
  l0p_expect_counts(0, 0, 0, 1, 0, 0, "back to x16");

  // answer limit one short: no answer, A abandons
  write_reg(1, `RGL_REG_L0P_ACK_LIMIT, k - 1);
  write_reg(0, `RGL_REG_L0P_ABANDON_LIMIT, abandon);
  l0p_arm_irq(0, `RGL_INT_L0P_FAIL);
  wait_cycles(50);
  s0[0] = model.l0p_sent[0].size();
  s0[1] = model.l0p_sent[1].size();
  r0 = model.l0p_rcvd[1].size();
  l0p_request(0, 1, 0);
  wait_cycles(abandon + 200);
  k_req = l0p_find_sent(0, `RGL_L0P_OP_REQ, s0[0]);
  k_rcv = l0p_find_rcvd(1, `RGL_L0P_OP_REQ, r0);
  k_ans = l0p_find_sent(1, `RGL_L0P_OP_ACK, s0[1]);
  if (k_ans < 0) k_ans = l0p_find_sent(1, `RGL_L0P_OP_REJECT, s0[1]);
  if (k_req < 0 || k_rcv < 0) begin
    finish("second request or its arrival not seen on the PHY ports");
    return;
  end
  t_sent = model.l0p_sent_cycle[0][k_req];
  t_r4 = model.l0p_rcvd_cycle[1][k_rcv];
  answered = k_ans >= 0;
  if (answered) begin
    t_ans = model.l0p_sent_cycle[1][k_ans];
    if (t_ans > t_r4 + k - 1)
      rgl_report::error($sformatf(
                        "B answered %0d cycles after the request took effect with L0P_ACK_LIMIT %0d (request in effect at B in %0d, answer's last beat on phy_tx in %0d, latest allowed %0d)",
                        t_ans - t_r4,
                        k - 1,
                        t_r4,
                        t_ans,
                        t_r4 + k - 1
                        ));
    else
      rgl_report::info($sformatf(
                       "B answered within L0P_ACK_LIMIT %0d (%0d cycles); abandon not reached",
                       k - 1,
                       t_ans - t_r4
                       ));
    l0p_wait_width(1, 3000, "answer within the shorter limit");
    l0p_out[0] = L0P_OUT_DONE;
    l0p_change(1, 0, "back to x16");
    l0p_read_counts();
  end else begin
    rgl_report::info($sformatf(
                     "no answer from B with L0P_ACK_LIMIT %0d; request sent in cycle %0d, irq rose in %0d",
                     k - 1,
                     t_sent,
                     l0p_irq_rise[0]
                     ));
    if (l0p_irq_rise[0] != t_sent + abandon + 1)
      rgl_report::error($sformatf(
                        "A: L0P_FAIL interrupt first seen in cycle %0d, expected %0d (request sent in %0d, L0P_ABANDON_LIMIT %0d, acts in %0d)",
                        l0p_irq_rise[0],
                        t_sent + abandon + 1,
                        t_sent,
                        abandon,
                        t_sent + abandon
                        ));
    if (!l0p_both_at(0)) rgl_report::error("width changed without an answer");
    l0p_out[0] = L0P_OUT_ABANDONED;
    l0p_expect_status(0, "abandon without an answer");
    l0p_expect_counts(0, 0, 1, 0, 0, 0, "abandon without an answer");
  end

  // answer limit exactly the delay: answered in exactly k cycles
  write_reg(1, `RGL_REG_L0P_ACK_LIMIT, k);
  wait_cycles(50);
  s0[1] = model.l0p_sent[1].size();
  r0 = model.l0p_rcvd[1].size();
  l0p_request(0, 1, 0);
  l0p_wait_width(1, 3000, "answer at the limit");
  k_rcv = l0p_find_rcvd(1, `RGL_L0P_OP_REQ, r0);
  k_ans = l0p_find_sent(1, `RGL_L0P_OP_ACK, s0[1]);
  if (k_rcv >= 0 && k_ans >= 0) begin
    t_r4  = model.l0p_rcvd_cycle[1][k_rcv];
    t_ans = model.l0p_sent_cycle[1][k_ans];
    if (t_ans - t_r4 > k)
      rgl_report::error(
          $sformatf(
          "B answered %0d cycles after the request with L0P_ACK_LIMIT %0d", t_ans - t_r4, k));
    else
      rgl_report::info(
          $sformatf(
          "B answered %0d cycles after the request with L0P_ACK_LIMIT %0d", t_ans - t_r4, k));
  end else rgl_report::error("third request or B's ack not seen on the PHY ports");
  l0p_out[0] = L0P_OUT_DONE;
  l0p_expect_status(1, "answer at the limit");
  l0p_expect_counts(1, 0, 0, 0, 0, 0, "answer at the limit");
  l0p_change(1, 0, "back to x16");
  l0p_expect_counts(0, 0, 0, 1, 0, 0, "back to x16");
  write_reg(1, `RGL_REG_L0P_ACK_LIMIT, `RGL_DEF_L0P_ACK_LIMIT);

  // every request lost in the channel: abandon in exactly the limit
  model.strict = 0;
  l0p_arm_irq(0, `RGL_INT_L0P_FAIL);
  wait_cycles(50);
  s0[0] = model.l0p_sent[0].size();
  phy.ch[0].target(rgl_channel::TGT_L0P, 1000, `RGL_L0P_OP_REQ);
  l0p_request(0, 2, 1);
  wait_cycles(abandon + 200);
  phy.ch[0].clear_errors();
  k_req = l0p_find_sent(0, `RGL_L0P_OP_REQ, s0[0]);
  if (k_req < 0) begin
    finish("request not seen on phy_tx of A");
    return;
  end
  t_sent = model.l0p_sent_cycle[0][k_req];
  rgl_report::info($sformatf(
                   "%0d request flits of A lost; first sent in cycle %0d, irq rose in %0d",
                   phy.ch[0].tgt_hits,
                   t_sent,
                   l0p_irq_rise[0]
                   ));
  if (l0p_irq_rise[0] != t_sent + abandon + 1)
    rgl_report::error($sformatf(
                      "A: L0P_FAIL interrupt first seen in cycle %0d, expected %0d (request sent in %0d, L0P_ABANDON_LIMIT %0d)",
                      l0p_irq_rise[0],
                      t_sent + abandon + 1,
                      t_sent,
                      abandon
                      ));
  if (!l0p_both_at(0)) rgl_report::error("width changed although every request was lost");
  l0p_out[0] = L0P_OUT_ABANDONED;
  l0p_expect_status(0, "abandon with every request lost");
  l0p_expect_counts(0, 0, 1, 0, 0, 0, "abandon with every request lost");
  write_reg(0, `RGL_REG_INT_ENABLE, 0);
  l0p_finish_traffic();
endtask

// CORRUPTED ANNOUNCEMENTS AND ECHOES
// A lost announcement is never echoed, so the sender announces a new index
// and the change completes late. A lost echo leaves the receiver armed and
// the sender at the old width: the bad flits end in retraining at full
// width, replay recovers every packet, and a later change succeeds.
task test_l0p_corrupt();
  int hits;
  bring_up(l0p_delay());
  l0p_read_counts();
  set_traffic(20, 10, 1, 256, 100, -1);
  src[0].enable = 1;
  src[1].enable = 1;
  wait_cycles(100);

  // first announcement of each direction lost
  phy.ch[0].target(rgl_channel::TGT_L0P, 1, `RGL_L0P_OP_ANNOUNCE);
  phy.ch[1].target(rgl_channel::TGT_L0P, 1, `RGL_L0P_OP_ANNOUNCE);
  model.strict = 0;
  l0p_request(0, 1, 0);
  l0p_wait_width(1, 4000, "change with the first announcements lost");
  hits = phy.ch[0].tgt_hits + phy.ch[1].tgt_hits;
  if (hits != 2)
    rgl_report::error($sformatf("%0d announcements lost, 2 intended (case not reached)", hits));
  if (model.st_announces[0] < 2 || model.st_announces[1] < 2)
    rgl_report::error($sformatf(
                      "announcements sent A %0d B %0d: a lost one must be followed by a new index",
                      model.st_announces[0],
                      model.st_announces[1]
                      ));
  phy.ch[0].clear_errors();
  phy.ch[1].clear_errors();
  l0p_out[0] = L0P_OUT_DONE;
  l0p_expect_status(1, "lost announcements");
  l0p_expect_counts(1, 0, 0, 0, 0, 0, "lost announcements");
  wait_cycles(200);
  l0p_change(1, 0, "back to x16");
  l0p_expect_counts(0, 0, 0, 1, 0, 0, "back to x16");
  wait_cycles(200);

  // B's echo of A's announcement lost: A stays at x16, B's receiver
  // switches, and the bad flits end in retraining at full width by the
  // bad-flit limit. The replay timers are shortened as before, so that a
  // retraining missed by the bad-flit limit still comes, by the replay
  // limit, and is caught below.
  write_reg(0, `RGL_REG_REPLAY_TIMER, 200);
  write_reg(1, `RGL_REG_REPLAY_TIMER, 200);
  model.rx_unsync[0] = 1;
  model.lp_unseen[0] = 1;
  hits = phy.ch[1].tgt_hits;
  phy.ch[1].target(rgl_channel::TGT_L0P, 1, `RGL_L0P_OP_ECHO);
  l0p_request(0, 1, 0);
  begin
    longint deadline, from;
    int t0;
    t0 = phy.trainings;
    from = now;
    deadline = now + 12000;
    while (phy.trainings == t0 && now < deadline) wait_cycles(1);
    if (phy.ch[1].tgt_hits != hits + 1)
      rgl_report::error("B's echo was not lost (case not reached)");
    if (phy.trainings == t0) finish("no retraining within 12000 cycles after B's echo was lost");
    rgl_report::info($sformatf("retraining after the lost echo in cycle %0d", now));
    wait_cycles(10);
    if (bl_expect_only_predicted(from, now, "retraining after the lost echo") == 0)
      rgl_report::error("retraining after the lost echo: not asked for by the bad-flit limit");
  end
  phy.ch[1].clear_errors();
  wait_link(20000, "retraining after the lost echo");
  l0p_wait_width(0, 2000, "retraining after the lost echo");
  l0p_out[0] = L0P_OUT_ABANDONED;
  l0p_expect_status(0, "retraining after the lost echo");
  wait_cycles(200);
  // the link is usable again: a clean change
  l0p_read_counts();
  l0p_change(1, 2, "change after the retraining");
  l0p_expect_counts(0, 0, 0, 1, 0, 0, "change after the retraining");
  wait_cycles(200);
  l0p_finish_traffic();
endtask

// CHANGE ACROSS FLIT-INDEX WRAP
// The request is timed so that the announced index wraps past 1023.
task test_l0p_index_wrap();
  int lead_cycles, target, idx, ann, carrier;
  longint t_req;
  bring_up(l0p_delay());
  l0p_read_counts();
  l0p_saturate();
  wait_cycles(100);
  // delay from the request write to A's announcement, in x16 flits
  t_req = now;
  ann   = model.st_announces[0];
  l0p_request(0, 1, 0);
  while (model.st_announces[0] == ann) wait_cycles(1);
  // in full-width flits, one per cycle large and one per 4 cycles small
  lead_cycles = (int'(now - t_req) + tb_beats_of(0) - 1) / tb_beats_of(0);
  l0p_wait_width(1, 3000, "first change");
  l0p_out[0] = L0P_OUT_DONE;
  l0p_change(1, 0, "back to x16");
  // announce near index 1000, so the switch index is about 232 (40 on the
  // small build)
  target = (1000 - lead_cycles + TB_FIDX_MOD) % TB_FIDX_MOD;
  while (model.tx_idx[0] != target) wait_cycles(1);
  ann = model.st_announces[0];
  l0p_request(0, 1, 0);
  while (model.st_announces[0] == ann) wait_cycles(1);
  begin
    int k;
    k = l0p_find_sent(0, `RGL_L0P_OP_ANNOUNCE, 0);
    for (int j = model.l0p_sent[0].size() - 1; j >= 0; j--)
    if (model.l0p_sent[0][j][`RGL_L0P_OP] == `RGL_L0P_OP_ANNOUNCE) begin
      k = j;
      break;
    end
    carrier = model.l0p_sent_index[0][k];
    idx = model.l0p_sent[0][k][`RGL_L0P_INDEX];
  end
  rgl_report::info($sformatf("A announced index %0d in flit index %0d", idx, carrier));
  if (idx >= carrier)
    rgl_report::error($sformatf(
                      "announced index %0d does not wrap past 1023 (carried by flit %0d): case not reached",
                      idx,
                      carrier
                      ));
  l0p_wait_width(1, 3000, "change across the index wrap");
  l0p_out[0] = L0P_OUT_DONE;
  l0p_expect_status(1, "change across the index wrap");
  wait_cycles(100);
  l0p_change(1, 0, "back to x16");
  l0p_expect_counts(2, 0, 0, 2, 0, 0, "index wrap test");
  l0p_finish_traffic();
  end_checks();
endtask

// CHANGE WHILE A REPLAY RUNS
// Payload flits of both directions are lost a little before the switch
// index, so their selective resends and the held flits cross the switch.
task test_l0p_during_replay();
  int idx, k, s;
  bring_up(l0p_delay());
  l0p_read_counts();
  l0p_saturate();
  model.strict = 0;
  wait_cycles(200);
  for (int round = 0; round < 2; round++) begin
    int code;
    code = round ? 0 : 2;
    k = model.l0p_sent[0].size();
    l0p_request(round, code, 0);
    // A's announcement gives the switch index
    while (l0p_find_sent(0, `RGL_L0P_OP_ANNOUNCE, k) < 0) wait_cycles(1);
    k   = l0p_find_sent(0, `RGL_L0P_OP_ANNOUNCE, k);
    idx = model.l0p_sent[0][k][`RGL_L0P_INDEX];
    // lose flits from 40 flit slots before the switch on both directions
    while (((idx - model.tx_idx[0] + TB_FIDX_MOD) % TB_FIDX_MOD) > 40 / (16 / model.tx_w[0]))
    wait_cycles(1);
    for (int i = 0; i < 2; i++) begin
      s = (model.tx_next_seq[i] + 2) % TB_SEQ_MOD;
      phy.ch[i].target(rgl_channel::TGT_SEQ, 1, s);
      rgl_report::info(
          $sformatf("flit %0d of %s lost before switch index %0d", s, rgl_ref_model::inst(i), idx));
    end
    l0p_wait_width(code, 4000, $sformatf("change %0d during a replay", round));
    for (int i = 0; i < 2; i++)
    if (phy.ch[i].tgt_hits != round + 1)
      rgl_report::error(
          $sformatf("channel %0d: %0d flits lost, %0d intended", i, phy.ch[i].tgt_hits, round + 1));
    l0p_expect_counts(round == 0, 0, 0, round == 1, 0, 0, $sformatf("change %0d", round));
    wait_cycles(300);
  end
  l0p_finish_traffic();
  err_end_checks();
  l0p_width_table("replay");
endtask

// RETRAINING IN THE MIDDLE OF A CHANGE
// Software retrains after the announcement of a shrink, and again during
// the wake of a growth. Each change is cancelled and counted abandoned by
// its requester, both ends return to full width, replay recovers every
// packet, and a later change succeeds.
task test_l0p_retrain_mid();
  int k;
  bring_up(l0p_delay());
  l0p_read_counts();
  set_traffic(20, 10, 1, 256, 100, -1);
  src[0].enable = 1;
  src[1].enable = 1;
  model.strict  = 0;
  wait_cycles(100);

  // after the announcement, before the switch index
  k = model.l0p_sent[0].size();
  l0p_request(0, 1, 0);
  while (l0p_find_sent(0, `RGL_L0P_OP_ANNOUNCE, k) < 0) wait_cycles(1);
  wait_cycles(40);
  if (!l0p_both_at(0)) rgl_report::error("switched within 40 cycles of the announcement");
  l0p_retrain(1, "retraining during a shrink");
  l0p_wait_width(0, 2000, "retraining during a shrink");
  l0p_expect_counts(0, 0, 1, 0, 0, 0, "retraining during a shrink");
  l0p_out[0] = L0P_OUT_ABANDONED;
  l0p_expect_status(0, "retraining during a shrink");
  wait_cycles(200);

  // during the wake of a growth from x4
  l0p_change(1, 2, "shrink to x4");
  l0p_expect_counts(0, 0, 0, 1, 0, 0, "shrink to x4");
  wait_cycles(200);
  k = model.l0p_sent[0].size();
  l0p_request(1, 0, 0);
  // A's ack of B's request, then retraining during the wake
  while (l0p_find_sent(0, `RGL_L0P_OP_ACK, k) < 0) wait_cycles(1);
  wait_cycles(10);
  if (!l0p_both_at(2)) rgl_report::error("grew within 10 cycles of the ack");
  l0p_retrain(0, "retraining during a growth");
  l0p_wait_width(0, 2000, "retraining during a growth");
  l0p_expect_counts(0, 0, 0, 0, 0, 1, "retraining during a growth");
  l0p_out[1] = L0P_OUT_ABANDONED;
  l0p_expect_status(0, "retraining during a growth");
  wait_cycles(200);

  l0p_change(0, 1, "change after the retrainings");
  l0p_expect_counts(1, 0, 0, 0, 0, 0, "change after the retrainings");
  wait_cycles(200);
  l0p_finish_traffic();
endtask

// software retraining from instance i, back to an active link
task l0p_retrain(int i, string what);
  int t0;
  t0 = phy.trainings;
  write_reg(i, `RGL_REG_CONTROL, 32'h1);
  for (int k = 0; k < 100 && phy.trainings == t0; k++) wait_cycles(1);
  if (phy.trainings == t0) finish($sformatf("%s: no retraining after the CONTROL write", what));
  while (!phy.ready) wait_cycles(1);
  wait_link(20000, what);
endtask

// EXACT LATENCY AT EVERY WIDTH
// Light traffic at each width in turn: every prefix placed in the share
// after its acceptance leaves exactly 4 (small build 7) cycles after it,
// and every flit delivered on arrival has its first body word on m_rx
// exactly 6 cycles after its last beat, (beats - 1) + 6 after its first.
task test_l0p_latency();
  int codes[] = '{1, 2, 3, 0};
  int need;
  need = l0p_plusarg_int("need", 40);
  if (TB_SMALL) codes = '{1, 2, 0};
  bring_up(l0p_delay());
  l0p_read_counts();
  set_traffic(85, 5, 1, 48, 100, -1);
  src[0].enable = 1;
  src[1].enable = 1;
  foreach (codes[k]) begin
    int wi;
    wi = rgl_ref_model::widx(model.tx_w[0]);
    // load well below the width's rate, so that packets find the queue empty
    src[0].gap_pct = 100 - 15 * model.tx_w[0] / TB_LANES;
    src[1].gap_pct = src[0].gap_pct;
    // enough exact checks at the width in force
    for (int t = 0; t < 20000; t++) begin
      if (model.st_on_accept_w[0][wi] >= need && model.st_on_accept_w[1][wi] >= need &&
          model.st_rx_checked_w[0][wi] >= need && model.st_rx_checked_w[1][wi] >= need)
        break;
      wait_cycles(1);
    end
    for (int d = 0; d < 2; d++)
    if (model.st_on_accept_w[d][wi] < need || model.st_rx_checked_w[d][wi] < need)
      rgl_report::error($sformatf(
                        "direction %0d at x%0d: %0d prefixes at the exact Tx latency and %0d flits at the exact Rx latency (%0d each needed)",
                        d,
                        model.tx_w[0],
                        model.st_on_accept_w[d][wi],
                        model.st_rx_checked_w[d][wi],
                        need
                        ));
    l0p_change(k % 2, codes[k], $sformatf("latency, to %s", l0p_x(codes[k])));
  end
  l0p_finish_traffic();
  l0p_width_table("latency");
  end_checks();
endtask
