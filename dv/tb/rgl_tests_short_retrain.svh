// SHORT RETRAININGS AT EVERY WIDTH
// Included into class rgl_tests. The first beat sent after phy_ready rises
// is beat 0 of a fresh flit (interface specification, PHY lanes), which the
// reference model checks on phy_tx after every rise. Here the trainings are
// shorter than the rest of a flit under way, at every width of the build,
// with BAD_LIMIT and REPLAY_LIMIT at 0, so a receiver put out of step is
// never brought back by a retrain request of the block.

int sr_stale_beats;  // beats the PHY model delivered from before a rise

// The PHY model lets a beat outlive a retraining that a test starts at a
// rising edge, and with a channel longer than the training that beat arrives
// after the rise. This test starts its retrainings through the PHY model's
// own retrain cycle instead, which empties the channel after the beat of
// that cycle has entered it. The guard fails the run should a beat sent
// before a rise still reach a receiver after it.
task sr_guard();
  longint low_at, sent;
  bit first[2];
  low_at = -1;
  forever begin
    @(posedge vif[0].clk);
    if (vif[0].phy_ready !== 1'b1) begin
      low_at = now;
      first[0] = 1;
      first[1] = 1;
      continue;
    end
    for (int i = 0; i < 2; i++)
    if (first[i] && phy.rx_valid[i]) begin
      first[i] = 0;
      sent = now - phy.ch[1-i].delay;
      if (sent <= low_at) begin
        sr_stale_beats++;
        rgl_report::error($sformatf(
                          "testbench: the PHY model delivered to %s in cycle %0d a beat sent in cycle %0d, before phy_ready rose in cycle %0d",
                          rgl_ref_model::inst(
                              i
                          ),
                          now,
                          sent,
                          low_at + 1
                          ));
      end
    end
  end
endtask

// n more packets delivered each way after a retraining
task sr_recover(string what, int n);
  int base[2];
  longint deadline;
  base[0]  = model.st_delivered[0];
  base[1]  = model.st_delivered[1];
  deadline = now + 8000;
  while (model.st_delivered[0] < base[0] + n || model.st_delivered[1] < base[1] + n) begin
    if (now > deadline)
      finish($sformatf(
             "%s: only %0d and %0d packets delivered in the 8,000 cycles after phy_ready rose, %0d each expected (bad flits framed by the receivers: A %0d, B %0d)",
             what,
             model.st_delivered[0] - base[0],
             model.st_delivered[1] - base[1],
             n,
             bl_watch.bad[0],
             bl_watch.bad[1]
             ));
    wait_cycles(1);
  end
endtask

// Each round brings the link to the width, then drops phy_ready for t
// cycles from the cycle after beat k of a flit of A or B (in turn), a few
// flits ahead. Rounds take k = 0 with t = 1 and with t = 2, then k and t
// drawn up to the beats of a flit plus the share lag, so that the rise comes
// before the last beat of the flit under way or of one whose share cycles
// began before the fall.
task test_short_retrain_widths();
  int rounds, delay, i, beats, wi, k, t, requests;
  int unfinished[2];
  longint start, rise;
  string what;
  rounds = cv_plusarg_int("rounds", 6);
  delay  = cv_plusarg_int("delay", $urandom_range(8, 40));
  if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 120000;
  err_bring_up(delay, 2301);
  fork
    sr_guard();
  join_none
  for (int j = 0; j < 2; j++) begin
    bl_set_limit(j, 0);
    write_reg(j, `RGL_REG_REPLAY_LIMIT, 0);
  end
  err_saturate(1, 256);
  wait_cycles(300);
  requests = phy.requested_trainings;

  // narrowest first
  for (int code = TB_NARROWEST; code >= 0; code--) begin
    beats = tb_beats_of(code);
    wi = rgl_ref_model::widx(tb_lanes_of(code));
    for (int r = 0; r < rounds; r++) begin
      what = $sformatf("retraining %0d at %s", r, l0p_x(code));
      if (!l0p_both_at(code))
        l0p_change(r % 2, code, $sformatf("change to %s before %s", l0p_x(code), what));
      wait_cycles($urandom_range(20, 120));
      i = r % 2;
      case (r % 3)
        0: begin
          k = 0;
          t = 1;
        end
        1: begin
          k = 0;
          t = 2;
        end
        default: begin
          k = $urandom_range(0, beats - 1);
          t = $urandom_range(1, beats + TB_SHARE_LAG - 1);
        end
      endcase
      for (int j = 0; j < 2; j++) unfinished[j] = model.st_rise_cut[j][wi];
      start = model.tx_first[i] + 3 * beats;
      phy.train_cycles = t;
      phy.retrain_at = start + k;
      rise = start + k + 1 + t;
      rgl_report::info($sformatf(
                       "%s: phy_ready low in cycles %0d to %0d, from the cycle after beat %0d of the flit of %s due in cycle %0d",
                       what,
                       start + k + 1,
                       rise - 1,
                       k,
                       rgl_ref_model::inst(
                           i
                       ),
                       start
                       ));
      while (now <= rise || !phy.ready) wait_cycles(1);
      sr_recover(what, 30);
      rgl_report::info($sformatf(
                       "%s: the link carries traffic again; flit unfinished at the rise on phy_tx of A %0d, of B %0d",
                       what,
                       model.st_rise_cut[0][wi] - unfinished[0],
                       model.st_rise_cut[1][wi] - unfinished[1]
                       ));
      if (phy.requested_trainings != requests)
        rgl_report::error($sformatf(
                          "%s: %0d retrain requests on phy_retrain with BAD_LIMIT and REPLAY_LIMIT at 0",
                          what,
                          phy.requested_trainings - requests
                          ));
      requests = phy.requested_trainings;
    end
  end
  phy.train_cycles = 48;

  // an announcement checks the flit index counted since the last rise
  l0p_change(0, 1, "change after the last retraining");

  // every packet once and in order, no bad flit, no retrain request
  err_finish_traffic(200, max_cycles);
  wait_cycles(300);
  err_read_counters();
  for (int j = 0; j < 2; j++) begin
    err_expect_eq(j, `RGL_CNT_BAD, "BAD", 0);
    err_expect_eq(j, `RGL_CNT_RETRAINS, "RETRAINS", 0);
    err_expect_eq(j, `RGL_CNT_LINK_DOWNS, "LINK_DOWNS", 0);
    err_expect_eq(j, `RGL_CNT_PROTOCOL_ERRORS, "PROTOCOL_ERRORS", 0);
    err_expect(bl_watch.bad[j] == 0, $sformatf(
               "%s framed %0d bad flits, as the block frames them", rgl_ref_model::inst(j),
               bl_watch.bad[j]));
    err_expect(model.st_delivered[j] == src[j].generated && model.st_dropped[j] == 0, $sformatf(
               "direction %0d: %0d packets delivered and %0d dropped of %0d sent",
               j,
               model.st_delivered[j],
               model.st_dropped[j],
               src[j].generated
               ));
  end
  for (int code = 0; code <= TB_NARROWEST; code++) begin
    wi = rgl_ref_model::widx(tb_lanes_of(code));
    $display(
        "RESULT short retrainings at %s: %0d rounds; phy_ready rose with a flit unfinished on phy_tx of A %0d times, of B %0d times",
        l0p_x(code), rounds, model.st_rise_cut[0][wi], model.st_rise_cut[1][wi]);
    for (int j = 0; j < 2; j++)
    if (tb_beats_of(code) > 1 && model.st_rise_cut[j][wi] == 0)
      rgl_report::error($sformatf(
                        "case not reached: phy_ready never rose with a flit of %s at %s unfinished",
                        rgl_ref_model::inst(
                            j
                        ),
                        l0p_x(
                            code
                        )
                        ));
  end
  $display(
      "RESULT short retrainings: first flits after a rise checked on phy_tx of A %0d, of B %0d; beats delivered from before a rise %0d",
      model.st_rise_checked[0], model.st_rise_checked[1], sr_stale_beats);
endtask
