// TIMERS ACROSS WIDTH CHANGES
// Included into class rgl_tests. Each timer whose start or action is a flit
// or message being sent is checked while L0p changes move the link among
// every width of the build. A message is sent in the cycle in which the
// last beat of its flit is on phy_tx_data (Timers), so the checks take that
// cycle from the PHY port, whatever the width of the flit.

localparam int TM_WIDTHS = TB_NARROWEST + 1;

// FLITS SENT BY BOTH INSTANCES
// The beat is seen at the falling edge, and the flit is read once the
// rising edge has framed it at the width in force. Each non-init flit is
// logged in the cycle of its last beat, with its width.
bit tm_running;
bit tm_log_on;
longint tm_cyc[2][$];
bit [21:0] tm_msg[2][$];
bit [9:0] tm_ack[2][$];
int tm_w[2][$];
bit [9:0] tm_seq[2][$];
int tm_count[2][$];
longint tm_low[$];  // cycles with phy_ready low at either end
int tm_updates[2][5];  // credit updates sent, by width index

task tm_monitor();
  bit valid[2];
  flit_t f;
  rgl_lp_t lp;
  forever begin
    @(negedge vif[0].clk);
    #1;
    for (int i = 0; i < 2; i++)
      valid[i] = vif[i].rst_n === 1'b1 && vif[i].phy_tx_valid === 1'b1;
    if (tm_log_on && (vif[0].phy_ready !== 1'b1 || vif[1].phy_ready !== 1'b1))
      tm_low.push_back(now);
    @(posedge vif[0].clk);
    #1;
    for (int i = 0; i < 2; i++) begin
      if (!tm_log_on || !valid[i] || !phy.ch[i].tx_last) continue;
      f  = phy.ch[i].tx_flit;
      lp = rgl_flit_codec::lp(f);
      if (lp.count == `RGL_COUNT_INIT || lp.count > TB_PAY_WORDS) continue;
      tm_cyc[i].push_back(now);
      tm_msg[i].push_back(lp.msg);
      tm_ack[i].push_back(lp.ack);
      tm_w[i].push_back(model.cur_w[i]);
      tm_seq[i].push_back(lp.seq);
      tm_count[i].push_back(lp.count);
      if (lp.msg[`RGL_MSG_KIND] == `RGL_KIND_CREDIT)
        tm_updates[i][rgl_ref_model::widx(model.cur_w[i])]++;
    end
  end
endtask

task tm_log_start();
  if (!tm_running) begin
    tm_running = 1;
    fork
      tm_monitor();
    join_none
  end
  for (int i = 0; i < 2; i++) begin
    tm_cyc[i].delete();
    tm_msg[i].delete();
    tm_ack[i].delete();
    tm_w[i].delete();
    tm_seq[i].delete();
    tm_count[i].delete();
  end
  tm_low.delete();
  tm_log_on = 1;
endtask

function bit tm_is_held(int i, int k);
  return tm_msg[i][k][`RGL_MSG_KIND] == `RGL_KIND_HELD;
endfunction

function bit tm_is_nak(int i, int k);
  return tm_msg[i][k][`RGL_MSG_KIND] == `RGL_KIND_CTRL &&
      tm_msg[i][k][`RGL_MSG_SUB] == `RGL_SUB_NAK;
endfunction

function string tm_flit_at(int i, int k);
  return $sformatf("cycle %0d (x%0d flit)", tm_cyc[i][k], tm_w[i][k]);
endfunction

// HELD-RANGE REPEAT ACROSS WIDTHS
// One flit of the sender tx is kept bad at the receiver rx (every copy of
// its number is made uncorrectable), so rx holds the flits after it and
// sends held ranges for the whole round. HELD_REPEAT at rx is the round's
// value, NAK_RETRY 6000 and BAD_LIMIT 0, and the replay timers are off, so
// no retraining closes the hole. L0p requests of both ends, rx's first,
// then take the link through every ordered pair of widths of the build and
// back to full, while rx sends packets to tx. Timers (held-range repeat):
// each held range is sent, with nak priority, in the first flit whose last
// beat is on phy_tx at or after start + HELD_REPEAT, start being the send
// cycle of the one before. As the order between naks and held ranges is
// free, a flit that carries a nak is passed over. Every pair of held ranges
// is checked exactly, those that straddle a width change among them, and
// every held range names the missing flit (its flit's acknowledgement) and,
// once the run has arrived, the sender's last flit as highest. The model
// checks every credit update of both ends at every width (Credits,
// Receiver), and the test requires updates sent at each width.
int tm_pairs[TM_WIDTHS][TM_WIDTHS];  // pairs checked, by width of the held range and of the next
int tm_pairs_exact;
int tm_pairs_off;
int tm_off_shown;

task test_timers_across_widths();
  int hrs[$], rxs[$], seq[$], delay, packets;
  string line;
  hrs = '{17, 17, 21, 30};
  rxs = '{0, 1, 0, 1};
  if ($test$plusargs("held_repeat")) begin
    hrs = '{xt_plusarg_int("held_repeat", 17)};
    rxs = '{xt_plusarg_int("rx", 0)};
  end
  // every ordered pair of widths once, from full width back to it
  if (TB_SMALL) seq = '{2, 1, 0, 1, 2, 0};
  else seq = '{1, 0, 2, 0, 3, 1, 2, 1, 3, 2, 3, 0};
  if (max_cycles < 600000) max_cycles = 600000;
  delay = xt_plusarg_int("delay", $urandom_range(8, 60));
  err_seed_channels(191);
  bring_up(delay);
  model.strict = 0;
  l0p_read_counts();
  for (int i = 0; i < 2; i++) begin
    write_reg(i, `RGL_REG_REPLAY_TIMER, 0);
    write_reg(i, `RGL_REG_NAK_RETRY, 6000);
    bl_set_limit(i, 0);
  end
  packets = xt_plusarg_int("packets", 16);
  foreach (hrs[v]) tm_hole_round(v, rxs[v], hrs[v], 6000, 0, seq, delay, packets);

  line = "";
  for (int a = 0; a < TM_WIDTHS; a++)
    for (int b = 0; b < TM_WIDTHS; b++)
      line = {line, $sformatf(" x%0d-x%0d:%0d", tb_lanes_of(a), tb_lanes_of(b), tm_pairs[a][b])};
  $display("RESULT held-range repeat across widths: %0d pairs checked exactly, %0d off the rule; by width of the held range and of the next:%s",
           tm_pairs_exact, tm_pairs_off, line);
  for (int a = 0; a < TM_WIDTHS; a++)
    for (int b = 0; b < TM_WIDTHS; b++)
      if (a != b && tm_pairs[a][b] < hrs.size())
        rgl_report::error($sformatf(
                          "case not reached: only %0d pairs of held ranges from an x%0d flit to an x%0d flit, %0d expected",
                          tm_pairs[a][b],
                          tb_lanes_of(
                              a
                          ),
                          tb_lanes_of(
                              b
                          ),
                          hrs.size()
                          ));
  if (tm_pairs_off > 0)
    rgl_report::error($sformatf(
                      "%0d of %0d pairs of held ranges were not in the flit due, the first %0d reported above",
                      tm_pairs_off,
                      tm_pairs_exact,
                      tm_off_shown
                      ));
  tm_report_updates();
  for (int i = 0; i < 2; i++) begin
    write_reg(i, `RGL_REG_REPLAY_TIMER, `RGL_DEF_REPLAY_TIMER);
    write_reg(i, `RGL_REG_NAK_RETRY, `RGL_DEF_NAK_RETRY);
    write_reg(i, `RGL_REG_HELD_REPEAT, `RGL_DEF_HELD_REPEAT);
    bl_set_limit(i, `RGL_DEF_BAD_LIMIT);
  end
  set_traffic(20, 15, 1, 256, 80, 0);
  for (int k = 0; k < 2; k++) src[k].max_packets = src[k].generated + 100;
  run_traffic(max_cycles);
  drain(20000);
