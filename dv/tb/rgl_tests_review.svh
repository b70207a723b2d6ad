// SECOND REVIEW AND CREDIT TESTS
// Directed tests for the cases of the second review of the plan and for the
// credit cases of the test plan. Included in class rgl_tests.

localparam int RV_NP_HDR = TB_SMALL ? `RGL_S_HDR_NP : `RGL_L_HDR_NP;
localparam int RV_HDR_TOTAL = TB_SMALL ?
    `RGL_S_HDR_P + `RGL_S_HDR_NP + `RGL_S_HDR_CPL + `RGL_S_HDR_SH :
    `RGL_L_HDR_P + `RGL_L_HDR_NP + `RGL_L_HDR_CPL + `RGL_L_HDR_SH;
localparam int RV_DATA_TOTAL = TB_SMALL ?
    `RGL_S_DATA_P + `RGL_S_DATA_NP + `RGL_S_DATA_CPL + `RGL_S_DATA_SH :
    `RGL_L_DATA_P + `RGL_L_DATA_NP + `RGL_L_DATA_CPL + `RGL_L_DATA_SH;
localparam int RV_FLAG_HDR = TB_SMALL ? `RGL_S_FLAG_HDR : `RGL_L_FLAG_HDR;
localparam int RV_FLAG_DATA = TB_SMALL ? `RGL_S_FLAG_DATA : `RGL_L_FLAG_DATA;

// PORT MONITOR
// Sampled at the rising edge, like the environment's own sample phase.
bit rv_mon_on;
bit rv_hist_on;
bit rv_np_hdr_check;  // accepted non-posted starts within the header pool
longint rv_retrain_cyc[2][$];
int rv_acc_cls[2][3];  // packet starts accepted on s_tx per class
int rv_np_waits[2];  // waits of a beat that starts NP with its flag set
int rv_np_wait_cycles[2];
int rv_np_wait_drop[2];
bit rv_np_waiting[2];
bit rv_np_flag_prev[2];
int rv_np_flag_rises[2];
int rv_count_hist[2][64];  // used-word counts of payload flits on phy_tx
bit rv_np_over_seen[2];

// FLIT LOSS HOOK
// Makes chosen payload flits of one transmitter uncorrectable in the channel:
// each target sequence number loses its next copies until its count runs out.
int rv_tgt_seq[$];
int rv_tgt_left[$];
int rv_tgt_lost[$];
longint rv_tgt_first[$];
longint rv_tgt_pass[$];
int rv_tgt_far[$];  // flits sent one hold size or more past it while it was missing

function int rv_plusarg_int(string name, int dflt);
  int v;
  if ($value$plusargs({name, "=%d"}, v)) return v;
  return dflt;
endfunction

task rv_start_monitor();
  if (rv_mon_on) return;
  rv_mon_on = 1;
  fork
    rv_monitor();
  join_none
endtask

task rv_monitor();
  forever begin
    @(posedge vif[0].clk);
    for (int i = 0; i < 2; i++) rv_sample(i);
  end
endtask

