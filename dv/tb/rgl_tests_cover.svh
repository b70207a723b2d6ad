// DIRECTED TESTS OF RARE CASES
// Each reaches one corner of the specification that the traffic tests do not
// and checks its outcome at the ports, counters and scoreboard.

function int cv_plusarg_int(string name, int dflt);
  int v;
  if ($value$plusargs({name, "=%d"}, v)) return v;
  return dflt;
endfunction

function void cv_expect(bit cond, string what);
  if (!cond) rgl_report::error(what);
endfunction

// sources stopped and every accepted packet delivered
task cv_quiet(int limit);
  longint deadline;
  src[0].enable = 0;
  src[1].enable = 0;
  deadline = now + limit;
  while (!(src[0].idle() && src[1].idle() && model.pending(
      0, 1
  ) == 0 && model.pending(
      1, 1
  ) == 0)) begin
    if (now > deadline) finish("cover tests: traffic did not drain before the directed event");
    wait_cycles(1);
  end
  wait_cycles(200);
endtask

// phy_link_up of instance i low for k cycles; with flush the lost link
// carries nothing. Each direction then loses a whole number of flits, so
// that its receiver stays in step: a flit of several beats goes on losing
// beats for up to its beat count less one more cycles with phy_link_up low.
task cv_link_lost(int i, int k, bit flush = 1);
  int lost[2], bpf[2], n;
  phy.set_link_up(i, 0);
  rgl_report::info($sformatf("phy_link_up of %s falls for %0d cycles", rgl_ref_model::inst(i), k));
  for (int d = 0; d < 2; d++) begin
    lost[d] = 0;
    bpf[d]  = 16 / model.tx_w[d];
  end
  n = 0;
  while (n < k || (flush && (lost[0] % bpf[0] != 0 || lost[1] % bpf[1] != 0))) begin
    @(negedge vif[0].clk);
    if (flush)
      for (int d = 0; d < 2; d++)
      if (n < k || lost[d] % bpf[d] != 0) begin
        lost[d] += phy.ch[d].in_flight();
        phy.ch[d].flush();
      end
    n++;
    if (n > k + 64) finish("cover tests: the lost beats did not come to whole flits");
  end
  phy.set_link_up(i, 1);
  rgl_report::info($sformatf(
                   "phy_link_up of %s rises after %0d cycles%s",
                   rgl_ref_model::inst(
                       i
                   ),
                   n,
                   flush ? $sformatf(
                       ", %0d and %0d beats lost A to B and B to A", lost[0], lost[1]
                   ) : ""
                   ));
endtask