endtask

// COPIES OF THE HOLE
// A resent flit carries a fresh message (Transmitter), so an L0p message that
// rides in a copy of the hole is lost with it, and a lost echo leaves the
// ends at different widths until a retraining (L0p) that BAD_LIMIT 0 never
// asks for. The channel reports such a copy as an error. With the naks of rx
// getting through, the copies during the changes answer the retries of rx,
// whose expiries fall NAK_RETRY apart because the release pointer cannot
// move. A change that could still be under way when the next copy is due
// waits until that copy has been sent.
localparam int TM_CHANGE_SPAN = 1500;  // request to idle, one change, with margin
localparam int TM_COPY_SLACK = 400;  // spread of a copy's delay after the expiry

task tm_hole_clear_of_copy(int v, int k, int tx, int s, int nak_retry, int copies);
  longint last, due, limit, from;
  int seen;
  seen = phy.ch[tx].tgt_hits;
  last = seen != copies ? phy.ch[tx].tgt_hit_cycle : now;
  due  = last + nak_retry;
  if (now + TM_CHANGE_SPAN < due - TM_COPY_SLACK) return;
  from  = now;
  limit = due + TM_COPY_SLACK + 1000;
  while (phy.ch[tx].tgt_hits == seen) begin
    if (now > limit) begin
      finish($sformatf(
             "round %0d: no copy of flit %0d sent by cycle %0d, NAK_RETRY %0d after the last in cycle %0d",
             v,
             s,
             now,
             nak_retry,
             last
             ));
      return;
    end
    wait_cycles(1);
  end
  wait_cycles(TM_COPY_SLACK);
  rgl_report::info($sformatf(
                   "round %0d: change %0d held back from cycle %0d to %0d, after the copy of flit %0d sent in cycle %0d",
                   v,
                   k,
                   from,
                   now,
                   s,
                   phy.ch[tx].tgt_hit_cycle
                   ));
endtask

