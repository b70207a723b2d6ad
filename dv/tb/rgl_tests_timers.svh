// TIMERS ACROSS WIDTH CHANGES
// Included into class rgl_tests. Each timer whose start or action is a
// message being sent is checked to the cycle while L0p changes move the
// link among every width of the build. A message is sent in the cycle in
// which the last beat of its flit is on phy_tx_data, at whatever width
// (Timers), so these checks take the send cycle from the PHY port and never
// from the width.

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

// width code of a lane count: large x16 0 to x2 3, small x4 0 to x1 2
function int tm_wi(int lanes);
  return l0p_code_of(lanes);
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
  foreach (hrs[v]) tm_held_round(v, rxs[v], hrs[v], seq, delay, packets);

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

task tm_held_round(int v, int rx, int hr, const ref int seq[$], input int delay, int packets);
  int tx, s, h, base[2], taken[2], from, who;
  longint settle, t0, t1;
  tx = 1 - rx;
  xt_quiet(4000, $sformatf("before round %0d", v));
  write_reg(rx, `RGL_REG_HELD_REPEAT, hr);
  for (int d = 0; d < 2; d++) begin
    base[d]  = model.st_delivered[d];
    taken[d] = model.st_accepted_pkts[d];
  end

  // the hole: the second new flit of tx from now
  s = (model.tx_next_seq[tx] + 1) % TB_SEQ_MOD;
  phy.ch[tx].target(rgl_channel::TGT_SEQ, 1000000, s);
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

  // rx sends packets to tx while the widths change
  src[rx].gap_pct = 40;
  src[rx].len_min = 1;
  src[rx].len_max = 24;
  src[rx].max_packets = -1;
  src[rx].enable = 1;
  wait_cycles(delay + 4 * hr + 100);
  foreach (seq[k]) begin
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
  tm_judge_held(v, rx, hr, s, h, settle);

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
    wa = tm_wi(tm_w[rx][k]);
    wb = tm_wi(tm_w[rx][due]);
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