// LINK LOST DURING INIT
// B loses phy_link_up while active, re-enters init, and loses it again while
// in init. Interface specification, link state: a fall of phy_link_up in any
// state takes the link down, and it enters init again when phy_ready is high,
// without a retrain request. Both ends come up, each leaves active once
// (LINK_DOWNS), and every packet is delivered once (scoreboard).
task test_cover_init_link_lost();
  int unsigned ld0[2], ld1[2], rt0[2], rt1[2];
  longint deadline;
  bit [31:0] v;
  bit e;
  // The loop of 2 x 120 cycles and both ends' pipelines fits the large
  // build's 256 replay rows. The small build's 64 rows last 256 cycles at
  // x4, so its channel is 100 cycles each way.
  bring_up(cv_plusarg_int("delay", TB_SMALL ? 100 : 120));
  set_traffic(20, 15, 1, 256, 100, -1);
  src[0].enable = 1;
  src[1].enable = 1;
  wait_cycles(600);
  cv_quiet(20000);
  for (int i = 0; i < 2; i++) begin
    read_counter(i, `RGL_CNT_LINK_DOWNS, ld0[i]);
    read_counter(i, `RGL_CNT_RETRAINS, rt0[i]);
  end
  cv_link_lost(1, 40);
  deadline = now + 3000;
  while (model.tx_state[1] != TXS_INIT) begin
    if (now > deadline) finish("B sent no init flit after its phy_link_up fell");
    wait_cycles(1);
  end
  wait_cycles(10);
  apb_read(1, `RGL_REG_STATUS, v, e);
  cv_expect(!e && v[1:0] == `RGL_LINK_INIT, $sformatf(
            "B STATUS link state %0d while sending init flits, expected init (%0d)",
            v[1:0],
            `RGL_LINK_INIT
            ));
  cv_link_lost(1, 40);
  wait_link(20000, "a fall of phy_link_up at B while in init");
  for (int k = 0; k < 2; k++) src[k].max_packets = src[k].generated + 150;
  run_traffic(max_cycles);
  drain(20000);
  wait_cycles(300);
  for (int i = 0; i < 2; i++) begin
    read_counter(i, `RGL_CNT_LINK_DOWNS, ld1[i]);
    read_counter(i, `RGL_CNT_RETRAINS, rt1[i]);
    cv_expect(
        ld1[i] - ld0[i] == 1, $sformatf(
        "%s left the active state %0d times, once expected", rgl_ref_model::inst(i), ld1[i] - ld0[i]
        ));
    cv_expect(rt1[i] == rt0[i], $sformatf(
              "%s requested %0d retrainings after a fall of phy_link_up, none expected",
              rgl_ref_model::inst(
                  i
              ),
              rt1[i] - rt0[i]
              ));
    expect_reg(i, `RGL_REG_STATUS, 32'h3, `RGL_LINK_ACTIVE, "STATUS link state at the end");
  end
  for (int d = 0; d < 2; d++)
    cv_expect(model.st_delivered[d] >= 150, $sformatf(
              "direction %0d delivered only %0d packets", d, model.st_delivered[d]));
endtask

// CREDIT FLAG HELD WHILE ITS POOL DROPS
// The link runs at x8, and A sends posted packets back to back, most beats
// starting one, faster
// than its flits carry them, so that its queue fills and s_tx_ready falls. B's client
// stops taking m_rx until A's posted flag clears, then takes everything until
// it is set again, round after round, so that the pools drop while beats
// wait; then A requests a retraining under the same traffic. A
// monitor at A's s_tx checks the interface specification's rule: once a beat
// is presented, every credit flag that is set stays set, with its pool, until
// the beat is accepted. The scoreboard checks each accepted packet's charge
// against the limits (the sender never exceeds its credits) and that every
// packet is delivered.
int cv_waits, cv_np_waits, cv_flag_losses;  // beats waiting, with flags set, flags lost

task cv_flag_monitor(int i);
  bit waiting;
  bit [2:0] held;
  bit [2:0] starts;
  forever begin
    @(posedge vif[i].clk);
    if (vif[i].rst_n !== 1'b1) begin
      waiting = 0;
      continue;
    end
    starts = 0;
    for (int s = 0; s < TB_SEGS; s++)
    if (vif[i].s_tx_seg_valid[s] && vif[i].s_tx_start[s] && vif[i].s_tx_class[2*s+:2] != 2'd3)
      starts[vif[i].s_tx_class[2*s+:2]] = 1;
    if (waiting && (held & ~vif[i].s_tx_credit_ready) != 0) begin
      cv_flag_losses++;
      rgl_report::error($sformatf(
                        "%s: credit flags %b presented with a beat, now %b while it waits",
                        rgl_ref_model::inst(
                            i
                        ),
                        held,
                        vif[i].s_tx_credit_ready
                        ));
      held = held & vif[i].s_tx_credit_ready;
    end
    if (vif[i].s_tx_valid === 1'b1 && vif[i].s_tx_ready !== 1'b1) begin
      if (!waiting) begin
        held = vif[i].s_tx_credit_ready;
        cv_waits++;
        if (starts != 0 && (starts & ~held) == 0) cv_np_waits++;
      end
      waiting = 1;
    end else waiting = 0;
  end
endtask

task test_cover_flag_wait_drop();
  int rounds, done;
  longint deadline;
  rounds = cv_plusarg_int("rounds", 2);
  bring_up(cv_plusarg_int("delay", 60));
  // at x8 a flit takes two cycles, so the queue fills and s_tx_ready falls
  l0p_change(0, 1, "to x8");
  fork
    cv_flag_monitor(0);
  join_none
  set_traffic(0, 0, cv_plusarg_int("len_min", 16), cv_plusarg_int("len_max", 48), 100, -1);
  src[0].class_mask = 3'b001;
  src[1].max_packets = 0;
  src[0].enable = 1;
  done = 0;
  for (int k = 0; k < rounds; k++) begin
    snk[1].always_ready = 0;
    snk[1].ready_pct = 0;
    deadline = now + 5000;
    while (vif[0].s_tx_credit_ready[`RGL_CLASS_P] === 1'b1) begin
      if (now > deadline) finish("A's posted flag stayed set with B's m_rx stopped");
      wait_cycles(1);
    end
    snk[1].always_ready = 1;
    snk[1].ready_pct = 100;
    deadline = now + 5000;
    while (vif[0].s_tx_credit_ready[`RGL_CLASS_P] !== 1'b1) begin
      if (now > deadline) finish("A's posted flag did not rise again with B's m_rx open");
      wait_cycles(1);
    end
    done++;
    wait_cycles($urandom_range(100, 300));
  end
  // retraining keeps the link active, so the flags of a waiting beat stay
  // set through it (the width returns to full)
  model.strict = 0;
  write_reg(0, `RGL_REG_CONTROL, 32'h1);
  wait_cycles(600);
  rgl_report::info($sformatf(
                   "%0d rounds and a retraining: %0d beats waited on s_tx_ready at A, %0d of them with their flags set",
                   done,
                   cv_waits,
                   cv_np_waits
                   ));
  src[0].max_packets = src[0].generated + 20;
  run_traffic(max_cycles);
  drain(20000);
  cv_expect(cv_np_waits > 0, "case not reached: no beat waited on s_tx_ready with its flag set");
  cv_expect(model.st_credit_checks[0] + model.st_credit_checks[1] > 0,
            "no credit charge was checked");
  cv_expect(model.st_delivered[0] >= 100, $sformatf(
            "A to B delivered only %0d packets", model.st_delivered[0]));
endtask

// SELECTIVE RESEND QUEUE FULL
// Naks and resends each take one flit, so the queue of 16 fills only when A
// sends its flits slower than B sends its naks. The directions are first made
// to differ in width with a change that completes in one direction only
// (interface specification, L0p: a transmitter whose echo has not taken
// effect sends the switch flit at the old width and announces again with the
// same epoch, and the abandon limit ends only a request still without an
// answer): A requests a narrow width and every announcement of B is
// corrupted, so A's transmitter switches and B's stays at full width,
// announcing again, for as long as the corruption lasts. A run of flits from
// A is then made uncorrectable. B holds the flits after them and sends a
// selective nak for each missing number, faster than A resends, so the queue
// fills and the rest are dropped and repeated by B's retry (a nak that finds
// the queue full is dropped, and the receiver's retry repeats it). The replay
// timer is set long so that only naks resend. Every lost flit is resent once:
// A's resends match its counter and number at least the lost flits, B counts
// no duplicate, there is no go-back-N, and the scoreboard delivers every
// packet once and in order. The corruption then stops, and B's next
// announcement completes the change.
task test_cover_sel_queue_full();
  int n, delay, code, bpf;
  int unsigned c0[2][`RGL_COUNTERS];
  int r0;
  longint deadline;
  n = cv_plusarg_int("lost", 24);
  delay = cv_plusarg_int("delay", 40);
  code = cv_plusarg_int("code", TB_SMALL ? 2 : 3);
  err_bring_up(delay, 141);
  set_traffic(40, 10, 1, 64, 100, -1);
  src[0].enable = 1;
  src[1].enable = 1;
  wait_cycles(100);
  cv_quiet(20000);

  // WIDTHS MADE TO DIFFER
  // every announcement of B is lost, so A's receiver never arms for it
  phy.ch[1].target(rgl_channel::TGT_L0P, 1000, `RGL_L0P_OP_ANNOUNCE);
  l0p_request(0, code, 0);
  deadline = now + 4000;
  while (model.tx_w[0] == TB_LANES) begin
    if (now > deadline) finish("A's transmitter did not switch width");
    wait_cycles(1);
  end
  wait_cycles(100);
  rgl_report::info($sformatf("phy_tx of A at x%0d, of B at x%0d", model.tx_w[0], model.tx_w[1]));
  cv_expect(
      model.tx_w[0] < model.tx_w[1], $sformatf(
      "case not reached: A at x%0d is not narrower than B at x%0d", model.tx_w[0], model.tx_w[1]));
  bpf = 16 / model.tx_w[0];

  // LOSS OF A RUN OF FLITS
  write_reg(0, `RGL_REG_REPLAY_TIMER, 16'hffff);
  write_reg(1, `RGL_REG_REPLAY_TIMER, 16'hffff);
  write_reg(1, `RGL_REG_NAK_RETRY, 16'(cv_plusarg_int("nak_retry", 800)));
  err_saturate(16, 128);
  wait_cycles(200);
  err_read_counters();
  c0 = err_cnt;
  r0 = model.st_tx_resend[0];
  phy.ch[0].uncorrectable_flits(n * bpf);
  rgl_report::info($sformatf("the next %0d flits from A are uncorrectable", n));
  // a few good flits after the run, so that B holds them and naks the gap
  // without running out of hold slots
  wait_cycles((n + 6) * bpf);
  src[0].enable = 0;
  wait_cycles(cv_plusarg_int("settle", 1200));
  cv_expect(model.tx_w[0] < model.tx_w[1], $sformatf(
            "case not reached: A at x%0d was not narrower than B at x%0d through the lost run",
            model.tx_w[0],
            model.tx_w[1]
            ));

  // B'S SWITCH COMPLETES
  phy.ch[1].target(rgl_channel::TGT_NONE, 0);
  deadline = now + 4000;
  while (model.tx_w[1] != model.tx_w[0]) begin
    if (now > deadline) finish("B's transmitter did not switch once its announcements got through");
    wait_cycles(1);
  end
  for (int k = 0; k < 2; k++) src[k].max_packets = src[k].generated + 20;
  run_traffic(max_cycles);
  drain(20000);
  err_stop_errors();
  wait_cycles(700);
  err_read_counters();
  rgl_report::info($sformatf(
                   "B bad %0d naks sent %0d; A naks received %0d ignored %0d selective resends %0d go-back-N %0d",
                   err_cnt[1][`RGL_CNT_BAD] - c0[1][`RGL_CNT_BAD],
                   err_cnt[1][`RGL_CNT_NAK_SENT] - c0[1][`RGL_CNT_NAK_SENT],
                   err_cnt[0][`RGL_CNT_NAK_RECEIVED] - c0[0][`RGL_CNT_NAK_RECEIVED],
                   err_cnt[0][`RGL_CNT_NAK_IGNORED] - c0[0][`RGL_CNT_NAK_IGNORED],
                   err_cnt[0][`RGL_CNT_SEL_RESENDS] - c0[0][`RGL_CNT_SEL_RESENDS],
                   err_cnt[0][`RGL_CNT_GBN_RESENDS] - c0[0][`RGL_CNT_GBN_RESENDS]
                   ));
  // the run of bad beats need not start at a flit's first beat
  cv_expect((err_cnt[1][`RGL_CNT_BAD] - c0[1][`RGL_CNT_BAD] == n) ||
                (err_cnt[1][`RGL_CNT_BAD] - c0[1][`RGL_CNT_BAD] == n + 1), $sformatf(
            "B counted %0d bad flits, %0d flits' worth of beats were made uncorrectable",
            err_cnt[1][`RGL_CNT_BAD] - c0[1][`RGL_CNT_BAD],
            n
            ));
  cv_expect(
      err_cnt[0][`RGL_CNT_SEL_RESENDS] - c0[0][`RGL_CNT_SEL_RESENDS] == model.st_tx_resend[0] - r0,
      $sformatf(
      "A counted %0d selective resends, %0d resends seen on phy_tx",
      err_cnt[0][`RGL_CNT_SEL_RESENDS] - c0[0][`RGL_CNT_SEL_RESENDS],
      model.st_tx_resend[0] - r0
      ));
  cv_expect(model.st_tx_resend[0] - r0 == err_cnt[1][`RGL_CNT_BAD] - c0[1][`RGL_CNT_BAD], $sformatf(
            "A resent %0d flits, B found %0d bad (each lost flit resent once expected)",
            model.st_tx_resend[0] - r0,
            err_cnt[1][`RGL_CNT_BAD] - c0[1][`RGL_CNT_BAD]
            ));
  cv_expect(err_cnt[0][`RGL_CNT_GBN_RESENDS] == c0[0][`RGL_CNT_GBN_RESENDS], $sformatf(
            "A made %0d go-back-N resends, only selective resends expected",
            err_cnt[0][`RGL_CNT_GBN_RESENDS] - c0[0][`RGL_CNT_GBN_RESENDS]
            ));
  cv_expect(err_cnt[1][`RGL_CNT_DUPLICATES] == c0[1][`RGL_CNT_DUPLICATES], $sformatf(
            "B received %0d duplicates: a flit was resent more than once",
            err_cnt[1][`RGL_CNT_DUPLICATES] - c0[1][`RGL_CNT_DUPLICATES]
            ));
endtask

// CROSSING REQUESTS FOR THE SAME WIDTH
// Both ends request the same width in one cycle, without and with the
// priority flag. Interface specification, L0p: two crossing requests for the
// same width both win, whatever their priority flags, the link changes once and
// each end counts its own request done. Both ends must end at the requested
// width, each count done and nothing rejected or abandoned, with last
// outcomes to match.
task test_cover_crossing_same_width();
  int codes[] = '{1, 2};
  bit prios[] = '{0, 1};
  int unsigned prev[2][3];
  int d[2][3];
  bit [31:0] v[2];
  bit e;
  string what;
  if (TB_SMALL) begin
    codes = '{1, 2};
    prios = '{0, 1};
  end
  bring_up(l0p_delay());
  l0p_read_counts();
  set_traffic(40, 10, 1, 128, 100, -1);
  src[0].enable = 1;
  src[1].enable = 1;
  wait_cycles(100);
  foreach (codes[k]) begin
    what = $sformatf("crossing requests for %s by both ends%s", l0p_x(codes[k]),
                     prios[k] ? " with priority" : "");
    prev = l0p_cnt;
    l0p_request_both(codes[k], prios[k], codes[k], prios[k]);
    l0p_wait_width(codes[k], 3000, what);
    wait_cycles(150);
    l0p_read_counts();
    for (int i = 0; i < 2; i++) begin
      for (int c = 0; c < 3; c++) d[i][c] = l0p_cnt[i][c] - prev[i][c];
      apb_read(i, `RGL_REG_L0P_STATUS, v[i], e);
    end
    rgl_report::info($sformatf(
                     "%s: A done %0d rejected %0d abandoned %0d outcome %0d; B done %0d rejected %0d abandoned %0d outcome %0d",
                     what,
                     d[0][0],
                     d[0][1],
                     d[0][2],
                     v[0][4:3],
                     d[1][0],
                     d[1][1],
                     d[1][2],
                     v[1][4:3]
                     ));
    cv_expect(d[0][0] == 1 && d[1][0] == 1 && d[0][1] == 0 && d[1][1] == 0, $sformatf(
              "%s: L0P_DONE rose by %0d at A and %0d at B, L0P_REJECTED by %0d and %0d; both ends done expected",
              what,
              d[0][0],
              d[1][0],
              d[0][1],
              d[1][1]
              ));
    for (int i = 0; i < 2; i++) begin
      cv_expect(d[i][2] == 0, $sformatf(
                "%s: %s counted %0d abandoned", what, rgl_ref_model::inst(i), d[i][2]));
      cv_expect(
          v[i][2:0] == 0 && v[i][6:5] == 2'(codes[k]) &&
                v[i][4:3] == (d[i][0] ? L0P_OUT_DONE : L0P_OUT_REJECTED),
          $sformatf(
          "%s: %s L0P_STATUS %h (state, outcome, width), expected idle, %s, %s",
          what,
          rgl_ref_model::inst(
              i
          ),
          v[i][6:0],
          d[i][0] ? "done" : "rejected",
          l0p_x(
              codes[k]
          )
          ));
      l0p_out[i] = v[i][4:3];
    end
    l0p_read_counts();
    l0p_change(0, 0, $sformatf("back to full width after %s", what));
    l0p_expect_counts(1, 0, 0, 0, 0, 0, "back to full width");
    wait_cycles(100);
  end
  l0p_finish_traffic();
  end_checks();
endtask