// One round with a hole open at rx while the link goes through seq. The
// naks of rx are lost on the way when naks_lost is set.
task tm_hole_round(int v, int rx, int hr, int nak_retry, bit naks_lost, const ref int seq[$],
                   input int delay, int packets);
  int tx, s, h, base[2], taken[2], from, who, copies;
  longint settle, t0, t1;
  tx = 1 - rx;
  xt_quiet(4000, $sformatf("before round %0d", v));
  write_reg(rx, `RGL_REG_HELD_REPEAT, hr);
  write_reg(rx, `RGL_REG_NAK_RETRY, nak_retry);
  for (int d = 0; d < 2; d++) begin
    base[d]  = model.st_delivered[d];
    taken[d] = model.st_accepted_pkts[d];
  end

  // the hole: the second new flit of tx from now
  s = (model.tx_next_seq[tx] + 1) % TB_SEQ_MOD;
  phy.ch[tx].target(rgl_channel::TGT_SEQ, 1000000, s);
  phy.ch[tx].tgt_no_l0p = 1;
  copies = phy.ch[tx].tgt_hits;
  if (naks_lost) phy.ch[rx].target(rgl_channel::TGT_NAK, 1000000);
  set_traffic(0, 0, 24, 64, 100, 0);
  src[tx].max_packets = src[tx].generated + packets;
  src[tx].enable = 1;
  while (!(src[tx].generated == src[tx].max_packets && src[tx].idle() &&
           src[tx].next_q.size() == 0))
    wait_cycles(1);
  src[tx].enable = 0;
  while (model.q_w[tx].size() != 0) wait_cycles(1);
  wait_cycles(2 * TB_TX_LATENCY + 16);
  h = (model.tx_next_seq[tx] + TB_SEQ_MOD - 1) % TB_SEQ_MOD;
  if ((h - s + TB_SEQ_MOD) % TB_SEQ_MOD < 2 || (h - s + TB_SEQ_MOD) % TB_SEQ_MOD > 200)
    finish($sformatf("round %0d: no run of flits after the hole at %0d (last new flit %0d)", v, s, h
           ));
  settle = now + delay + 40;
  tm_log_start();
  t0 = now;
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

  // rx sends packets to tx while the widths change. Not with its naks lost:
  // tx would then hold rx's flits behind each one, and at x1 its held
  // ranges, at the default HELD_REPEAT, would take every flit and hold back
  // its L0p echoes.
  src[rx].gap_pct = 40;
  src[rx].len_min = 1;
  src[rx].len_max = 24;
  src[rx].max_packets = -1;
  src[rx].enable = !naks_lost;
  wait_cycles(delay + 4 * hr + 100);
  foreach (seq[k]) begin
    if (!naks_lost) tm_hole_clear_of_copy(v, k, tx, s, nak_retry, copies);
    from = l0p_code_of(model.tx_w[0]);
    who  = k % 2 == 0 ? rx : tx;
    l0p_change(who, seq[k], $sformatf("round %0d, change %0d by %s, %s to %s", v, k,
                                      rgl_ref_model::inst(who), l0p_x(from), l0p_x(seq[k])));
    wait_cycles($urandom_range(100, 300));
  end
  src[rx].enable = 0;
  wait_cycles(delay + 4 * hr + 100);
  t1 = now;
  tm_log_on = 0;
  if (tm_low.size() != 0)
    rgl_report::error($sformatf(
                      "round %0d: cycle %0d: phy_ready low while the hole was open, no retraining expected",
                      v,
                      tm_low[0]
                      ));
  rgl_report::info($sformatf(
                   "round %0d: %0d copies of flit %0d sent, the last in cycle %0d",
                   v,
                   phy.ch[tx].tgt_hits - copies,
                   s,
                   phy.ch[tx].tgt_hit_cycle
                   ));
  if (naks_lost) tm_judge_naks(v, rx, nak_retry, s, settle);
  else tm_judge_held(v, rx, hr, s, h, settle);

  // close the hole: the retrain's go-back-N resends the missing flit
  phy.ch[0].target(rgl_channel::TGT_NONE, 0);
  phy.ch[1].target(rgl_channel::TGT_NONE, 0);
  write_reg(tx, `RGL_REG_CONTROL, 1);
  wait_link(4000, $sformatf("the retrain that closes hole %0d", v));
  drain(8000);
  // packets generated earlier may go ahead of the burst
  for (int d = 0; d < 2; d++)
    if (model.st_delivered[d] - base[d] != model.st_accepted_pkts[d] - taken[d] ||
        d == tx && model.st_delivered[d] - base[d] < packets)
      rgl_report::error($sformatf(
                        "round %0d: direction %0d delivered %0d packets in the round, expected the %0d accepted (at least %0d)",
                        v,
                        d,
                        model.st_delivered[d] - base[d],
                        model.st_accepted_pkts[d] - taken[d],
                        d == tx ? packets : 0
                        ));
endtask

function void tm_judge_held(int v, int rx, int hr, int s, int h, longint settle);
  int n, due, next, exact, wa, wb, crossed, off;
  string who;
  who = rgl_ref_model::inst(rx);
  n = 0;
  exact = 0;
  crossed = 0;
  off = 0;
  for (int k = 0; k < tm_cyc[rx].size(); k++) begin
    if (!tm_is_held(rx, k)) continue;
    n++;

    // CONTENT
    if (tm_msg[rx][k][`RGL_HELD_MISSING] != 10'(s) || tm_ack[rx][k] != 10'(s))
      rgl_report::error($sformatf(
                        "round %0d: held range of %s sent in %s names missing %0d with acknowledgement %0d, expected %0d for both",
                        v,
                        who,
                        tm_flit_at(
                            rx, k
                        ),
                        tm_msg[rx][k][`RGL_HELD_MISSING],
                        tm_ack[rx][k],
                        s
                        ));
    else if (tm_cyc[rx][k] >= settle && tm_msg[rx][k][`RGL_HELD_HIGH] != 10'(h))
      rgl_report::error($sformatf(
                        "round %0d: held range of %s sent in %s names highest %0d, expected %0d (held since before cycle %0d)",
                        v,
                        who,
                        tm_flit_at(
                            rx, k
                        ),
                        tm_msg[rx][k][`RGL_HELD_HIGH],
                        h,
                        settle
                        ));

    // SPACING
    next = -1;
    for (int j = k + 1; j < tm_cyc[rx].size() && next < 0; j++) if (tm_is_held(rx, j)) next = j;
    due = -1;
    for (int j = k + 1; j < tm_cyc[rx].size() && due < 0; j++)
    if (tm_cyc[rx][j] >= tm_cyc[rx][k] + hr && !tm_is_nak(rx, j)) due = j;
    if (next < 0) begin
      if (due >= 0 && tm_cyc[rx][due] < tm_cyc[rx][tm_cyc[rx].size()-1] - 64)
        rgl_report::error($sformatf(
                          "round %0d: cycle %0d: %s sent no held range after the one in %s; expected one in %s (HELD_REPEAT %0d), seen none up to cycle %0d",
                          v,
                          tm_cyc[rx][due],
                          who,
                          tm_flit_at(
                              rx, k
                          ),
                          tm_flit_at(
                              rx, due
                          ),
                          hr,
                          tm_cyc[rx][tm_cyc[rx].size()-1]
                          ));
      break;
    end
    if (due < 0) break;
    exact++;
    wa = l0p_code_of(tm_w[rx][k]);
    wb = l0p_code_of(tm_w[rx][due]);
    tm_pairs[wa][wb]++;
    if (wa != wb) crossed++;
    if (next == due) continue;
    off++;
    tm_pairs_off++;
    if (tm_off_shown < 4) begin
      tm_off_shown++;
      rgl_report::error($sformatf(
                        "round %0d: cycle %0d: held range of %s after the one sent in %s; expected in %s, the first flit without a nak whose last beat is on phy_tx at or after cycle %0d (start %0d + HELD_REPEAT %0d), seen in %s, %0d cycles after the start",
                        v,
                        tm_cyc[rx][next],
                        who,
                        tm_flit_at(
                            rx, k
                        ),
                        tm_flit_at(
                            rx, due
                        ),
                        tm_cyc[rx][k] + hr,
                        tm_cyc[rx][k],
                        hr,
                        tm_flit_at(
                            rx, next
                        ),
                        tm_cyc[rx][next] - tm_cyc[rx][k]
                        ));
    end
  end
  tm_pairs_exact += exact;
  rgl_report::info($sformatf(
                   "round %0d: %s sent %0d held ranges, %0d pairs checked exactly, %0d of them across a width change, %0d off the rule",
                   v,
                   who,
                   n,
                   exact,
                   crossed,
                   off
                   ));
  if (exact < 40)
    rgl_report::error($sformatf(
                      "round %0d: only %0d pairs of held ranges checked exactly, 40 expected", v, exact));
endfunction

function void tm_report_updates();
  string line;
  for (int i = 0; i < 2; i++) begin
    line = "";
    for (int c = 0; c <= TB_NARROWEST; c++)
      line = {line, $sformatf(" x%0d %0d", tb_lanes_of(c), tm_updates[i][rgl_ref_model::widx(
              tb_lanes_of(c))])};
    $display("RESULT credit updates sent by %s while logged, by width:%s (each checked by the model)",
             rgl_ref_model::inst(i), line);
    for (int c = 0; c <= TB_NARROWEST; c++)
      if (tm_updates[i][rgl_ref_model::widx(tb_lanes_of(c))] < 4)
        rgl_report::error($sformatf(
                          "case not reached: %s sent only %0d credit updates at x%0d, 4 expected",
                          rgl_ref_model::inst(
                              i
                          ),
                          tm_updates[i][rgl_ref_model::widx(
                              tb_lanes_of(c)
                          )],
                          tb_lanes_of(
                              c
                          )
                          ));
  end
endfunction

// NAK RETRY ACROSS WIDTHS
// The same hole at rx, with HELD_REPEAT 255 so that held ranges are rare,
// the naks of rx lost on the way back and NAK_RETRY at the round's value,
// while the link goes through every ordered pair of widths. The release
// pointer of rx cannot move, so the retry timer restarts only at its own
// expiry (Timers, nak retry) and its expiries fall exactly NAK_RETRY cycles
// apart, whatever the widths. Each expiry names the missing flit again
// (Receiver), and the nak, which has message priority, goes in the first
// flit whose link payload is formed at or after the expiry plus a fixed
// delay of the design, passing over a flit that a held range took (the
// order between the two is free). The link payload is formed 1 cycle
// (large) or 4 cycles (small) before the beat that carries byte 236 is on
// phy_tx, so one cycle earlier still at x1. The check needs no start: the
// naks sent from a channel delay after the run was sent on (so after the
// first nak of the hole) are the k-th repeats of one series, and there must be one
// offset D such that the k-th is in the first such flit formed at or after
// D + k NAK_RETRY. Each nak narrows the range of D, and a series that
// leaves no D, or a nak missing or sent between two expiries, fails.
task test_timers_nak_retry();
  int retries[$], rxs[$], seq[$], delay, packets;
  retries = '{150, 203, 331, 177};
  rxs = '{0, 1, 1, 0};
  if ($test$plusargs("nak_retry")) begin
    retries = '{xt_plusarg_int("nak_retry", 150)};
    rxs = '{xt_plusarg_int("rx", 0)};
  end
  if (TB_SMALL) seq = '{2, 1, 0, 1, 2, 0};
  else seq = '{1, 0, 2, 0, 3, 1, 2, 1, 3, 2, 3, 0};
  if (max_cycles < 600000) max_cycles = 600000;
  delay = xt_plusarg_int("delay", $urandom_range(8, 60));
  err_seed_channels(193);
  bring_up(delay);
  model.strict = 0;
  for (int i = 0; i < 2; i++) begin
    write_reg(i, `RGL_REG_REPLAY_TIMER, 0);
    bl_set_limit(i, 0);
  end
  packets = xt_plusarg_int("packets", 16);
  foreach (retries[v]) tm_hole_round(v, rxs[v], 255, retries[v], 1, seq, delay, packets);
  $display("RESULT nak retry across widths: %0d repeated naks checked, %0d of them in a flit of another width than the one before, %0d series broken",
           tm_naks_checked, tm_naks_crossed, tm_series_broken);
  if (tm_series_broken > 0)
    rgl_report::error($sformatf(
                      "%0d of %0d series of repeated naks did not follow one NAK_RETRY period, the first break reported above",
                      tm_series_broken,
                      retries.size()
                      ));
  for (int i = 0; i < 2; i++) begin
    write_reg(i, `RGL_REG_REPLAY_TIMER, `RGL_DEF_REPLAY_TIMER);
    write_reg(i, `RGL_REG_NAK_RETRY, `RGL_DEF_NAK_RETRY);
    write_reg(i, `RGL_REG_HELD_REPEAT, `RGL_DEF_HELD_REPEAT);
    bl_set_limit(i, `RGL_DEF_BAD_LIMIT);
  end
  set_traffic(20, 15, 1, 256, 80, 0);
  for (int k = 0; k < 2; k++) src[k].max_packets = src[k].generated + 100;
  run_traffic(max_cycles);
  drain(20000);
endtask

int tm_naks_checked;
int tm_naks_crossed;
int tm_series_broken;

// cycle in which the link payload of logged flit k of instance i was formed
function longint tm_formed(int i, int k);
  return (tm_w[i][k] == 1 ? tm_cyc[i][k] - 1 : tm_cyc[i][k]) - TB_SHARE_LAG + 2;
endfunction

function void tm_judge_naks(int v, int rx, int n, int s, longint settle);
  longint lo, hi, old_lo, old_hi, prev_f, f;
  int m, prev_w, crossed, first_j;
  bit broken;
  string who, sent;
  who = rgl_ref_model::inst(rx);
  lo = -(64'sd1 << 40);  // D > lo
  hi = 64'sd1 << 40;  // D <= hi
  m = 0;
  prev_f = -1;
  prev_w = 0;
  crossed = 0;
  first_j = -1;
  broken = 0;
  sent = "";
  for (int j = 0; j < tm_cyc[rx].size() && !broken; j++) begin
    if (tm_is_held(rx, j)) continue;
    f = tm_formed(rx, j);
    if (!tm_is_nak(rx, j)) begin
      prev_f = f;
      continue;
    end
    if (tm_msg[rx][j][`RGL_NAK_GBN] || tm_msg[rx][j][`RGL_NAK_SEQ] != 10'(s)) begin
      rgl_report::error($sformatf(
                        "round %0d: %s sent a %s nak of %0d in %s, expected only selective naks of the missing flit %0d",
                        v,
                        who,
                        tm_msg[rx][j][`RGL_NAK_GBN] ? "go-back-N" : "selective",
                        tm_msg[rx][j][`RGL_NAK_SEQ],
                        tm_flit_at(
                            rx, j
                        ),
                        s
                        ));
      prev_f = f;
      continue;
    end
    // the first nak of the hole goes out when the flit after it is held
    if (tm_cyc[rx][j] < settle) begin
      prev_f = f;
      continue;
    end
    if (m < 12) sent = {sent, $sformatf(" %0d", tm_cyc[rx][j])};
    if (first_j < 0) first_j = j;
    else if (tm_w[rx][j] != prev_w) crossed++;
    prev_w = tm_w[rx][j];
    // due in (lo, hi] + m NAK_RETRY from the naks before; this one moves
    // the range to after the candidate flit before it and up to its own
    old_lo = lo;
    old_hi = hi;
    if (prev_f >= 0 && prev_f - m * longint'(n) > lo) lo = prev_f - m * longint'(n);
    if (f - m * longint'(n) < hi) hi = f - m * longint'(n);
    if (lo >= hi) begin
      broken = 1;
      tm_series_broken++;
      rgl_report::error($sformatf(
                        "round %0d: cycle %0d: repeated nak %0d of %s (NAK_RETRY %0d) in %s, link payload formed in %0d; the naks before it make it due, with the fixed delay, in one of cycles %0d to %0d, so expected in the first flit without a held range formed at or after that cycle, seen %s",
                        v,
                        tm_cyc[rx][j],
                        m,
                        who,
                        n,
                        tm_flit_at(
                            rx, j
                        ),
                        f,
                        old_lo + m * longint'(n) + 1,
                        old_hi + m * longint'(n),
                        f <= old_lo + m * longint'(n) ? "in an earlier flit" : "in a later flit"
                        ));
    end
    prev_f = f;
    m++;
  end
  tm_naks_checked += m;
  tm_naks_crossed += crossed;
  rgl_report::info($sformatf(
                   "round %0d: %s sent %0d repeated naks of %0d (in cycles%s%s), %0d in a flit of another width than the nak before; offset D in cycles %0d to %0d",
                   v,
                   who,
                   m,
                   s,
                   sent,
                   m > 12 ? " ..." : "",
                   crossed,
                   lo + 1,
                   hi
                   ));
  if (!broken && first_j >= 0 &&
      m < (tm_cyc[rx][tm_cyc[rx].size()-1] - tm_cyc[rx][first_j]) / n - 1)
    rgl_report::error($sformatf(
                      "round %0d: %s sent only %0d repeated naks over cycles %0d to %0d with NAK_RETRY %0d",
                      v,
                      who,
                      m,
                      tm_cyc[rx][first_j],
                      tm_cyc[rx][tm_cyc[rx].size()-1],
                      n
                      ));
  if (m < 10)
    rgl_report::error($sformatf(
                      "round %0d: case not reached, only %0d repeated naks of %s logged, 10 expected", v, m, who));
endfunction

// L0P ANSWER AND ABANDON TIMERS AT EVERY WIDTH
// The link is moved to each width of the build in turn, and at each width
// each end in turn requests another width. Timers: the partner's answer
// timer starts in R4 of the request, and its ack is sent (last beat on
// phy_tx) no later than start + L0P_ACK_LIMIT, or not at all; the abandon
// timer starts in the cycle the request is sent, and with no answer in
// effect the request is abandoned in start + L0P_ABANDON_LIMIT, which
// shows on irq (L0P_FAIL) one cycle later. At each width the partner's
// natural delay k is measured with the default limit, then L0P_ACK_LIMIT
// takes every value from k minus one flit's beats minus one up to k + 1, so
// that the answer falls before, at and after the limit over the phases of
// the width's flits. Every answer sent must be within the limit, and every
// request left unanswered must be abandoned in exactly the limit, with the
// width unchanged and the outcome and counters to match. The abandon limit
// takes a different value for each request.
int tm_answers;
int tm_answers_at_limit;
int tm_unanswered;
int tm_abandons_checked;
int tm_l0p_requests;

task test_timers_l0p_widths();
  int from, back;
  if (max_cycles < 600000) max_cycles = 600000;
  fork
    l0p_irq_watch();
  join_none
  err_seed_channels(197);
  bring_up(xt_plusarg_int("delay", $urandom_range(8, 60)));
  l0p_read_counts();
  set_traffic(60, 10, 1, 64, 100, -1);
  src[0].enable = 1;
  src[1].enable = 1;
  tm_log_start();
  wait_cycles(100);
  for (int c = 0; c <= TB_NARROWEST; c++) begin
    from = l0p_code_of(model.tx_w[0]);
    if (from != c) begin
      l0p_change(c % 2, c, $sformatf("to %s", l0p_x(c)));
      l0p_expect_counts(c % 2 == 0, 0, 0, c % 2 == 1, 0, 0, $sformatf("to %s", l0p_x(c)));
    end
    wait_cycles(100);
    // the other width requested: full width from a reduced one, else the narrowest
    back = c == 0 ? TB_NARROWEST : 0;
    for (int i = 0; i < 2; i++) tm_answer_sweep(i, c, back);
  end
  tm_log_on = 0;
  for (int i = 0; i < 2; i++) write_reg(i, `RGL_REG_INT_ENABLE, 0);
  $display("RESULT L0p timers at every width: %0d requests, %0d answered (%0d in exactly L0P_ACK_LIMIT), %0d unanswered, %0d abandons checked to the cycle",
           tm_l0p_requests, tm_answers, tm_answers_at_limit, tm_unanswered, tm_abandons_checked);
  if (tm_unanswered == 0 || tm_answers_at_limit == 0)
    rgl_report::error($sformatf(
                      "case not reached: %0d answers in exactly the limit and %0d unanswered requests, at least one of each expected",
                      tm_answers_at_limit,
                      tm_unanswered
                      ));
  l0p_finish_traffic();
endtask

// first L0p message of op in the log of instance i sent at or after cycle t
function int tm_sent_after(int i, int op, longint t);
  for (int k = 0; k < model.l0p_sent[i].size(); k++)
  if (model.l0p_sent[i][k][`RGL_L0P_OP] == op && model.l0p_sent_cycle[i][k] >= t) return k;
  return -1;
endfunction

function int tm_rcvd_after(int i, int op, longint t);
  for (int k = 0; k < model.l0p_rcvd[i].size(); k++)
  if (model.l0p_rcvd[i][k][`RGL_L0P_OP] == op && model.l0p_rcvd_cycle[i][k] >= t) return k;
  return -1;
endfunction

// width of the flit of instance i sent in cycle t, 0 if none was logged
function int tm_width_at(int i, longint t);
  for (int k = tm_cyc[i].size() - 1; k >= 0; k--) if (tm_cyc[i][k] == t) return tm_w[i][k];
  return 0;
endfunction

// requests of i at width code c for width code t, with the partner's answer
// limit swept around its natural delay
task tm_answer_sweep(int i, int c, int t);
  int p, k, beats, d;
  p = 1 - i;
  beats = tb_beats_of(c);
  tm_one_request(i, c, t, `RGL_DEF_L0P_ACK_LIMIT, k);
  if (k < 0) begin
    rgl_report::error($sformatf(
                      "%s: request at %s with the default L0P_ACK_LIMIT not answered",
                      rgl_ref_model::inst(
                          i
                      ),
                      l0p_x(
                          c
                      )
                      ));
    return;
  end
  rgl_report::info($sformatf("%s answers a request at %s in %0d cycles; limit swept from %0d to %0d",
                             rgl_ref_model::inst(p), l0p_x(c), k, k - beats - 1, k + 1));
  for (int lim = k - beats - 1; lim <= k + 1; lim++) if (lim > 0) tm_one_request(i, c, t, lim, d);
  write_reg(p, `RGL_REG_L0P_ACK_LIMIT, `RGL_DEF_L0P_ACK_LIMIT);
endtask

// One request of i at width code c for width code t with the partner's
// answer limit lim; delay is the answer's delay from R4, or -1 if none was
// sent. An answered change is undone by a request of the partner.
task tm_one_request(int i, int c, int t, int lim, output int delay);
  int p, abandon, kr, ka, kq, w;
  longint t0, t_sent, t_r4, t_ans;
  string what;
  p = 1 - i;
  delay = -1;
  abandon = 200 + (tm_l0p_requests * 7) % 23;
  tm_l0p_requests++;
  what = $sformatf("request %0d, %s at %s for %s, L0P_ACK_LIMIT %0d at %s, L0P_ABANDON_LIMIT %0d",
                   tm_l0p_requests, rgl_ref_model::inst(i), l0p_x(c), l0p_x(t), lim,
                   rgl_ref_model::inst(p), abandon);
  write_reg(p, `RGL_REG_L0P_ACK_LIMIT, lim);
  write_reg(i, `RGL_REG_L0P_ABANDON_LIMIT, abandon);
  l0p_arm_irq(i, `RGL_INT_L0P_FAIL);
  wait_cycles($urandom_range(20, 60));
  t0 = now;
  l0p_request(i, t, 0);
  wait_cycles(abandon + 300);

  kq = tm_sent_after(i, `RGL_L0P_OP_REQ, t0);
  kr = tm_rcvd_after(p, `RGL_L0P_OP_REQ, t0);
  if (kq < 0 || kr < 0) begin
    finish($sformatf("%s: request not seen on phy_tx of %s or not received", what,
                     rgl_ref_model::inst(i)));
    return;
  end
  t_sent = model.l0p_sent_cycle[i][kq];
  t_r4 = model.l0p_rcvd_cycle[p][kr];
  ka = tm_sent_after(p, `RGL_L0P_OP_ACK, t_r4 - 8);
  if (ka < 0) ka = tm_sent_after(p, `RGL_L0P_OP_REJECT, t_r4 - 8);
  if (ka >= 0 && model.l0p_sent_cycle[p][ka] > t_r4 + abandon + 300) ka = -1;

  if (ka >= 0) begin
    // ANSWERED
    t_ans = model.l0p_sent_cycle[p][ka];
    delay = int'(t_ans - t_r4);
    w = tm_width_at(p, t_ans);
    tm_answers++;
    if (delay == lim) tm_answers_at_limit++;
    if (delay > lim)
      rgl_report::error($sformatf(
                        "%s: cycle %0d: answer of %s sent %0d cycles after the request took effect in %0d (x%0d flit); expected no later than cycle %0d (start + L0P_ACK_LIMIT) or not at all",
                        what,
                        t_ans,
                        rgl_ref_model::inst(
                            p
                        ),
                        delay,
                        t_r4,
                        w,
                        t_r4 + lim
                        ));
    l0p_wait_width(t, 3000, what);
    l0p_out[i] = L0P_OUT_DONE;
    l0p_expect_status(t, what);
    l0p_expect_counts(i == 0, 0, 0, i == 1, 0, 0, what);
    write_reg(p, `RGL_REG_L0P_ACK_LIMIT, `RGL_DEF_L0P_ACK_LIMIT);
    write_reg(i, `RGL_REG_L0P_ACK_LIMIT, `RGL_DEF_L0P_ACK_LIMIT);
    l0p_change(p, c, $sformatf("back to %s after %s", l0p_x(c), what));
    l0p_expect_counts(p == 0, 0, 0, p == 1, 0, 0, $sformatf("back to %s", l0p_x(c)));
    return;
  end

  // UNANSWERED: abandoned in exactly the limit
  tm_unanswered++;
  tm_abandons_checked++;
  w = tm_width_at(i, t_sent);
  if (l0p_irq_rise[i] != t_sent + abandon + 1)
    rgl_report::error($sformatf(
                      "%s: cycle %0d: no answer; L0P_FAIL of %s first on irq in cycle %0d, expected %0d (request sent in cycle %0d in an x%0d flit, abandoned in start + L0P_ABANDON_LIMIT %0d = %0d)",
                      what,
                      t_sent + abandon + 1,
                      rgl_ref_model::inst(
                          i
                      ),
                      l0p_irq_rise[i],
                      t_sent + abandon + 1,
                      t_sent,
                      w,
                      abandon,
                      t_sent + abandon
                      ));
  if (!l0p_both_at(c))
    rgl_report::error($sformatf("%s: width changed although no answer was sent", what));
  l0p_out[i] = L0P_OUT_ABANDONED;
  l0p_expect_status(c, what);
  l0p_expect_counts(0, 0, i == 0, 0, 0, i == 1, what);
endtask

// L0P ABANDON AROUND A SWITCH
// One end (x) changes the width, and while the other end (y) follows, y
// requests a third width from a chosen cycle before the first beat of its
// own switch flit, as predicted from its announcement. The request is
// written back to back from then until just after the switch (a request
// while a change is in progress is rejected locally, which is no concern
// here), so it is sent in the first flit y can put it in: the last flits at
// the old width or the first at the new one, by the offset. x answers no
// request in time (L0P_ACK_LIMIT 1), so y must abandon in exactly send +
// L0P_ABANDON_LIMIT, send being the cycle the last beat of the request's
// flit is on phy_tx at whatever width that flit had, seen on irq one cycle
// later. The rounds go
// through every ordered pair of widths, with the ends taking turns and
// several offsets for each pair.
int tm_probes_sent;
int tm_probes_missed;
int tm_probe_at[3];  // sent before y's switch, in its switch flit, after it
int tm_probe_last_old;  // sent in the last flit before y's switch

task test_timers_l0p_switch();
  int seq[$], from, x, y, u, r, bo, offs[$];
  if (TB_SMALL) seq = '{2, 1, 0, 1, 2, 0};
  else seq = '{1, 0, 2, 0, 3, 1, 2, 1, 3, 2, 3, 0};
  if (max_cycles < 800000) max_cycles = 800000;
  fork
    l0p_irq_watch();
  join_none
  err_seed_channels(199);
  bring_up(xt_plusarg_int("delay", $urandom_range(8, 60)));
  set_traffic(60, 10, 1, 64, 100, -1);
  src[0].enable = 1;
  src[1].enable = 1;
  tm_log_start();
  wait_cycles(100);
  r = 0;
  foreach (seq[k]) begin
    from = l0p_code_of(model.tx_w[0]);
    bo = tb_beats_of(from);
    // offsets that put the request in the last flits before the switch, as
    // found on each build, and in the switch flit
    if (TB_SMALL) offs = '{bo + 8, 14, 13, 12, 11, 10, 9, 8, 4, 0};
    else offs = '{bo + 8, 8, 6, 4, 0};
    foreach (offs[o]) begin
      // a change away and back again, the probe on the way out
      x = r % 2;
      y = 1 - x;
      u = 0;
      while (u == from || u == seq[k]) u++;
      tm_probe_round(r, x, y, from, seq[k], u, offs[o]);
      r++;
      if (o + 1 < offs.size()) tm_settle_change(y, from, $sformatf("round %0d, back to %s", r - 1,
                                                                 l0p_x(from)));
    end
  end
  tm_log_on = 0;
  for (int i = 0; i < 2; i++) begin
    write_reg(i, `RGL_REG_INT_ENABLE, 0);
    write_reg(i, `RGL_REG_L0P_ACK_LIMIT, `RGL_DEF_L0P_ACK_LIMIT);
    write_reg(i, `RGL_REG_L0P_ABANDON_LIMIT, `RGL_DEF_L0P_ABANDON_LIMIT);
  end
  $display("RESULT L0p abandon around a switch: %0d rounds, %0d requests sent and their abandon checked to the cycle (%0d before the sender's switch, %0d of them in its last flit at the old width, %0d in its switch flit, %0d after it), %0d rounds with no request sent",
           r, tm_probes_sent, tm_probe_at[0], tm_probe_last_old, tm_probe_at[1], tm_probe_at[2],
           tm_probes_missed);
  if (tm_probes_sent < r / 2 || tm_probe_last_old == 0 || tm_probe_at[1] == 0)
    rgl_report::error($sformatf(
                      "case not reached: %0d of %0d requests around a switch sent, %0d of them in the last flit before the sender's switch and %0d in its switch flit, at least one of each expected",
                      tm_probes_sent,
                      r,
                      tm_probe_last_old,
                      tm_probe_at[1]
                      ));
  l0p_finish_traffic();
endtask

// a change requested by i to code c, with the other end answering by
// default, waited for without the outcome checks of l0p_change
task tm_settle_change(int i, int c, string what);
  write_reg(1 - i, `RGL_REG_L0P_ACK_LIMIT, `RGL_DEF_L0P_ACK_LIMIT);
  l0p_request(i, c, 0);
  l0p_wait_width(c, 4000, what);
  wait_cycles($urandom_range(40, 120));
endtask

task tm_probe_round(int r, int x, int y, int c, int t, int u, int off);
  int abandon, ka, kq, n_ann, w, k_sw;
  longint t_req, t_ann, t_sw, t_acc, t_sent, limit, sw_first;
  string what;
  abandon = 200 + (r * 7) % 23;
  what = $sformatf("round %0d: %s changes %s to %s, %s requests %s from %0d cycles before its switch",
                   r, rgl_ref_model::inst(x), l0p_x(c), l0p_x(t), rgl_ref_model::inst(y), l0p_x(u),
                   off);
  write_reg(x, `RGL_REG_L0P_ACK_LIMIT, 1);
  write_reg(y, `RGL_REG_L0P_ACK_LIMIT, `RGL_DEF_L0P_ACK_LIMIT);
  write_reg(y, `RGL_REG_L0P_ABANDON_LIMIT, abandon);
  n_ann = model.l0p_sent[y].size();
  t_req = now;
  l0p_request(x, t, 0);

  // y's switch flit, from its announcement
  limit = now + 3000;
  t_ann = -1;
  while (t_ann < 0 && now < limit) begin
    for (int k = n_ann; k < model.l0p_sent[y].size(); k++)
    if (model.l0p_sent[y][k][`RGL_L0P_OP] == `RGL_L0P_OP_ANNOUNCE) t_ann = model.l0p_sent_cycle[y][k];
    if (t_ann < 0) wait_cycles(1);
  end
  if (t_ann < 0) begin
    finish($sformatf("%s: no announcement of %s", what, rgl_ref_model::inst(y)));
    return;
  end
  t_sw = t_ann + 1 + 256 - tb_beats_of(c);
  while (now < t_sw - off) wait_cycles(1);

  // The request is written back to back until shortly after the switch, so
  // y takes it in the first cycle it can from the start. Writes after that
  // are rejected locally without touching the one in progress.
  t_acc = now;
  while (now < t_sw + 8) write_reg(y, `RGL_REG_L0P_REQUEST, {1'b1, 28'h0, 1'b0, 2'(u)});
  l0p_arm_irq(y, `RGL_INT_L0P_FAIL);
  l0p_wait_width(t, 4000, what);
  while (now < t_acc + abandon + 300) wait_cycles(1);

  kq = tm_sent_after(y, `RGL_L0P_OP_REQ, t_acc);
  if (kq < 0) begin
    tm_probes_missed++;
    rgl_report::info($sformatf("%s: no request sent for the writes from cycle %0d to %0d", what,
                               t_acc, t_sw + 8));
    return;
  end
  t_sent = model.l0p_sent_cycle[y][kq];
  w = tm_width_at(y, t_sent);
  ka = tm_sent_after(x, `RGL_L0P_OP_ACK, t_sent);
  if (ka < 0) ka = tm_sent_after(x, `RGL_L0P_OP_REJECT, t_sent);
  if (ka >= 0) begin
    rgl_report::error($sformatf(
                      "%s: cycle %0d: %s answered with L0P_ACK_LIMIT 1 (request sent in cycle %0d)",
                      what,
                      model.l0p_sent_cycle[x][ka],
                      rgl_ref_model::inst(
                          x
                      ),
                      t_sent
                      ));
    return;
  end
  tm_probes_sent++;

  // where the request went, by y's switch as seen on phy_tx
  sw_first = -1;
  for (int k = model.sw_cycle[y].size() - 1; k >= 0 && sw_first < 0; k--)
  if (model.sw_cycle[y][k] > t_req) sw_first = model.sw_cycle[y][k];
  if (sw_first < 0 || t_sent < sw_first) begin
    tm_probe_at[0]++;
    if (sw_first >= 0 && t_sent == sw_first - 1) tm_probe_last_old++;
  end else if (t_sent < sw_first + tb_beats_of(t)) tm_probe_at[1]++;
  else tm_probe_at[2]++;
  rgl_report::info($sformatf(
                   "%s: written from cycle %0d, sent in cycle %0d (x%0d flit; switch flit's first beat in %0d, predicted %0d), L0P_FAIL on irq from %0d",
                   what,
                   t_acc,
                   t_sent,
                   w,
                   sw_first,
                   t_sw,
                   l0p_irq_rise[y]
                   ));
  if (l0p_irq_rise[y] != t_sent + abandon + 1)
    rgl_report::error($sformatf(
                      "%s: cycle %0d: no answer; L0P_FAIL of %s first on irq in cycle %0d, expected %0d (request sent in cycle %0d in an x%0d flit, abandoned in start + L0P_ABANDON_LIMIT %0d = %0d)",
                      what,
                      t_sent + abandon + 1,
                      rgl_ref_model::inst(
                          y
                      ),
                      l0p_irq_rise[y],
                      t_sent + abandon + 1,
                      t_sent,
                      w,
                      abandon,
                      t_sent + abandon
                      ));
endtask

// REPLAY TIMER ACROSS WIDTHS
// Every flit of sender i is acknowledged, then i sends one new flit s, so
// its replay timer starts in the first share cycle of that flit's slot
// (Timers: a slot that sends a new flit while none is unacknowledged). Every
// copy of s is made uncorrectable at the partner p and the naks of p are
// lost on the way, so no acknowledgement makes progress and nothing but the
// timer resends s; REPLAY_LIMIT is 0 at i. An L0p change to the round's
// width is under way, and s is sent once i has sent its announcement and
// its echo, whose flits must not be lost, so the expiries run on across the
// switch of i.
// The timer expires in start + k REPLAY_TIMER for every k, and each time
// the first slot whose first share cycle is after the expiry starts the
// go-back-N, which resends s alone. A slot's first share cycle is 3 cycles
// (large) or 6 cycles (small) before its first beat, and the flits go back
// to back, so every slot of i is judged from phy_tx: the slot after each
// expiry must resend s and every other slot must not. The first expiry
// must also show on irq (INT_STATUS bit 3) in the cycle after it.
int tm_expiries;
int tm_expiries_crossed;
int tm_replay_bad;

task test_timers_replay_widths();
  int seq[$], from, i, tmr;
  if (TB_SMALL) seq = '{2, 1, 0, 1, 2, 0};
  else seq = '{1, 0, 2, 0, 3, 1, 2, 1, 3, 2, 3, 0};
  if (max_cycles < 600000) max_cycles = 600000;
  fork
    l0p_irq_watch();
  join_none
  err_seed_channels(201);
  bring_up(xt_plusarg_int("delay", $urandom_range(8, 60)));
  model.strict = 0;
  for (int k = 0; k < 2; k++) begin
    bl_set_limit(k, 0);
    write_reg(k, `RGL_REG_REPLAY_LIMIT, 0);
  end
  set_traffic(0, 0, 1, 8, 100, 0);
  tm_log_start();
  foreach (seq[k]) begin
    from = l0p_code_of(model.tx_w[0]);
    i = k % 2;
    tmr = 120 + (k * 37) % 97;
    tm_replay_round(k, i, from, seq[k], tmr);
  end
  tm_log_on = 0;
  $display("RESULT replay timer across widths: %0d expiries checked to the slot, %0d of them at another width than the start, %0d off the rule",
           tm_expiries, tm_expiries_crossed, tm_replay_bad);
  if (tm_expiries_crossed < seq.size())
    rgl_report::error($sformatf(
                      "case not reached: only %0d expiries at another width than the timer's start, %0d expected",
                      tm_expiries_crossed,
                      seq.size()
                      ));
  for (int k = 0; k < 2; k++) begin
    write_reg(k, `RGL_REG_INT_ENABLE, 0);
    write_reg(k, `RGL_REG_REPLAY_TIMER, `RGL_DEF_REPLAY_TIMER);
    write_reg(k, `RGL_REG_REPLAY_LIMIT, `RGL_DEF_REPLAY_LIMIT);
    bl_set_limit(k, `RGL_DEF_BAD_LIMIT);
  end
  set_traffic(20, 15, 1, 256, 80, 0);
  for (int k = 0; k < 2; k++) src[k].max_packets = src[k].generated + 100;
  run_traffic(max_cycles);
  drain(20000);
endtask

task tm_replay_round(int r, int i, int c, int t, int tmr);
  int p, s, n_sent;
  longint t0, t_end, limit;
  string what;
  p = 1 - i;
  what = $sformatf("round %0d: %s's flit lost, REPLAY_TIMER %0d, %s to %s", r,
                   rgl_ref_model::inst(i), tmr, l0p_x(c), l0p_x(t));
  xt_quiet(4000, what);
  write_reg(i, `RGL_REG_REPLAY_TIMER, tmr);
  l0p_arm_irq(i, `RGL_INT_REPLAY);
  wait_cycles(20);
  // The copies of s would take the L0p messages of i with them, so s goes
  // out once i has sent its announcement and its echo of the change.
  n_sent = model.l0p_sent[i].size();
  l0p_request(r % 4 < 2 ? i : p, t, 0);
  limit = now + 3000;
  while (!(tm_op_since(i, `RGL_L0P_OP_ANNOUNCE, n_sent) && tm_op_since(i, `RGL_L0P_OP_ECHO, n_sent))
         && now < limit)
    wait_cycles(1);
  s = model.tx_next_seq[i];
  phy.ch[i].target(rgl_channel::TGT_SEQ, 1000000, s);
  phy.ch[p].target(rgl_channel::TGT_NAK, 1000000);
  t0 = now;
  src[i].max_packets = src[i].generated + 1;
  src[i].enable = 1;
  limit = now + 2000;
  while (model.tx_next_seq[i] == s && now < limit) wait_cycles(1);
  src[i].enable = 0;
  if (model.tx_next_seq[i] == s) begin
    finish($sformatf("%s: flit %0d not sent", what, s));
    return;
  end
  l0p_wait_width(t, 4000, what);
  wait_cycles(3 * tmr + 100);
  t_end = now;
  tm_judge_replay(what, i, s, tmr, t0, t_end);
  phy.ch[0].target(rgl_channel::TGT_NONE, 0);
  phy.ch[1].target(rgl_channel::TGT_NONE, 0);
  xt_quiet(4000, $sformatf("%s, after the loss", what));
  write_reg(i, `RGL_REG_REPLAY_TIMER, `RGL_DEF_REPLAY_TIMER);
endtask

function bit tm_op_since(int i, int op, int from);
  for (int k = from; k < model.l0p_sent[i].size(); k++)
  if (model.l0p_sent[i][k][`RGL_L0P_OP] == op) return 1;
  return 0;
endfunction

function longint tm_first_share(int i, int k);
  return tm_cyc[i][k] - 16 / tm_w[i][k] + 1 - TB_SHARE_LAG;
endfunction

function bit tm_is_resend_of(int i, int k, int s);
  return tm_count[i][k] != 0 && tm_count[i][k] <= TB_PAY_WORDS && tm_seq[i][k] == 10'(s);
endfunction

function void tm_judge_replay(string what, int i, int s, int tmr, longint t0, longint t_end);
  int j0, k, n, bad, w0;
  longint start, e, sh;
  string who;
  who = rgl_ref_model::inst(i);
  j0 = -1;
  for (int j = 0; j < tm_cyc[i].size() && j0 < 0; j++)
  if (tm_cyc[i][j] >= t0 && tm_is_resend_of(i, j, s)) j0 = j;
  if (j0 < 0) begin
    rgl_report::error($sformatf("%s: new flit %0d of %s not logged", what, s, who));
    return;
  end
  start = tm_first_share(i, j0);
  w0 = tm_w[i][j0];
  k = 1;
  e = start + tmr;
  n = 0;
  bad = 0;
  if (l0p_irq_rise[i] != e + 1) begin
    bad++;
    rgl_report::error($sformatf(
                      "%s: cycle %0d: REPLAY of %s first on irq in cycle %0d, expected %0d (timer started in cycle %0d, the first share cycle of the x%0d slot of flit %0d, expiry in start + REPLAY_TIMER = %0d)",
                      what,
                      e + 1,
                      who,
                      l0p_irq_rise[i],
                      e + 1,
                      start,
                      w0,
                      s,
                      e
                      ));
  end
  for (int j = j0 + 1; j < tm_cyc[i].size() && tm_cyc[i][j] <= t_end; j++) begin
    sh = tm_first_share(i, j);
    if (sh > e) begin
      n++;
      if (tm_w[i][j] != w0) tm_expiries_crossed++;
      if (!tm_is_resend_of(i, j, s)) begin
        bad++;
        if (bad <= 3)
          rgl_report::error($sformatf(
                            "%s: cycle %0d: expiry %0d of %s's replay timer in cycle %0d (start %0d + %0d REPLAY_TIMER); expected the go-back-N resend of %0d in the first slot whose first share cycle is after it, the x%0d slot with first share cycle %0d, seen %s",
                            what,
                            sh,
                            k,
                            who,
                            e,
                            start,
                            k,
                            s,
                            tm_w[i][j],
                            sh,
                            tm_count[i][j] == 0 ? "a NOP" : $sformatf(
                                "flit %0d", tm_seq[i][j]
                            )
                            ));
      end
      k++;
      e = start + longint'(k) * tmr;
    end else if (tm_is_resend_of(i, j, s)) begin
      bad++;
      if (bad <= 3)
        rgl_report::error($sformatf(
                          "%s: cycle %0d: resend of %0d by %s in the x%0d slot with first share cycle %0d; expected none before the slot after expiry %0d in cycle %0d (start %0d + %0d REPLAY_TIMER)",
                          what,
                          sh,
                          s,
                          who,
                          tm_w[i][j],
                          sh,
                          k,
                          e,
                          start,
                          k
                          ));
    end
  end
  tm_expiries += n;
  tm_replay_bad += bad;
  rgl_report::info($sformatf(
                   "%s: timer started in cycle %0d at x%0d, %0d expiries judged, %0d off the rule",
                   what,
                   start,
                   w0,
                   n,
                   bad
                   ));
  if (n < 4)
    rgl_report::error($sformatf("%s: only %0d expiries judged, 4 expected", what, n));
endfunction