function void rv_sample(int i);
  bit [2:0] fl;
  bit np_start;
  int c;
  phy_vec_t p;
  flit_t f;
  rgl_lp_t lp;
  if (vif[i].rst_n !== 1'b1) begin
    rv_np_waiting[i]   = 0;
    rv_np_flag_prev[i] = 0;
    return;
  end
  if (vif[i].phy_retrain === 1'b1) rv_retrain_cyc[i].push_back(now);
  fl = vif[i].s_tx_credit_ready;
  if (fl[1] === 1'b1 && !rv_np_flag_prev[i]) rv_np_flag_rises[i]++;
  rv_np_flag_prev[i] = (fl[1] === 1'b1);

  // BEAT THAT STARTS A NON-POSTED PACKET
  np_start = 0;
  if (vif[i].s_tx_valid === 1'b1)
    for (int s = 0; s < TB_SEGS; s++)
    if (vif[i].s_tx_seg_valid[s] === 1'b1 && vif[i].s_tx_start[s] === 1'b1 &&
        vif[i].s_tx_class[2*s+:2] == `RGL_CLASS_NP)
      np_start = 1;
  if (rv_np_waiting[i] && fl[1] !== 1'b1 && link_quiet()) begin
    rv_np_wait_drop[i]++;
    rgl_report::error($sformatf(
                      "%s: non-posted flag fell while a beat that starts a non-posted packet waited on s_tx_ready",
                      rgl_ref_model::inst(
                          i
                      )
                      ));
  end
  if (vif[i].s_tx_valid === 1'b1 && vif[i].s_tx_ready === 1'b1) begin
    for (int s = 0; s < TB_SEGS; s++)
    if (vif[i].s_tx_seg_valid[s] === 1'b1 && vif[i].s_tx_start[s] === 1'b1) begin
      c = vif[i].s_tx_class[2*s+:2];
      if (c < 3) rv_acc_cls[i][c]++;
    end
    rv_np_waiting[i] = 0;
  end else if (np_start && fl[1] === 1'b1) begin
    if (!rv_np_waiting[i]) rv_np_waits[i]++;
    rv_np_wait_cycles[i]++;
    rv_np_waiting[i] = 1;
  end else rv_np_waiting[i] = 0;

  // The sender never holds more non-posted requests than the header pool
  // plus the releases the far client has given.
  if (rv_np_hdr_check && !rv_np_over_seen[i] &&
      rv_acc_cls[i][`RGL_CLASS_NP] > RV_NP_HDR + snk[1-i].np_pulses) begin
    rv_np_over_seen[i] = 1;
    rgl_report::error($sformatf(
                      "%s: %0d non-posted packets accepted on s_tx, but the far end advertises %0d headers and has released %0d",
                      rgl_ref_model::inst(
                          i
                      ),
                      rv_acc_cls[i][`RGL_CLASS_NP],
                      RV_NP_HDR,
                      snk[1-i].np_pulses
                      ));
  end

  if (rv_hist_on && vif[i].phy_tx_valid === 1'b1 && peek_tx_flit(i, f)) begin
    lp = rgl_flit_codec::lp(f);
    rv_count_hist[i][lp.count]++;
  end
endfunction

// the beat of cycle n is on phy_tx from the falling edge before its sample
task rv_loss_hook(int i);
  phy_vec_t p;
  flit_t f;
  rgl_lp_t lp;
  int d;
  forever begin
    @(negedge vif[0].clk);
    if (vif[i].rst_n !== 1'b1 || vif[i].phy_tx_valid !== 1'b1 || !phy.ready) continue;
    if (!peek_tx_flit(i, f)) continue;
    lp = rgl_flit_codec::lp(f);
    if (lp.count == 0 || lp.count > TB_PAY_WORDS) continue;
    foreach (rv_tgt_seq[k]) begin
      d = (int'(lp.seq) - rv_tgt_seq[k] + TB_SEQ_MOD) % TB_SEQ_MOD;
      if (d == 0 && rv_tgt_left[k] > 0) begin
        rv_tgt_left[k]--;
        rv_tgt_lost[k]++;
        if (rv_tgt_first[k] < 0) rv_tgt_first[k] = now;
        phy.ch[i].uncorrectable_flits(1);
        rgl_report::info($sformatf(
                         "loss hook: copy %0d of flit seq %0d from %s made uncorrectable",
                         rv_tgt_lost[k],
                         lp.seq,
                         rgl_ref_model::inst(
                             i
                         )
                         ));
      end else if (d == 0 && rv_tgt_lost[k] > 0 && rv_tgt_pass[k] < 0) begin
        rv_tgt_pass[k] = now;
        rgl_report::info($sformatf("loss hook: flit seq %0d let through", lp.seq));
      end else if (d >= TB_ROWS && d < TB_SEQ_MOD / 2 && rv_tgt_lost[k] > 0 && rv_tgt_pass[k] < 0)
        rv_tgt_far[k]++;
    end
  end
endtask

task rv_wait_idle_link(int k);
  wait_cycles(k);
  for (int d = 0; d < 2; d++)
    if (model.pending(d, 0) != 0 || !src[d].idle())
      rgl_report::error($sformatf("direction %0d not idle before the reset", d));
endtask

// until the non-posted flag of each chosen end has been clear for 300 cycles
// after non-posted packets were sent (data credits in flight also clear it
// for a while, header credits held by the far client keep it clear)
task rv_wait_np_clear(bit a, bit b, string why);
  longint deadline, clear_from[2];
  bit want[2];
  bit ok;
  want[0] = a;
  want[1] = b;
  clear_from = '{-1, -1};
  deadline = now + 30000;
  forever begin
    ok = 1;
    for (int i = 0; i < 2; i++) begin
      if (!want[i]) continue;
      if (vif[i].s_tx_credit_ready[1] === 1'b1 || rv_acc_cls[i][`RGL_CLASS_NP] == 0)
        clear_from[i] = -1;
      else if (clear_from[i] < 0) clear_from[i] = now;
      if (clear_from[i] < 0 || now < clear_from[i] + 300) ok = 0;
    end
    if (ok) break;
    if (now > deadline) finish(why);
    wait_cycles(1);
  end
endtask

function int rv_delivered();
  return model.st_delivered[0] + model.st_delivered[1];
endfunction

task rv_read(int i, bit [11:0] addr, output bit [31:0] v);
  bit e;
  apb_read(i, addr, v, e);
  if (e) rgl_report::error($sformatf("%s: PSLVERR reading 0x%03h", rgl_ref_model::inst(i), addr));
endtask

function bit [11:0] rv_cnt(int idx);
  return `RGL_REG_CNT_BASE + 12'(4 * idx);
endfunction

function void rv_expect(bit ok, string msg);
  if (!ok) rgl_report::error(msg);
endfunction

// CASE 1: HOLD-SLOT DISTANCE
// Flits 0, 100 and 200 of A lose their first copies while A sends at full rate
// behind them, so A reaches flits one hold-buffer size past a missing one. B
// must drop those (they would land in the missing flit's slot), and every
// packet must still arrive, in order, once. B's HOLD_ROOM is 0 by default, so
// the room test never drops a flit and only the distance rule keeps the
// missing flit's slot free.
task test_review_hold_distance();
  int n, losses, hold_room;
  bit [31:0] held, gbn;
  bit err;
  n = rv_plusarg_int("packets", 1500);
  losses = rv_plusarg_int("losses", 3);
  hold_room = rv_plusarg_int("hold_room", 0);
  rv_start_monitor();
  rv_tgt_seq = '{0, 100, 200};
  foreach (rv_tgt_seq[k]) begin
    rv_tgt_left.push_back(losses);
    rv_tgt_lost.push_back(0);
    rv_tgt_first.push_back(-1);
    rv_tgt_pass.push_back(-1);
    rv_tgt_far.push_back(0);
  end
  fork
    rv_loss_hook(0);
  join_none
  bring_up(rv_plusarg_int("delay", 87));
  model.strict = 0;
  if (hold_room >= 0) begin
    apb_write(1, `RGL_REG_HOLD_ROOM, hold_room, 4'hf, err);
    expect_reg(1, `RGL_REG_HOLD_ROOM, 32'h1ff, hold_room, "HOLD_ROOM");
    rgl_report::info($sformatf("B's HOLD_ROOM set to %0d", hold_room));
  end
  set_traffic(0, 0, 64, 256, 100, n);
  src[1].gap_pct = 90;
  src[1].len_min = 1;
  src[1].len_max = 16;
  src[1].max_packets = n / 10;
  run_traffic(max_cycles);
  drain(30000);
  foreach (rv_tgt_seq[k]) begin
    rgl_report::info($sformatf(
                     "flit seq %0d: %0d copies lost from cycle %0d, let through in cycle %0d, %0d flits sent %0d or more past it meanwhile",
                     rv_tgt_seq[k],
                     rv_tgt_lost[k],
                     rv_tgt_first[k],
                     rv_tgt_pass[k],
                     rv_tgt_far[k],
                     TB_ROWS
                     ));
    rv_expect(
        rv_tgt_left[k] == 0, $sformatf(
        "flit seq %0d: only %0d of %0d copies were lost", rv_tgt_seq[k], rv_tgt_lost[k], losses));
    rv_expect(rv_tgt_pass[k] >= 0, $sformatf(
              "flit seq %0d was never sent again after its lost copies", rv_tgt_seq[k]));
  end
  rv_expect(rv_tgt_far[0] + rv_tgt_far[1] + rv_tgt_far[2] > 0,
            "case not reached: A never sent a flit one hold-buffer size past a missing flit");
  for (int d = 0; d < 2; d++) begin
    rv_expect(model.st_link_downs[d] == 0, $sformatf(
              "%s left the active state %0d times", rgl_ref_model::inst(d), model.st_link_downs[d]
              ));
    rv_expect(model.st_delivered[d] == model.st_accepted_pkts[d], $sformatf(
              "direction %0d delivered %0d of %0d packets",
              d,
              model.st_delivered[d],
              model.st_accepted_pkts[d]
              ));
  end
  rv_expect(model.st_delivered[0] == n, $sformatf(
            "A to B delivered %0d of %0d packets", model.st_delivered[0], n));
  rv_read(1, rv_cnt(`RGL_CNT_HELD), held);
  rv_read(1, rv_cnt(`RGL_CNT_GBN_NAKS), gbn);
  rgl_report::info($sformatf("B counted %0d held flits and %0d go-back-N naks", held, gbn));
  rv_expect(held > 0, "B held no flit behind the lost ones (HELD is 0)");
  if (rv_tgt_far[0] + rv_tgt_far[1] + rv_tgt_far[2] > 0)
    rv_expect(gbn > 0,
              "B received flits one hold-buffer size past a missing one but sent no go-back-N nak");
endtask

// CASE 2: RESET OF ONE END ON AN IDLE LINK
// Every flit is acknowledged and only NOPs flow when one end is reset. The
// reset end pulses phy_retrain in the second cycle after reset, both ends
// retrain and init, and traffic flows again both ways. The reset alternates
// ends and its length and start cycle vary from round to round.
task test_review_reset_idle();
  int rounds, i, delay, bound, second;
  longint r, t_back;
  bit [31:0] base, v;
  int got, base_del[2];
  rounds = rv_plusarg_int("rounds", 6);
  second = rv_plusarg_int("second_reset", -1);
  delay  = rv_plusarg_int("delay", 40);
  bound  = 1000 + 4 * delay;
  rv_start_monitor();
  bring_up(delay);
  set_traffic(20, 15, 1, 128, 100, 200);
  run_traffic(max_cycles);
  drain(20000);
  for (int k = 0; k < rounds; k++) begin
    i = k % 2;
    rv_wait_idle_link(300 + 7 * k);
    rv_read(1 - i, rv_cnt(`RGL_CNT_LINK_DOWNS), base);
    reset_instance(i, (3 + 5 * k) % 17);
    r = release_cycle[i];
    // RETRAIN REQUEST
    wait_cycles(4);
    got = 0;
    for (int m = 0; m < rv_retrain_cyc[i].size(); m++)
    if (rv_retrain_cyc[i][m] >= r && rv_retrain_cyc[i][m] <= r + 6) begin
      got++;
      if (rv_retrain_cyc[i][m] != r + 1)
        rgl_report::error($sformatf(
                          "%s: phy_retrain high in cycle %0d, reset ended in cycle %0d (expected only in %0d)",
                          rgl_ref_model::inst(
                              i
                          ),
                          rv_retrain_cyc[i][m],
                          r,
                          r + 1
                          ));
    end
    rv_expect(got == 1, $sformatf(
              "%s: %0d cycles of phy_retrain within 6 cycles after reset ended in cycle %0d (expected one, in %0d)",
              rgl_ref_model::inst(
                  i
              ),
              got,
              r,
              r + 1
              ));
    // The partner can be reset too while the link comes back (+second_reset=N
    // cycles later); the counter checks then do not apply.
    if (second >= 0) begin
      wait_cycles(second);
      reset_instance(1 - i, 4);
    end
    // BACK UP
    wait_link(bound, $sformatf(
              "the reset of %s on an idle link (round %0d)", rgl_ref_model::inst(i), k));
    t_back = now;
    rgl_report::info(
        $sformatf("round %0d: link active on both ends %0d cycles after reset ended", k, t_back - r
        ));
    model.strict = 1;
    expect_reg(i, `RGL_REG_STATUS, 32'h3, `RGL_LINK_ACTIVE, "STATUS link state after its reset");
    expect_reg(1 - i, `RGL_REG_STATUS, 32'h3, `RGL_LINK_ACTIVE, "STATUS link state of the partner");
    if (second < 0) begin
      expect_reg(i, rv_cnt(`RGL_CNT_LINK_DOWNS), '1, 0, "LINK_DOWNS of the reset end");
      expect_reg(i, rv_cnt(`RGL_CNT_RETRAINS), '1, 0,
                 "RETRAINS of the reset end (the request after reset is not counted)");
      expect_reg(1 - i, rv_cnt(`RGL_CNT_LINK_DOWNS), '1, base + 1, "LINK_DOWNS of the partner");
      expect_reg(i, `RGL_REG_INT_STATUS, 32'h3, 32'h1,
                 "INT_STATUS LINK_UP and LINK_DOWN of the reset end");
      rv_read(1 - i, `RGL_REG_INT_STATUS, v);
      rv_expect(
          v[`RGL_INT_LINK_DOWN] == 1'b1, $sformatf(
          "%s: INT_STATUS LINK_DOWN not set after the partner's reset", rgl_ref_model::inst(1 - i)
          ));
      apb_write(1 - i, `RGL_REG_INT_STATUS, 32'h3, 4'hf, v[0]);
    end
    // TRAFFIC BOTH WAYS
    base_del[0] = model.st_delivered[0];
    base_del[1] = model.st_delivered[1];
    for (int s = 0; s < 2; s++) src[s].max_packets = src[s].generated + 100;
    run_traffic(max_cycles);
    drain(20000);
    for (int d = 0; d < 2; d++)
    rv_expect(model.st_delivered[d] - base_del[d] == 100, $sformatf(
              "round %0d: direction %0d delivered %0d of 100 packets after the reset",
              k,
              d,
              model.st_delivered[d] - base_del[d]
              ));
  end
endtask

// CASE 3: CLIENT PAUSE INSIDE A PACKET
// The sources pause for 1 to 4 cycles between beats of one packet and end
// beats partway through segments, so flits close short while a packet is open
// at many word positions. A quarter of the body words are zero. The model
// checks every flit's used-word count and words and every packet.
task test_review_mid_packet_pause();
  int n, distinct[2];
  bit [31:0] v;
  n = rv_plusarg_int("packets", 1500);
  rv_start_monitor();
  bring_up(rv_plusarg_int("delay", 30));
  rv_hist_on = 1;
  set_traffic(0, 50, rv_plusarg_int("len_min", 1), rv_plusarg_int("len_max", 256), rv_plusarg_int(
              "ready", 85), n);
  for (int i = 0; i < 2; i++) begin
    src[i].pause_open_pct = 50;
    src[i].pause_len_max = rv_plusarg_int("pause_max", 4);
    src[i].zero_pct = 25;
  end
  run_traffic(max_cycles);
  drain(20000);
  for (int i = 0; i < 2; i++) begin
    distinct[i] = 0;
    for (int c = 1; c < TB_PAY_WORDS; c++) if (rv_count_hist[i][c] != 0) distinct[i]++;
    rgl_report::info($sformatf(
                     "%s: %0d pauses inside packets; short payload flits with %0d different used-word counts of 58",
                     rgl_ref_model::inst(
                         i
                     ),
                     src[i].pauses,
                     distinct[i]
                     ));
    rv_expect(src[i].pauses >= 200, $sformatf(
              "%s paused inside a packet only %0d times", rgl_ref_model::inst(i), src[i].pauses));
    rv_expect(distinct[i] >= 40, $sformatf(
              "%s sent short payload flits with only %0d different used-word counts",
              rgl_ref_model::inst(
                  i
              ),
              distinct[i]
              ));
    rv_read(i, rv_cnt(`RGL_CNT_BAD), v);
    rv_expect(v == 0, $sformatf("%s counted %0d bad flits", rgl_ref_model::inst(i), v));
    rv_read(i, rv_cnt(`RGL_CNT_NAK_SENT), v);
    rv_expect(v == 0, $sformatf("%s sent %0d naks", rgl_ref_model::inst(i), v));
    rv_read(i, rv_cnt(`RGL_CNT_PROTOCOL_ERRORS), v);
    rv_expect(v == 0, $sformatf("%s counted %0d protocol errors", rgl_ref_model::inst(i), v));
    rv_expect(model.st_delivered[i] == n, $sformatf(
              "direction %0d delivered %0d of %0d packets", i, model.st_delivered[i], n));
  end
endtask

// CASE 4: A NON-POSTED BEAT WAITS AT THE FLAG'S LIMIT
// B's client withholds m_rx_np_done until A runs out of non-posted header
// credits, then releases one request at a time, so A's non-posted flag rises
// with just one worst-case charge available. A sends non-posted and
// completion packets in full beats, so its queue fills and beats wait on
// s_tx_ready. A waiting non-posted beat keeps its flag, and completions keep
// flowing throughout.
task test_review_flag_wait();
  longint deadline;
  int cpl0, del0, np0, rounds;
  rounds = rv_plusarg_int("rounds", 200);
  rv_start_monitor();
  bring_up(rv_plusarg_int("delay", 20));
  rv_np_hdr_check = 1;
  set_traffic(0, 0, 32, 256, 100, -1);
  src[0].class_mask = 3'b110;
  src[0].np_len_max = 2;
  src[0].enable = 1;
  snk[1].np_budget = 0;

  // NON-POSTED CREDITS RUN OUT
  rv_wait_np_clear(1'b1, 1'b0, "A's non-posted flag never stayed clear with every request held");
  rgl_report::info(
      $sformatf(
      "A's non-posted flag clear after %0d non-posted packets", rv_acc_cls[0][`RGL_CLASS_NP]));
  rv_expect(rv_acc_cls[0][`RGL_CLASS_NP] <= RV_NP_HDR, $sformatf(
            "A sent %0d non-posted packets with no release (pool %0d)",
            rv_acc_cls[0][`RGL_CLASS_NP],
            RV_NP_HDR
            ));
  rv_expect(rv_acc_cls[0][`RGL_CLASS_NP] > RV_NP_HDR - RV_FLAG_HDR - 8, $sformatf(
            "A's non-posted flag cleared after only %0d packets", rv_acc_cls[0][`RGL_CLASS_NP]));

  // COMPLETIONS PASS WHILE NON-POSTED WAITS
  cpl0 = rv_acc_cls[0][`RGL_CLASS_CPL];
  del0 = model.st_delivered[0];
  np0  = rv_np_flag_rises[0];
  wait_cycles(2000);
  rv_expect(rv_np_flag_rises[0] == np0,
            "A's non-posted flag rose although B's client released no request");
  rv_expect(rv_acc_cls[0][`RGL_CLASS_CPL] - cpl0 >= 100, $sformatf(
            "only %0d completions accepted in 2000 cycles while non-posted credits were out",
            rv_acc_cls[0][`RGL_CLASS_CPL] - cpl0
            ));
  rv_expect(model.st_delivered[0] - del0 >= 100, $sformatf(
            "only %0d packets delivered in 2000 cycles while non-posted credits were out",
            model.st_delivered[0] - del0
            ));

  // ONE RELEASE AT A TIME
  cpl0 = rv_acc_cls[0][`RGL_CLASS_CPL];
  np0  = rv_acc_cls[0][`RGL_CLASS_NP];
  for (int k = 0; k < rounds; k++) begin
    snk[1].np_budget++;
    wait_cycles(30);
  end
  rgl_report::info($sformatf(
                   "%0d single releases: %0d non-posted and %0d completion packets accepted; %0d non-posted beats waited with their flag set (%0d cycles)",
                   rounds,
                   rv_acc_cls[0][`RGL_CLASS_NP] - np0,
                   rv_acc_cls[0][`RGL_CLASS_CPL] - cpl0,
                   rv_np_waits[0],
                   rv_np_wait_cycles[0]
                   ));
  rv_expect(rv_acc_cls[0][`RGL_CLASS_NP] - np0 >= rounds / 2, $sformatf(
            "only %0d non-posted packets accepted after %0d releases",
            rv_acc_cls[0][`RGL_CLASS_NP] - np0,
            rounds
            ));
  rv_expect(rv_acc_cls[0][`RGL_CLASS_CPL] - cpl0 >= 100, $sformatf(
            "only %0d completions accepted during the single releases",
            rv_acc_cls[0][`RGL_CLASS_CPL] - cpl0
            ));
  rv_expect(rv_np_waits[0] > 0,
            "case not reached: no non-posted beat waited on s_tx_ready with its flag set");

  // DRAIN
  snk[1].np_budget = -1;
  drain(30000);
  rv_expect(model.st_delivered[0] == model.st_accepted_pkts[0], $sformatf(
            "A to B delivered %0d of %0d packets", model.st_delivered[0], model.st_accepted_pkts[0]
            ));
endtask

// CASE 5: CLIENTS THAT HOLD NON-POSTED REQUESTS
// Each client issues reads up to 96 outstanding, stores at most 64 of the
// partner's requests (a quarter of the non-posted header pool; 24 and 16 on
// the small build), answers each after a service time of up to 200 cycles
// and frees its entry, with a pulse of m_rx_np_done, only when the completion
// is accepted. m_rx_ready is high while the presented beat's requests fit in
// the store. No deadlock, and every packet arrives.
// With store_at_pool the store has room for the whole non-posted header pool
// and reads are limited only by the credit flag: the block must then never
// deliver more unreleased requests than the pool, so m_rx_ready never falls.
task test_review_np_deadlock(bit store_at_pool = 0);
  rgl_txn_client cl[2];
  int reads, last_del;
  longint last_change;
  reads = rv_plusarg_int("reads", 3000);
  rv_start_monitor();
  bring_up(rv_plusarg_int("delay", 30));
  rv_np_hdr_check = 1;
  for (int i = 0; i < 2; i++) begin
    cl[i] = new();
    cl[i].store_cap = store_at_pool ? RV_NP_HDR : RV_NP_HDR / 4;
    cl[i].tags = store_at_pool ? 1 << 30 : RV_NP_HDR * 3 / 8;
    cl[i].service_max = store_at_pool ? 400 : 200;
    cl[i].reads_left = reads;
    cl[i].writes_left = reads / 10;
    src[i].client = cl[i];
    snk[i].client = cl[i];
    src[i].gap_pct = 0;
    src[i].partial_pct = 10;
    src[i].enable = 1;
  end
  last_del = 0;
  last_change = now;
  while (!(cl[0].done() && cl[1].done() && src[0].idle() && src[1].idle() && model.pending(
      0, 0
  ) == 0 && model.pending(
      1, 0
  ) == 0)) begin
    if (rv_delivered() != last_del) begin
      last_del = rv_delivered();
      last_change = now;
    end
    if (now - last_change > 5000)
      finish($sformatf(
             "deadlock: no packet delivered for 5000 cycles; A: %s; B: %s",
             cl[0].describe(),
             cl[1].describe()
             ));
    wait_cycles(1);
  end
  wait_cycles(64);
  for (int i = 0; i < 2; i++) begin
    rgl_report::info($sformatf(
                     "%s client: %s; m_rx_ready low for a full store %0d cycles",
                     rgl_ref_model::inst(
                         i
                     ),
                     cl[i].describe(),
                     cl[i].store_stalls
                     ));
    rv_expect(cl[i].np_taken == cl[1-i].reads_issued, $sformatf(
              "%s took %0d requests, %s issued %0d",
              rgl_ref_model::inst(
                  i
              ),
              cl[i].np_taken,
              rgl_ref_model::inst(
                  1 - i
              ),
              cl[1-i].reads_issued
              ));
    rv_expect(
        cl[i].cpl_received == reads, $sformatf(
        "%s received %0d of %0d completions", rgl_ref_model::inst(i), cl[i].cpl_received, reads));
    rv_expect(
        cl[i].np_released == cl[i].np_taken, $sformatf(
        "%s released %0d of %0d requests", rgl_ref_model::inst(i), cl[i].np_released, cl[i].np_taken
        ));
    if (store_at_pool) begin
      rv_expect(cl[i].store_stalls == 0, $sformatf(
                "%s's client, with room for the whole non-posted header pool, had to hold m_rx_ready low for %0d cycles",
                rgl_ref_model::inst(
                    i
                ),
                cl[i].store_stalls
                ));
      rv_expect(cl[i].max_stored > RV_NP_HDR / 2, $sformatf(
                "case not reached: %s stored at most %0d requests",
                rgl_ref_model::inst(
                    i
                ),
                cl[i].max_stored
                ));
    end else
      rv_expect(cl[i].store_stalls > 0, $sformatf(
                "case not reached: %s's request store never filled", rgl_ref_model::inst(i)));
    rv_expect(model.st_delivered[i] == model.st_accepted_pkts[i], $sformatf(
              "direction %0d delivered %0d of %0d packets",
              i,
              model.st_delivered[i],
              model.st_accepted_pkts[i]
              ));
    rv_expect(model.st_link_downs[i] == 0, $sformatf(
              "%s left the active state", rgl_ref_model::inst(i)));
  end
endtask

// CASE 6: INIT FLITS STILL IN FLIGHT
// Both ends leave reset together with 87 cycles of delay each way, so each
// becomes active while the partner's init flits are still in the channel.
// The link comes up once and stays up, past INIT_TIMEOUT, with traffic.
task test_review_init_in_flight();
  int n;
  longint t_up;
  bit [31:0] v;
  n = rv_plusarg_int("packets", 800);
  rv_start_monitor();
  bring_up(rv_plusarg_int("delay", 87));
  t_up = now;
  set_traffic(20, 15, 1, 256, 70, n);
  run_traffic(max_cycles);
  drain(20000);
  while (now < t_up + `RGL_DEF_INIT_TIMEOUT + 1000) wait_cycles(1);
  for (int i = 0; i < 2; i++) begin
    rv_expect(model.st_link_downs[i] == 0, $sformatf(
              "%s sent init flits again after it became active (%0d times)",
              rgl_ref_model::inst(
                  i
              ),
              model.st_link_downs[i]
              ));
    expect_reg(i, rv_cnt(`RGL_CNT_LINK_DOWNS), '1, 0, "LINK_DOWNS");
    expect_reg(i, `RGL_REG_STATUS, 32'h3, `RGL_LINK_ACTIVE, "STATUS link state");
    rv_read(i, `RGL_REG_INT_STATUS, v);
    rv_expect(
        v[`RGL_INT_LINK_UP] == 1'b1 && v[`RGL_INT_LINK_DOWN] == 1'b0, $sformatf(
        "%s: INT_STATUS %h, expected LINK_UP set and LINK_DOWN clear", rgl_ref_model::inst(i), v));
    rv_expect(model.st_delivered[i] == n, $sformatf(
              "direction %0d delivered %0d of %0d packets", i, model.st_delivered[i], n));
  end
  rgl_report::info($sformatf("link up from cycle %0d to %0d without a link down", t_up, now));
endtask

// CREDITS: STALLED CONSUMER
// B's client holds m_rx_ready low from the start while A sends at full rate.
// A may fill B's ring up to the advertised pools and no further, then waits.
// Then m_rx_ready trickles, so the ring stays full while credits return a
// packet at a time, and at last it stays high: everything arrives and
// traffic resumes.
task test_credits_stalled_consumer();
  int size[8];
  longint deadline, quiet_from;
  longint data, hdr;
  int acc0;
  size[0] = TB_SMALL ? `RGL_S_HDR_P : `RGL_L_HDR_P;
  size[1] = TB_SMALL ? `RGL_S_DATA_P : `RGL_L_DATA_P;
  size[2] = TB_SMALL ? `RGL_S_HDR_NP : `RGL_L_HDR_NP;
  size[3] = TB_SMALL ? `RGL_S_DATA_NP : `RGL_L_DATA_NP;
  size[4] = TB_SMALL ? `RGL_S_HDR_CPL : `RGL_L_HDR_CPL;
  size[5] = TB_SMALL ? `RGL_S_DATA_CPL : `RGL_L_DATA_CPL;
  size[6] = TB_SMALL ? `RGL_S_HDR_SH : `RGL_L_HDR_SH;
  size[7] = TB_SMALL ? `RGL_S_DATA_SH : `RGL_L_DATA_SH;
  rv_start_monitor();
  bring_up(rv_plusarg_int("delay", 25));
  rv_np_hdr_check = 1;
  set_traffic(0, 10, rv_plusarg_int("len_min", 16), rv_plusarg_int("len_max", 256), 100, -1);
  snk[1].always_ready = 0;
  snk[1].ready_pct = 0;
  src[0].enable = 1;

  // RING FILLS
  deadline = now + 40000;
  quiet_from = -1;
  while (quiet_from < 0 || now < quiet_from + 300) begin
    if (vif[0].s_tx_credit_ready !== 3'b000) quiet_from = -1;
    else if (quiet_from < 0) quiet_from = now;
    if (now > deadline) finish("A's credit flags never all cleared with B's m_rx stalled");
    wait_cycles(1);
  end
  data = 0;
  hdr  = 0;
  for (int k = 0; k < model.exp_q[0].size(); k++) begin
    data += model.exp_q[0][k].len;
    hdr++;
  end
  rgl_report::info($sformatf(
                   "A's flags all clear: %0d packets, %0d body words outstanding to B (pools %0d headers, %0d data words)",
                   hdr,
                   data,
                   RV_HDR_TOTAL,
                   RV_DATA_TOTAL
                   ));
  rv_expect(model.st_delivered[0] == 0, "packets delivered with m_rx_ready low");
  for (int sel = 0; sel < 8; sel++) begin
    rv_expect(model.limit_at(0, sel, now) == 16'(size[sel]), $sformatf(
              "B's advertised limit for select %0d is %0d with nothing returned, the pool is %0d",
              sel,
              model.limit_at(
                  0, sel, now
              ),
              size[sel]
              ));
    rv_expect(model.cr_used[0][sel] <= size[sel], $sformatf(
              "A consumed %0d credits of select %0d, the pool is %0d",
              model.cr_used[0][sel],
              sel,
              size[sel]
              ));
  end
  rv_expect(data <= RV_DATA_TOTAL, $sformatf(
            "%0d body words outstanding, more than the data pools", data));
  // with every flag clear and nothing in flight, no pool holds one more
  // worst-case charge
  for (int pool = 0; pool < 4; pool++) begin
    int ah, ad;
    ah = size[2*pool] - int'(model.cr_used[0][2*pool]);
    ad = size[2*pool+1] - int'(model.cr_used[0][2*pool+1]);
    rv_expect(ah < RV_FLAG_HDR || ad < RV_FLAG_DATA, $sformatf(
              "every flag of A is clear, but pool %0d still holds %0d headers and %0d data words",
              pool,
              ah,
              ad
              ));
  end

  // STAYS STALLED
  acc0 = model.st_accepted_pkts[0];
  wait_cycles(2000);
  rv_expect(model.st_accepted_pkts[0] == acc0, $sformatf(
            "A accepted %0d packets with no credit returned", model.st_accepted_pkts[0] - acc0));
  rv_expect(vif[0].s_tx_credit_ready === 3'b000, "a credit flag of A rose with no credit returned");
  rv_expect(vif[1].m_rx_valid === 1'b1, "B does not present the stored packets on m_rx");

  // TRICKLE
  // m_rx_ready high in 3% of cycles, so the ring stays at its advertised
  // size while credits come back a packet at a time
  snk[1].ready_pct = 3;
  wait_cycles(rv_plusarg_int("trickle", 5000));
  rv_expect(model.st_accepted_pkts[0] > acc0, "A accepted nothing while m_rx_ready trickled");

  // RESUME
  acc0 = model.st_accepted_pkts[0];
  snk[1].always_ready = 1;
  deadline = now + 3000;
  while (vif[0].s_tx_credit_ready !== 3'b111) begin
    if (now > deadline) begin
      rgl_report::error(
          "A's credit flags did not all rise within 3000 cycles of m_rx_ready rising");
      break;
    end
    wait_cycles(1);
  end
  deadline = now + 10000;
  while (model.st_accepted_pkts[0] < acc0 + 300 && now < deadline) wait_cycles(1);
  rv_expect(model.st_accepted_pkts[0] >= acc0 + 300, $sformatf(
            "traffic did not resume: %0d packets accepted after m_rx_ready rose",
            model.st_accepted_pkts[0] - acc0
            ));
  drain(40000);
  rv_expect(model.st_delivered[0] == model.st_accepted_pkts[0], $sformatf(
            "A to B delivered %0d of %0d packets", model.st_delivered[0], model.st_accepted_pkts[0]
            ));
endtask

// CREDITS: NON-POSTED EXHAUSTED
// Both clients withhold m_rx_np_done, so each end runs out of non-posted
// header credits. The non-posted flags stay clear while posted and
// completion packets keep flowing both ways; after the releases the flags
// rise again and every packet arrives.
task test_credits_np_exhausted();
  longint deadline;
  int pc0[2], del0[2], rise0[2], np0[2];
  rv_start_monitor();
  bring_up(rv_plusarg_int("delay", 30));
  rv_np_hdr_check = 1;
  set_traffic(0, 10, 1, 64, 100, -1);
  for (int i = 0; i < 2; i++) begin
    src[i].np_len_max = 4;
    snk[i].np_budget = 0;
    src[i].enable = 1;
  end

  // NON-POSTED CREDITS RUN OUT
  rv_wait_np_clear(1'b1, 1'b1, "a non-posted flag never stayed clear with every request held");
  for (int i = 0; i < 2; i++) begin
    rgl_report::info($sformatf(
                     "%s: non-posted flag clear after %0d non-posted packets",
                     rgl_ref_model::inst(
                         i
                     ),
                     rv_acc_cls[i][`RGL_CLASS_NP]
                     ));
    pc0[i]   = rv_acc_cls[i][`RGL_CLASS_P] + rv_acc_cls[i][`RGL_CLASS_CPL];
    del0[i]  = model.st_delivered[i];
    rise0[i] = rv_np_flag_rises[i];
  end

  // POSTED AND COMPLETIONS FLOW
  wait_cycles(3000);
  for (int i = 0; i < 2; i++) begin
    rv_expect(
        rv_np_flag_rises[i] == rise0[i], $sformatf(
        "%s: non-posted flag rose with no m_rx_np_done from the partner", rgl_ref_model::inst(i)));
    rv_expect(rv_acc_cls[i][`RGL_CLASS_P] + rv_acc_cls[i][`RGL_CLASS_CPL] - pc0[i] >= 300,
              $sformatf(
              "%s accepted only %0d posted and completion packets in 3000 cycles without non-posted credits",
              rgl_ref_model::inst(
                  i
              ),
              rv_acc_cls[i][`RGL_CLASS_P] + rv_acc_cls[i][`RGL_CLASS_CPL] - pc0[i]
              ));
    rv_expect(model.st_delivered[i] - del0[i] >= 300, $sformatf(
              "direction %0d delivered only %0d packets in 3000 cycles without non-posted credits",
              i,
              model.st_delivered[i] - del0[i]
              ));
    np0[i] = rv_acc_cls[i][`RGL_CLASS_NP];
  end

  // RELEASE
  snk[0].np_budget = -1;
  snk[1].np_budget = -1;
  deadline = now + 2000;
  while ((vif[0].s_tx_credit_ready[1] !== 1'b1 || vif[1].s_tx_credit_ready[1] !== 1'b1) &&
         now < deadline)
    wait_cycles(1);
  wait_cycles(500);
  for (int i = 0; i < 2; i++)
    rv_expect(rv_acc_cls[i][`RGL_CLASS_NP] > np0[i], $sformatf(
              "%s sent no non-posted packet after the partner's releases", rgl_ref_model::inst(i)));
  drain(30000);
  for (int d = 0; d < 2; d++)
    rv_expect(model.st_delivered[d] == model.st_accepted_pkts[d], $sformatf(
              "direction %0d delivered %0d of %0d packets",
              d,
              model.st_delivered[d],
              model.st_accepted_pkts[d]
              ));
endtask

// the next n init flits of instance i with heard set are made uncorrectable
int rv_init_lost[2];
task rv_init_loss_hook(int i, int n);
  phy_vec_t p;
  flit_t f;
  rgl_lp_t lp;
  forever begin
    @(negedge vif[0].clk);
    if (rv_init_lost[i] >= n) continue;
    if (vif[i].rst_n !== 1'b1 || vif[i].phy_tx_valid !== 1'b1 || !phy.ready) continue;
    if (!peek_tx_flit(i, f)) continue;
    lp = rgl_flit_codec::lp(f);
    if (lp.count != `RGL_COUNT_INIT || lp.msg[`RGL_INIT_HEARD] != 1'b1) continue;
    phy.ch[i].uncorrectable_flits(1);
    rv_init_lost[i]++;
  end
endtask

// CASE 6 WITH LOST ANSWERS
// As above, and every init flit of B that says it has heard A is lost, so A
// can only become active on B's first non-init flit after B's init flits.
task test_review_init_lost_answers();
  int n;
  longint t_up;
  bit [31:0] v;
  n = rv_plusarg_int("packets", 600);
  rv_start_monitor();
  fork
    rv_init_loss_hook(1, 1000000);
  join_none
  model.strict = 0;
  bring_up(rv_plusarg_int("delay", 87));
  t_up = now;
  rgl_report::info($sformatf("link up with %0d of B's answering init flits lost", rv_init_lost[1]));
  rv_expect(rv_init_lost[1] > 0, "case not reached: B sent no init flit with heard set");
  model.strict = 1;
  set_traffic(20, 15, 1, 256, 70, n);
  run_traffic(max_cycles);
  drain(20000);
  while (now < t_up + `RGL_DEF_INIT_TIMEOUT + 1000) wait_cycles(1);
  for (int i = 0; i < 2; i++) begin
    rv_expect(model.st_link_downs[i] == 0, $sformatf(
              "%s sent init flits again after it became active (%0d times)",
              rgl_ref_model::inst(
                  i
              ),
              model.st_link_downs[i]
              ));
    expect_reg(i, rv_cnt(`RGL_CNT_LINK_DOWNS), '1, 0, "LINK_DOWNS");
    expect_reg(i, `RGL_REG_STATUS, 32'h3, `RGL_LINK_ACTIVE, "STATUS link state");
    rv_read(i, `RGL_REG_INT_STATUS, v);
    rv_expect(v[`RGL_INT_LINK_DOWN] == 1'b0, $sformatf(
              "%s: INT_STATUS %h has LINK_DOWN set", rgl_ref_model::inst(i), v));
    rv_expect(model.st_delivered[i] == n, $sformatf(
              "direction %0d delivered %0d of %0d packets", i, model.st_delivered[i], n));
  end
endtask
