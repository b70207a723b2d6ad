// ERROR-RECOVERY TESTS
// Included into class rgl_tests. Each test seeds the two channels' own error
// generators from a fixed value of its own and one draw of the simulator's
// generator, so the errors of a run depend only on the test and the
// simulator seed, and differ between seeds. Counter expectations come from the reference
// model's view of the flits on the PHY ports.

int unsigned err_cnt[2][`RGL_COUNTERS];

task err_seed_channels(int base);
  bit [63:0] mix;
  mix = 64'($urandom) << 24;
  phy.ch[0].seed((64'(base) * 2 + 1) ^ mix);
  phy.ch[1].seed((64'(base) * 2 + 2) ^ mix);
endtask

task err_read_counters();
  for (int i = 0; i < 2; i++)
    for (int k = 0; k < `RGL_COUNTERS; k++) read_counter(i, k, err_cnt[i][k]);
  for (int i = 0; i < 2; i++)
    rgl_report::info($sformatf(
                     "%s counters: tx %0d nop %0d rx %0d corrected %0d bad %0d dup %0d held %0d nak sent %0d rcvd %0d ignored %0d sel %0d gbn %0d expiries %0d retrains %0d link downs %0d gbn naks %0d",
                     rgl_ref_model::inst(
                         i
                     ),
                     err_cnt[i][`RGL_CNT_TX_FLITS],
                     err_cnt[i][`RGL_CNT_TX_NOPS],
                     err_cnt[i][`RGL_CNT_RX_FLITS],
                     err_cnt[i][`RGL_CNT_CORRECTED],
                     err_cnt[i][`RGL_CNT_BAD],
                     err_cnt[i][`RGL_CNT_DUPLICATES],
                     err_cnt[i][`RGL_CNT_HELD],
                     err_cnt[i][`RGL_CNT_NAK_SENT],
                     err_cnt[i][`RGL_CNT_NAK_RECEIVED],
                     err_cnt[i][`RGL_CNT_NAK_IGNORED],
                     err_cnt[i][`RGL_CNT_SEL_RESENDS],
                     err_cnt[i][`RGL_CNT_GBN_RESENDS],
                     err_cnt[i][`RGL_CNT_TIMER_EXPIRIES],
                     err_cnt[i][`RGL_CNT_RETRAINS],
                     err_cnt[i][`RGL_CNT_LINK_DOWNS],
                     err_cnt[i][`RGL_CNT_GBN_NAKS]
                     ));
endtask

function void err_expect(bit cond, string what);
  if (!cond) rgl_report::error(what);
endfunction

function void err_expect_eq(int i, int idx, string name, longint want);
  if (err_cnt[i][idx] != want)
    rgl_report::error($sformatf(
                      "%s: counter %s reads %0d, expected %0d",
                      rgl_ref_model::inst(
                          i
                      ),
                      name,
                      err_cnt[i][idx],
                      want
                      ));
endfunction

function void err_expect_ge(int i, int idx, string name, longint want);
  if (err_cnt[i][idx] < want)
    rgl_report::error($sformatf(
                      "%s: counter %s reads %0d, expected at least %0d",
                      rgl_ref_model::inst(
                          i
                      ),
                      name,
                      err_cnt[i][idx],
                      want
                      ));
endfunction

// RETRAINS: other requests plus the bad-flit retrains the receive watch
// predicted, and those it could not place for certain
function void err_expect_retrains(int i, int others);
  int lo, hi;
  lo = others + bl_watch.pred_log[i].size();
  hi = lo + bl_watch.pred_unsure[i].size();
  if (err_cnt[i][`RGL_CNT_RETRAINS] < lo || err_cnt[i][`RGL_CNT_RETRAINS] > hi)
    rgl_report::error($sformatf(
                      "%s: counter RETRAINS reads %0d, expected %0d%s (%0d bad-flit retrains)",
                      rgl_ref_model::inst(
                          i
                      ),
                      err_cnt[i][`RGL_CNT_RETRAINS],
                      lo,
                      hi != lo ? $sformatf(
                          " to %0d", hi
                      ) : "",
                      lo - others
                      ));
endfunction

task err_bring_up(int delay, int seed_base);
  err_seed_channels(seed_base);
  bring_up(delay);
  model.strict = 0;
endtask

task err_stop_errors();
  phy.ch[0].clear_errors();
  phy.ch[1].clear_errors();
endtask

// After the traffic has drained: every packet arrived (drain), the link
// stayed up, and the counters agree with the flits seen on the PHY ports.
task err_end_checks(bit no_retrain = 1);
  err_stop_errors();
  wait_cycles(700);
  err_read_counters();
  for (int i = 0; i < 2; i++) begin
    int d;
    d = 1 - i;  // direction received by instance i
    err_expect_eq(i, `RGL_CNT_LINK_DOWNS, "LINK_DOWNS", 0);
    if (no_retrain) err_expect_retrains(i, 0);
    err_expect_eq(i, `RGL_CNT_TX_FLITS, "TX_FLITS",
                  model.st_tx_new_since_reset[i] + model.st_tx_resend_since_reset[i]);
    err_expect_eq(i, `RGL_CNT_BAD, "BAD", model.st_rx_bad[d]);
    err_expect_eq(i, `RGL_CNT_CORRECTED, "CORRECTED", model.st_rx_corrected[d]);
    err_expect_eq(i, `RGL_CNT_NAK_SENT, "NAK_SENT", model.st_tx_naks[i]);
    err_expect_eq(i, `RGL_CNT_GBN_NAKS, "GBN_NAKS", model.st_tx_gbn_naks[i]);
    err_expect_eq(i, `RGL_CNT_NAK_RECEIVED, "NAK_RECEIVED", model.st_rx_naks[i]);
    // drained, so every new flit of the direction was delivered once
    err_expect_eq(i, `RGL_CNT_RX_FLITS, "RX_FLITS (new flits sent)",
                  model.st_tx_new_since_reset[d]);
    if (!model.rx_lost(d)) begin
      err_expect_eq(i, `RGL_CNT_RX_FLITS, "RX_FLITS", model.st_rx_payload_since_reset[d]);
      err_expect_eq(i, `RGL_CNT_DUPLICATES, "DUPLICATES", model.st_rx_dup[d]);
      err_expect_ge(i, `RGL_CNT_HELD, "HELD", model.st_rx_held[d]);
    end else
      rgl_report::info($sformatf(
                       "%s: receive sequence not followed to the end, RX_FLITS and DUPLICATES unchecked",
                       rgl_ref_model::inst(
                           i
                       )
                       ));
    // every flit sent was delivered once
    err_expect(
        model.st_rx_payload_since_reset[d] == model.st_tx_new_since_reset[d] || model.rx_lost(d),
        $sformatf(
        "direction %0d: %0d flits delivered in the model's receive sequence, %0d new flits sent",
        d,
        model.st_rx_payload_since_reset[d],
        model.st_tx_new_since_reset[d]
        ));
    err_expect(model.st_link_downs[i] == 0, $sformatf(
               "%s left the active state", rgl_ref_model::inst(i)));
  end
  for (int d = 0; d < 2; d++)
    err_expect(model.st_delivered[d] == src[d].generated, $sformatf(
               "direction %0d: %0d packets delivered of %0d sent",
               d,
               model.st_delivered[d],
               src[d].generated
               ));
  $display(
      "RESULT errors A to B: slips %0d dfe %0d xlane %0d uncorrectable %0d targeted %0d | B to A: slips %0d dfe %0d xlane %0d uncorrectable %0d targeted %0d",
      phy.ch[0].slips, phy.ch[0].dfe_bursts, phy.ch[0].xlane_bursts, phy.ch[0].uncorr_flits,
      phy.ch[0].tgt_hits, phy.ch[1].slips, phy.ch[1].dfe_bursts, phy.ch[1].xlane_bursts,
      phy.ch[1].uncorr_flits, phy.ch[1].tgt_hits);
  for (int d = 0; d < 2; d++)
    $display(
        "RESULT replay %s: bad %0d corrected %0d held %0d released %0d dup %0d dropped-new %0d on-arrival %0d corrected-latency-checked %0d of %0d wrap-resends %0d",
        d ? "B to A" : "A to B",
        model.st_rx_bad[d],
        model.st_rx_corrected[d],
        model.st_rx_held[d],
        model.st_rx_released[d],
        model.st_rx_dup[d],
        model.st_rx_drop_new[d],
        model.st_rx_on_arrival[d],
        model.st_rx_corr_checked[d],
        model.st_rx_corr_eligible[d],
        model.st_wrap_resends[d]
    );
endtask

task err_saturate(int lmin, int lmax);
  set_traffic(0, 0, lmin, lmax, 100, -1);
  src[0].enable = 1;
  src[1].enable = 1;
endtask

task err_finish_traffic(int extra, int limit);
  for (int k = 0; k < 2; k++) src[k].max_packets = src[k].generated + extra;
  run_traffic(limit);
  drain(20000);
endtask

task err_wait_until_seq(int d, int seq, int limit, string what);
  longint deadline;
  deadline = now + limit;
  while (model.tx_next_seq[d] != seq) begin
    if (now > deadline) finish($sformatf("%s: sequence %0d never reached", what, seq));
    wait_cycles(1);
  end
endtask

// Under saturation the hold backlog left by a replay never drains, so the
// sources pause until the receivers have caught up.
task err_pause(int k);
  src[0].enable = 0;
  src[1].enable = 0;
  wait_cycles(k);
  src[0].enable = 1;
  src[1].enable = 1;
endtask

task err_wait_hits(int d, int n, int limit, string what);
  longint deadline;
  deadline = now + limit;
  while (phy.ch[d].tgt_hits < n) begin
    if (now > deadline)
      finish($sformatf("%s: only %0d of %0d targeted flits seen", what, phy.ch[d].tgt_hits, n));
    wait_cycles(1);
  end
endtask

// FEC: only errors of at most one byte per interleave. Every flit must be
// good, nothing resent, and every corrected flit delivered on arrival keeps
// the exact Rx latency. The run stays strict: any bad flit, resend or gap is
// an error.
task test_fec_correctable();
  err_seed_channels(11);
  bring_up(24);
  model.strict = 1;
  for (int d = 0; d < 2; d++) begin
    phy.ch[d].correctable_only = 1;
    phy.ch[d].correctable_rate = 0.3;
  end
  set_traffic(0, 0, 8, 256, 100, 3000);
  run_traffic(max_cycles);
  drain(20000);
  err_end_checks();
  for (int d = 0; d < 2; d++) begin
    err_expect(model.st_rx_corrected[d] >= 500, $sformatf(
               "direction %0d: only %0d corrected flits", d, model.st_rx_corrected[d]));
    err_expect(model.st_rx_bad[d] == 0, $sformatf(
               "direction %0d: %0d bad flits from correctable errors", d, model.st_rx_bad[d]));
    err_expect(model.st_rx_corr_checked[d] >= 300, $sformatf(
               "direction %0d: only %0d corrected flits checked for exact Rx latency",
               d,
               model.st_rx_corr_checked[d]
               ));
    err_expect(model.st_rx_corr_checked[d] * 100 >= model.st_rx_corr_eligible[d] * 99, $sformatf(
               "direction %0d: %0d of %0d corrected flits delivered on arrival met the Rx latency",
               d,
               model.st_rx_corr_checked[d],
               model.st_rx_corr_eligible[d]
               ));
    $display("RESULT fec_correctable %s: %0d corrected flits, %0d at exact Rx latency",
             d ? "B to A" : "A to B", model.st_rx_corrected[d], model.st_rx_corr_checked[d]);
  end
endtask

// Random errors at 1E-6 with DFE and cross-lane bursts, some uncorrectable.
task test_ber_default();
  err_bring_up(30, 21);
  for (int d = 0; d < 2; d++) phy.ch[d].set_default_errors(1.0e-6, 1.0e-4, 1.0e-3);
  set_traffic(20, 15, 1, 256, 70, 4000);
  run_traffic(max_cycles);
  drain(20000);
  err_end_checks();
  for (int d = 0; d < 2; d++) begin
    err_expect(model.st_rx_bad[d] >= 1, $sformatf(
               "direction %0d: no uncorrectable flit in the run", d));
    err_expect(model.st_rx_corrected[d] >= 10, $sformatf(
               "direction %0d: only %0d corrected flits", d, model.st_rx_corrected[d]));
  end
endtask

// Uncorrectable flits at 1E-3 under saturating traffic: selective replay,
// held flits released in order.
task test_replay_uncorrectable();
  err_bring_up(40, 31);
  for (int d = 0; d < 2; d++) phy.ch[d].uncorr_rate = 1.0e-3;
  set_traffic(0, 0, 8, 256, 100, 12000);
  run_traffic(max_cycles);
  drain(20000);
  err_end_checks();
  for (int i = 0; i < 2; i++) begin
    int d;
    d = 1 - i;
    err_expect(model.st_rx_bad[d] >= 3, $sformatf(
               "direction %0d: only %0d bad flits", d, model.st_rx_bad[d]));
    err_expect(model.st_rx_held[d] >= 1, $sformatf("direction %0d: no flit held behind a bad one", d
               ));
    err_expect(model.st_rx_released[d] >= 1, $sformatf("direction %0d: no held flit released", d));
    err_expect_ge(1 - i, `RGL_CNT_SEL_RESENDS, "SEL_RESENDS", 1);
  end
endtask

// Goodput at an uncorrectable-flit rate of 1E-3 on a 175-cycle round trip.
// One run: an error-free window, then a window with errors, of the same
// saturating traffic (bodies of 8 to 256 words, m_rx_ready high). Goodput is
// body words delivered on m_rx per cycle.
// The 0.99 target is the large build's. The small build runs the same case
// on its own round trip of 44 flits, with windows of as many flits, and its
// figure is reported without a target. Both builds fail on a hang, a loss or
// an error-free window below 50 of the 59 words a flit carries per flit time.
task test_goodput();
  int window, delay, bpf;
  real peak;
  longint w0[2], w1[2];
  int nop0[2], nop1[2], lagn[2], lagn0[2], full1[2];
  longint lags[2], lags0[2];
  real clean[2], noisy[2], ratio[2];
  bpf = tb_beats_of(0);
  peak = real'(TB_PAY_WORDS) / bpf;
  if (!$value$plusargs("window=%d", window)) window = 10000 * bpf;
  // the watchdog's 60,000 cycles cover two windows of 10,000
  if (max_cycles < 2 * window + 40000) max_cycles = 2 * window + 40000;
  // channel 80 cycles each way; with the 3-cycle transmit and 4-cycle
  // receive pipelines of both ends the loop from a flit's departure to the
  // effect of its answer is 2 x 80 + 2 x 7 = 174 cycles
  // On the small build 44 flits take 176 cycles. Its Tx latency of 7 and Rx
  // latency of 9 from the first beat leave 72 cycles each way.
  delay = TB_SMALL ? 72 : 80;
  err_bring_up(delay, 41);
  err_saturate(8, 256);
  wait_cycles(1000);
  for (int d = 0; d < 2; d++) begin
    w0[d] = snk[1-d].words;
    nop0[d] = model.st_tx_nop[d];
    lags0[d] = model.st_ack_lag_sum[d];
    lagn0[d] = model.st_ack_lag_n[d];
  end
  wait_cycles(window);
  for (int d = 0; d < 2; d++) begin
    clean[d] = real'(snk[1-d].words - w0[d]) / window;
    nop0[d]  = model.st_tx_nop[d] - nop0[d];
    lags0[d] = model.st_ack_lag_sum[d] - lags0[d];
    lagn0[d] = model.st_ack_lag_n[d] - lagn0[d];
  end
  // the channel's rate is per beat
  for (int d = 0; d < 2; d++) phy.ch[d].uncorr_rate = 1.0e-3 / bpf;
  wait_cycles(1000);
  for (int d = 0; d < 2; d++) begin
    w1[d] = snk[1-d].words;
    nop1[d] = model.st_tx_nop[d];
    full1[d] = model.st_nop_window_full[d];
    lags[d] = model.st_ack_lag_sum[d];
    lagn[d] = model.st_ack_lag_n[d];
    model.st_ack_lag_max[d] = 0;
  end
  wait_cycles(window);
  for (int d = 0; d < 2; d++) begin
    noisy[d] = real'(snk[1-d].words - w1[d]) / window;
    nop1[d]  = model.st_tx_nop[d] - nop1[d];
    full1[d] = model.st_nop_window_full[d] - full1[d];
    lags[d]  = model.st_ack_lag_sum[d] - lags[d];
    lagn[d]  = model.st_ack_lag_n[d] - lagn[d];
  end
  err_stop_errors();
  for (int d = 0; d < 2; d++) begin
    ratio[d] = noisy[d] / clean[d];
    $display(
        "GOODPUT %0.4f %s (%0.3f body words/cycle with 1E-3 uncorrectable flits, %0.3f error-free, windows of %0d cycles, %0d bad flits)",
        ratio[d], d ? "B to A" : "A to B", noisy[d], clean[d], window, model.st_rx_bad[d]);
    $display(
        "RESULT goodput %s: NOP flits sent %0d error-free, %0d with errors (%0d of them while words waited and the window was full); acknowledgement behind the newest arrival by %0.1f flits on average error-free, %0.1f on average and at most %0d with errors",
        d ? "B to A" : "A to B", nop0[d], nop1[d], full1[d],
        real'(lags0[d]) / (lagn0[d] ? lagn0[d] : 1), real'(lags[d]) / (lagn[d] ? lagn[d] : 1),
        model.st_ack_lag_max[d]);
    if (TB_SMALL)
      $display("RESULT goodput %s on the small build: %0.4f of the error-free figure (no target)",
               d ? "B to A" : "A to B", ratio[d]);
    else
      err_expect(ratio[d] >= 0.99, $sformatf(
                 "direction %0d: goodput %0.4f of the error-free figure, below 0.99", d, ratio[d]));
    err_expect(model.st_rx_bad[d] >= 1, $sformatf(
               "direction %0d: case not reached, no uncorrectable flit in the window with errors", d));
    err_expect(clean[d] > 50.0 / bpf, $sformatf(
               "direction %0d: error-free run only %0.2f words/cycle of %0.2f, not saturated",
               d, clean[d], peak));
  end
  err_finish_traffic(0, 20000);
  err_end_checks();
endtask

// Release backlogs that end while flits arrive. Under saturating traffic
// flit s of B and its first resend are lost, so A holds the flits after s
// for about two round trips. Single flits of B are then lost, 16 or 17
// cycles apart, and each of their resends arrives while the flits held
// behind s are still being released. B's source then sends with gaps, so
// that the backlog drains while flits still arrive. A flit whose
// release-free arrival the ports show must meet R6, and the run must reach a
// flit that arrived after the end of the backlog that the release rate of
// full width gives but met a release still pending (the flit before it
// released and leaving m_rx in R3 or later).
task test_replay_release_end();
  int rounds, losses, bpf, s;
  rounds = cv_plusarg_int("rounds", 16);
  losses = cv_plusarg_int("losses", 8);
  bpf = tb_beats_of(0);
  err_bring_up(cv_plusarg_int("delay", 20), 161);
  // the lost resend is naked again soon, before the hold slots run out
  write_reg(0, `RGL_REG_NAK_RETRY, 16'(cv_plusarg_int("nak_retry", 40)));
  err_saturate(16, 128);
  wait_cycles(300);
  for (int r = 0; r < rounds; r++) begin
    // LONG HOLE
    src[1].gap_pct = 0;
    s = (model.tx_next_seq[1] + 8) % TB_SEQ_MOD;
    phy.ch[1].target(rgl_channel::TGT_SEQ, 2, s);
    err_wait_hits(1, 2 * (r + 1), 4000, $sformatf("flit %0d of B and its resend", s));

    // RESENDS DURING THE RELEASE
    for (int k = 0; k < losses; k++) begin
      phy.ch[1].uncorrectable_flits(bpf);
      wait_cycles((16 + k % 2) * bpf);
    end

    // DRAIN WITH ARRIVALS
    src[1].gap_pct = 60;
    wait_cycles(800);
  end
  src[1].gap_pct = 0;
  err_finish_traffic(20, max_cycles);
  err_end_checks();
  rgl_report::info($sformatf(
                   "B to A: %0d bad flits, %0d released, %0d delivered on arrival; %0d latency checks left out after a release, %0d of them not in R6",
                   model.st_rx_bad[1], model.st_rx_released[1], model.st_rx_on_arrival[1],
                   model.st_rx_after_release[1], model.st_rx_after_release_late[1]));
  err_expect(model.st_rx_bad[1] >= rounds * (losses + 2), $sformatf(
             "B to A: only %0d bad flits", model.st_rx_bad[1]));
  // The small build's release did not fall behind that end in this test, so
  // there the count is reported and not required.
  if (!TB_SMALL)
    err_expect(model.st_rx_after_release_late[1] >= 1,
               "case not reached: no flit after a backlog met a release still pending");
endtask

// A lane fails: it carries noise, then the PHY retrains both ends, with a
// different channel delay after training.
task test_lane_drop_retrain();
  int lane;
  lane = 5 % TB_LANES;
  err_bring_up(24, 51);
  set_traffic(10, 10, 1, 256, 90, -1);
  src[0].enable = 1;
  src[1].enable = 1;
  wait_cycles(1500);
  phy.ch[0].next_delay = 57;
  phy.ch[1].next_delay = 57;
  rgl_report::info($sformatf("lane %0d of A to B drops", lane));
  // noise for longer than the channel delay, so that noisy beats arrive
  // before the retraining empties the channel
  // noisy beats reach the receiver for 26 flit times on either build
  phy.lane_drop_retrain(0, lane, now, 24 + 26 * tb_beats_of(0));
  wait_cycles(1500);
  err_finish_traffic(500, max_cycles);
  err_end_checks();
  err_expect(phy.own_trainings == 1, "the PHY did not retrain after the lane drop");
  err_expect(model.st_rx_bad[0] >= 10, $sformatf(
             "only %0d bad flits from a noisy lane", model.st_rx_bad[0]));
  for (int i = 0; i < 2; i++) err_expect_ge(i, `RGL_CNT_GBN_RESENDS, "GBN_RESENDS", 1);
endtask

// Software retraining under traffic, with beats lost in the channel.
task test_retrain_beats_lost();
  int lost;
  err_bring_up(60, 61);
  set_traffic(0, 0, 8, 256, 100, -1);
  src[0].enable = 1;
  src[1].enable = 1;
  wait_cycles(1200);
  phy.ch[0].next_delay = 33;
  phy.ch[1].next_delay = 33;
  lost = phy.ch[0].dropped_beats + phy.ch[1].dropped_beats;
  write_reg(0, `RGL_REG_CONTROL, 32'h1);
  wait_cycles(1500);
  err_finish_traffic(300, max_cycles);
  lost = phy.ch[0].dropped_beats + phy.ch[1].dropped_beats - lost;
  err_end_checks(0);
  err_expect(lost >= 60, $sformatf("only %0d beats lost in the channel at the retraining", lost));
  err_expect_retrains(0, 1);
  err_expect_retrains(1, 0);
  for (int i = 0; i < 2; i++) err_expect_ge(i, `RGL_CNT_GBN_RESENDS, "GBN_RESENDS", 1);
  expect_reg(0, `RGL_REG_INT_STATUS, 32'h10, 32'h10, "INT_STATUS RETRAIN bit");
endtask

// A nak for a flit whose resend is in flight: flit s is lost, and the bad
// flit s+12 naks s again (NAK_RETRY 8) before the resend arrives. The second
// resend reaches the receiver as a duplicate.
task test_nak_resend_in_flight();
  int s, n;
  err_bring_up(40, 71);
  write_reg(1, `RGL_REG_NAK_RETRY, 8);
  err_saturate(8, 256);
  wait_cycles(400);
  s = (model.tx_next_seq[0] + 30) % TB_SEQ_MOD;
  phy.ch[0].target(rgl_channel::TGT_SEQ, 1, s);
  err_wait_hits(0, 1, 2000, "first loss");
  phy.ch[0].target(rgl_channel::TGT_SEQ, 1, (s + 12) % TB_SEQ_MOD);
  err_wait_hits(0, 2, 2000, "second loss");
  wait_cycles(600);
  n = model.resend_cnt[0][s];
  err_finish_traffic(200, max_cycles);
  err_end_checks();
  err_expect(n >= 2, $sformatf(
             "flit %0d resent %0d times, expected a second resend for the second nak", s, n));
  err_expect_ge(1, `RGL_CNT_DUPLICATES, "DUPLICATES", 1);
  err_expect_ge(0, `RGL_CNT_SEL_RESENDS, "SEL_RESENDS", 3);
endtask

// Sequence wrap inside a go-back-N: B holds nothing (HOLD_ROOM above the
// slot count), flit 1015 of A is lost, and the go-back-N resends run past
// 1023 to 0.
task test_wrap_in_gbn();
  err_bring_up(20, 81);
  write_reg(1, `RGL_REG_HOLD_ROOM, 511);
  err_saturate(8, 256);
  err_wait_until_seq(0, 990, 4000, "wrap_in_gbn");
  phy.ch[0].target(rgl_channel::TGT_SEQ, 1, 1015);
  err_wait_hits(0, 1, 2000, "loss of 1015");
  wait_cycles(800);
  err_finish_traffic(200, max_cycles);
  err_end_checks();
  err_expect(model.st_wrap_resends[0] >= 1, "no go-back-N resend ran from 1023 to 0");
  err_expect(model.st_rx_held[0] == 0, "the model held a flit with HOLD_ROOM 511");
  err_expect_eq(1, `RGL_CNT_HELD, "HELD", 0);
  err_expect_ge(1, `RGL_CNT_GBN_NAKS, "GBN_NAKS", 1);
  err_expect_ge(0, `RGL_CNT_GBN_RESENDS, "GBN_RESENDS", 9);
endtask

// Uncorrectable errors in B's flits whose link payload carries a new ack,
// a nak, and held ranges.
task test_lp_carrier_loss();
  int s;
  err_bring_up(30, 91);
  err_saturate(8, 256);
  wait_cycles(300);
  rgl_report::info("phase 1: flits carrying a new acknowledgement");
  phy.ch[1].target(rgl_channel::TGT_ACK, 6);
  err_wait_hits(1, 6, 1000, "ack flits");
  err_pause(800);
  rgl_report::info("phase 2: the flit carrying a nak");
  s = (model.tx_next_seq[0] + 20) % TB_SEQ_MOD;
  phy.ch[1].target(rgl_channel::TGT_NAK, 1);
  phy.ch[0].target(rgl_channel::TGT_SEQ, 1, s);
  err_wait_hits(0, 1, 1000, "loss for the nak");
  err_wait_hits(1, 7, 1000, "nak flit");
  wait_cycles(700);
  err_pause(1000);
  rgl_report::info("phase 3: flits carrying held ranges");
  s = (model.tx_next_seq[0] + 20) % TB_SEQ_MOD;
  phy.ch[1].target(rgl_channel::TGT_HELD, 2);
  phy.ch[0].target(rgl_channel::TGT_SEQ, 1, s);
  err_wait_hits(0, 2, 1000, "loss for the held range");
  err_wait_hits(1, 9, 1000, "held-range flits");
  wait_cycles(1500);
  err_finish_traffic(200, max_cycles);
  err_end_checks();
  err_expect(model.st_tx_naks[1] > model.st_rx_naks[0], $sformatf(
             "B sent %0d naks and A received %0d in good flits, one was corrupted",
             model.st_tx_naks[1],
             model.st_rx_naks[0]
             ));
  err_expect(model.st_tx_held_msgs[1] >= 3, $sformatf(
             "B sent only %0d held ranges", model.st_tx_held_msgs[1]));
endtask

// A packet spanning three flits whose middle flit is lost and resent.
// Bodies of 64 to 110 words: a packet that covers a whole flit spans exactly
// three flits.
task test_mid_flit_resend();
  int s, n;
  err_bring_up(30, 101);
  err_saturate(64, 110);
  wait_cycles(300);
  phy.ch[0].target(rgl_channel::TGT_MID, 1);
  err_wait_hits(0, 1, 1000, "middle flit");
  s = phy.ch[0].tgt_hit_seq;
  wait_cycles(600);
  n = s >= 0 ? model.resend_cnt[0][s] : 0;
  err_finish_traffic(200, max_cycles);
  err_end_checks();
  err_expect(n >= 1, $sformatf("middle flit %0d was not resent", s));
  err_expect_ge(0, `RGL_CNT_SEL_RESENDS, "SEL_RESENDS", 1);
endtask

// Flit s and its resend are both lost, and B's held ranges are lost too, so
// the replay timer's go-back-N resends flits that B already holds. They
// arrive as duplicates and every packet is still delivered once.
task test_double_loss_gbn();
  int s, n, n0;
  err_bring_up(30, 111);
  write_reg(0, `RGL_REG_REPLAY_TIMER, 250);
  write_reg(1, `RGL_REG_NAK_RETRY, 3000);
  err_saturate(8, 256);
  wait_cycles(300);
  s  = (model.tx_next_seq[0] + 20) % TB_SEQ_MOD;
  // counted over every copy of the number: with a fast recovery the number
  // can come round again before the count is read
  n0 = model.resend_total[0][s];
  phy.ch[1].target(rgl_channel::TGT_HELD, 100000);
  phy.ch[0].target(rgl_channel::TGT_SEQ, 2, s);
  err_wait_hits(0, 2, 2000, "flit and its resend");
  wait_cycles(1200);
  phy.ch[1].target(rgl_channel::TGT_NONE, 0);
  n = model.resend_total[0][s] - n0;
  err_finish_traffic(200, max_cycles);
  err_end_checks();
  err_expect(n >= 2, $sformatf("flit %0d resent %0d times, expected a resend and a go-back-N", s, n
             ));
  err_expect_ge(0, `RGL_CNT_TIMER_EXPIRIES, "TIMER_EXPIRIES", 1);
  err_expect_ge(0, `RGL_CNT_GBN_RESENDS, "GBN_RESENDS", 2);
  // the held copies that the go-back-N resends come back as duplicates
  err_expect_ge(1, `RGL_CNT_DUPLICATES, "DUPLICATES", 1);
endtask

// CHANNEL SELF-TEST (no DUT traffic): every correctable event decodes good
// with at least one byte corrected, every uncorrectable flit decodes bad, and
// the targeted modes find their flits.
task test_channel_selftest();
  rgl_channel ch;
  flit_t f, g;
  phy_vec_t a, b;
  bit good;
  int nc, eb;
  longint tb;
  ch = new("self-test channel");
  ch.seed(5);
  ch.set_delay(1);
  ch.correctable_only = 1;
  ch.correctable_rate = 1.0;
  for (int t = 0; t < 3000; t++) begin
    if (t == 1500) begin
      ch.clear_errors();
      ch.uncorr_rate = 1.0;
    end
    for (int w = 0; w < 64; w++) f[32*w+:32] = $urandom;
    f[1888+:6] = 6'($urandom_range(0, 59));
    f = rgl_flit_codec::protect(f);
    // one correctable event in one beat of the flit, at full width
    eb = (tb_beats_of(0) > 1) ? $urandom_range(0, tb_beats_of(0) - 1) : 0;
    for (int k = 0; k < tb_beats_of(0); k++) begin
      ch.tx_w = TB_LANES;
      ch.tx_b = k;
      ch.tx_last = k == tb_beats_of(0) - 1;
      ch.tx_flit = f;
      if (t < 1500) ch.correctable_rate = (k == eb) ? 1.0 : 0.0;
      a = rgl_flit_codec::flit_to_beat(f, TB_LANES, k);
      ch.push(tb, a, 1);
      ch.pull(tb + 1, b, good);
      tb++;
      if (!good) rgl_report::error($sformatf("self-test channel lost beat %0d", t));
      rgl_flit_codec::beat_to_flit(g, b, TB_LANES, k);
    end
    good = rgl_flit_codec::decode(g, nc);
    if (t < 1500 && (!good || g != f || nc == 0))
      rgl_report::error($sformatf(
                        "beat %0d: a correctable event gave good %b, %0d bytes corrected, flit %s",
                        t,
                        good,
                        nc,
                        g == f ? "restored" : "wrong"
                        ));
    if (t >= 1500 && good)
      rgl_report::error($sformatf("beat %0d: an uncorrectable flit decoded good", t));
  end
  // targeted modes on link payloads
  ch.clear_errors();
  f = '0;
  f[1888+:48] = {2'(`RGL_KIND_CTRL), 2'(`RGL_SUB_NAK), 18'h0, 10'd0, 10'd7, 6'd0};
  ch.target(rgl_channel::TGT_NAK, 1);
  if (!ch.target_hit_flit(f) || ch.target_hit_flit(f))
    rgl_report::error("nak target not hit exactly once");
  f[1888+:48] = {2'(`RGL_KIND_HELD), 10'd3, 10'd9, 10'd0, 10'd4, 6'd5};
  ch.target(rgl_channel::TGT_HELD, 1);
  if (!ch.target_hit_flit(f)) rgl_report::error("held-range target not hit");
  ch.target(rgl_channel::TGT_SEQ, 1, 4);
  if (!ch.target_hit_flit(f)) rgl_report::error("sequence target not hit");
  f[1888+:48] = {2'(`RGL_KIND_CTRL), 2'(`RGL_SUB_L0P), 3'(`RGL_L0P_OP_ECHO), 15'h0, 20'h0, 6'd0};
  ch.target(rgl_channel::TGT_L0P, 1, `RGL_L0P_OP_ECHO);
  if (!ch.target_hit_flit(f)) rgl_report::error("L0p echo target not hit");
  rgl_report::info($sformatf(
                   "channel self-test: %0d slips, %0d DFE and %0d cross-lane bursts, %0d uncorrectable flits",
                   ch.slips,
                   ch.dfe_bursts,
                   ch.xlane_bursts,
                   ch.uncorr_flits
                   ));
endtask

// The replay limit: every flit from A to B is lost on a noisy lane that the
// PHY does not notice, so A's replay timer (200 cycles) expires REPLAY_LIMIT
// times in a row without progress and A requests retraining, which also
// retrains the lane. B's bad-flit limit is turned off, because B receives
// nothing but bad flits for 800 cycles and more, so any limit up to 255
// would ask for retraining first.
task test_replay_limit_retrain();
  int base_req;
  longint deadline, t0;
  err_bring_up(20, 121);
  write_reg(0, `RGL_REG_REPLAY_TIMER, 200);
  bl_set_limit(1, 0);
  set_traffic(10, 10, 1, 256, 90, -1);
  src[0].enable = 1;
  src[1].enable = 1;
  wait_cycles(500);
  base_req = phy.requested_trainings;
  rgl_report::info("lane 3 of A to B carries noise until the next retraining");
  t0 = now;
  phy.ch[0].lane_drop(3, now + 100000);
  deadline = now + 4000;
  while (phy.requested_trainings == base_req && now < deadline) wait_cycles(1);
  err_expect(phy.requested_trainings == base_req + 1, "no retrain request within 4,000 cycles");
  // the replay limit takes REPLAY_LIMIT expiries of 200 cycles without
  // progress, which B's run of bad flits must span
  err_expect(bl_watch.max_run[1] * tb_beats_of(0) >= 200 * `RGL_DEF_REPLAY_LIMIT, $sformatf(
             "case not reached: longest run of bad flits at B %0d, %0d cycles of them or more intended",
             bl_watch.max_run[1],
             200 * `RGL_DEF_REPLAY_LIMIT
             ));
  err_expect(bl_watch.predicted(0, t0, now, 0) == 0 && bl_watch.predicted(1, t0, now, 0) == 0,
             "a bad-flit retrain was predicted before the replay limit was reached");
  wait_cycles(1500);
  err_finish_traffic(300, max_cycles);
  err_end_checks(0);
  err_expect(phy.requested_trainings == base_req + 1, $sformatf(
             "%0d retrain requests, expected 1", phy.requested_trainings - base_req));
  err_expect_eq(0, `RGL_CNT_RETRAINS, "RETRAINS", 1);
  err_expect_eq(1, `RGL_CNT_RETRAINS, "RETRAINS", 0);
  err_expect_ge(0, `RGL_CNT_TIMER_EXPIRIES, "TIMER_EXPIRIES", `RGL_DEF_REPLAY_LIMIT);
  err_expect_ge(0, `RGL_CNT_GBN_RESENDS, "GBN_RESENDS", 1);
  expect_reg(0, `RGL_REG_INT_STATUS, 32'h18, 32'h18, "INT_STATUS REPLAY and RETRAIN bits");
  expect_reg(1, `RGL_REG_INT_STATUS, 32'h10, 32'h00, "INT_STATUS RETRAIN bit of B");
endtask

// Everything at once, with client backpressure: BER 1E-5, DFE and
// cross-lane bursts, uncorrectable flits at 3E-3, a lane drop with
// retraining and a software retraining, NAK_RETRY 100 at both ends. The
// lane drop can give A a run of BAD_LIMIT bad flits before the PHY notices
// it, so A's retrain requests are those the receive watch predicts.
task test_error_mix();
  err_bring_up(45, 131);
  write_reg(0, `RGL_REG_NAK_RETRY, 100);
  write_reg(1, `RGL_REG_NAK_RETRY, 100);
  for (int d = 0; d < 2; d++) begin
    phy.ch[d].set_default_errors(1.0e-5, 2.0e-4, 1.0e-3);
    phy.ch[d].uncorr_rate = 3.0e-3;
  end
  set_traffic(10, 20, 1, 256, 60, -1);
  src[0].enable = 1;
  src[1].enable = 1;
  wait_cycles(2000);
  phy.ch[0].next_delay = 70;
  phy.ch[1].next_delay = 70;
  phy.lane_drop_retrain(1, 9, now, 90);
  wait_cycles(2000);
  write_reg(1, `RGL_REG_CONTROL, 32'h1);
  wait_cycles(2000);
  err_finish_traffic(300, max_cycles);
  err_end_checks(0);
  err_expect_retrains(0, 0);
  err_expect_retrains(1, 1);
  for (int d = 0; d < 2; d++)
    err_expect(model.st_rx_bad[d] >= 10, $sformatf(
               "direction %0d: only %0d bad flits", d, model.st_rx_bad[d]));
endtask

// Directed correctable errors where a wrong correction would hurt most: a
// byte of a prefix word (its length byte in three of four), a byte of the
// link payload, and three consecutive bytes anywhere, each in 150 flits per
// direction. Strict: every flit must be good and every packet framed right.
task test_fec_directed();
  rgl_channel::tgt_e modes[3] = '{
      rgl_channel::TGT_PFX,
      rgl_channel::TGT_LP,
      rgl_channel::TGT_BURST3
  };
  err_seed_channels(141);
  bring_up(24);
  model.strict = 1;
  // bodies of 8 words and more, so that every flit can keep the Rx latency
  set_traffic(0, 0, 8, 40, 100, -1);
  src[0].enable = 1;
  src[1].enable = 1;
  foreach (modes[m]) begin
    for (int k = 0; k < 150; k++) begin
      phy.ch[0].target(modes[m], 1);
      phy.ch[1].target(modes[m], 1);
      wait_cycles((1 + k % 3) * tb_beats_of(0));
    end
  end
  err_finish_traffic(200, max_cycles);
  err_end_checks();
  for (int d = 0; d < 2; d++) begin
    err_expect(phy.ch[d].tgt_hits >= 400, $sformatf(
               "direction %0d: only %0d flits corrupted", d, phy.ch[d].tgt_hits));
    err_expect(model.st_rx_corrected[d] >= 400, $sformatf(
               "direction %0d: only %0d corrected flits", d, model.st_rx_corrected[d]));
    err_expect(
        model.st_rx_corr_checked[d] * 100 >= model.st_rx_corr_eligible[d] * 95 &&
                   model.st_rx_corr_checked[d] >= 300,
        $sformatf(
        "direction %0d: %0d of %0d corrected flits delivered on arrival met the Rx latency",
        d,
        model.st_rx_corr_checked[d],
        model.st_rx_corr_eligible[d]
        ));
  end
endtask
