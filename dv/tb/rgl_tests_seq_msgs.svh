// RECEIVER MESSAGE TESTS
// Included into class rgl_tests. The reference model judges, in every test,
// the held ranges and go-back-N naks that each receiver sends (rgl_ref_model,
// receiver message rules). The tests below lead B's receive sequencer into
// the cases where those rules are easiest to break, and fail as not reached
// unless the model judged them there.

// B's flits logged by the held-range monitor of rgl_tests_exact, as a list
// of the go-back-N naks sent from cycle from on
function string sm_gbn_naks(longint from);
  string t;
  t = "";
  foreach (xt_cyc[k])
  if (xt_cyc[k] >= from && xt_is_nak(k) && xt_msg[k][`RGL_NAK_GBN])
    t = {t, $sformatf(" %0d in cycle %0d,", xt_msg[k][`RGL_NAK_SEQ], xt_cyc[k])};
  return t == "" ? " none" : t;
endfunction

// SECOND GAP AFTER A FILLED ONE
// B holds A's flits behind two gaps: flit s is lost once and flit s + G in
// its first copy and its first resend, G being below the round trip (19
// flits on the large build, 5 on the small), so the resend of s arrives
// while s + G is still missing. It fills the first gap, and the commit point
// moves onto the second one while c + 1 stays held. Every flit that B sends
// from the last held range's send cycle plus HELD_REPEAT on, if it carries no
// nak, must carry a held range, in the flits right after the move as
// anywhere else. HELD_REPEAT of B is 1 in the first four rounds, where that
// is every flit without a nak, and 2, 5, 9, 12 and 16 (four rounds) in the
// others, where the move falls at another point of the interval each time.
// A software retraining before each round sets the delay from A to B to the
// base delay plus the round number modulo 4, so that on the small build the
// move falls in each cycle of B's flit period in turn. Each
// round must move the commit point onto a second gap and have a due flit
// judged within 64 cycles after the move.
task test_held_repeat_second_gap();
  int values[$], g, s, j0, k0, jumps, judged, delay;
  longint deadline;
  values = '{1, 1, 1, 1, 2, 5, 16, 12, 16, 9, 16, 16};
  g = TB_SMALL ? 5 : 19;
  delay = xt_plusarg_int("delay", 20);
  err_bring_up(delay, 3101);
  err_saturate(8, 256);
  wait_cycles(300);
  jumps = 0;
  judged = 0;
  foreach (values[v]) begin
    // a retraining sets the delay from A to B for the round
    if (v > 0) begin
      src[0].enable = 0;
      src[1].enable = 0;
      phy.ch[0].next_delay = delay + v % 4;
      write_reg(0, `RGL_REG_CONTROL, 1);
      deadline = now + 200;
      while (phy.ready && now < deadline) wait_cycles(1);
      wait_link(4000 * HD_BPF, $sformatf("the retraining before round %0d", v));
      src[0].enable = 1;
      src[1].enable = 1;
      wait_cycles(200);
    end
    write_reg(1, `RGL_REG_HELD_REPEAT, values[v]);
    wait_cycles(50);
    s  = (model.tx_next_seq[0] + 20) % TB_SEQ_MOD;
    j0 = model.st_rx_jumps[0];
    k0 = model.st_hr_jump_judged[1];
    phy.ch[0].tgt_list = '{s, (s + g) % TB_SEQ_MOD, (s + g) % TB_SEQ_MOD};
    phy.ch[0].target(rgl_channel::TGT_SEQS, 3);
    rgl_report::info($sformatf(
                     "round %0d: A's flits %0d (once) and %0d (twice) lost, HELD_REPEAT of B %0d",
                     v,
                     s,
                     (s + g) % TB_SEQ_MOD,
                     values[v]
                     ));
    deadline = now + 2000 * HD_BPF;
    while (model.st_rx_jumps[0] == j0 && now < deadline) wait_cycles(1);
    if (model.st_rx_jumps[0] == j0)
      rgl_report::error($sformatf(
                        "round %0d: case not reached, B's commit point never moved onto a second gap",
                        v));
    else jumps++;
    wait_cycles(100);
    if (model.st_hr_jump_judged[1] == k0)
      rgl_report::error($sformatf(
                        "round %0d: case not reached, no flit of B due to carry a held range was judged after the move in cycle %0d",
                        v,
                        model.hr_jump_at[0]
                        ));
    else judged++;
    phy.ch[0].target(rgl_channel::TGT_NONE, 0);
    err_pause(400 * HD_BPF);
  end
  write_reg(1, `RGL_REG_HELD_REPEAT, `RGL_DEF_HELD_REPEAT);
  err_finish_traffic(100, max_cycles);
  err_end_checks(0);
  $display(
      "RESULT second gap: %0d of %0d rounds moved B's commit point onto a second gap, %0d had a due flit judged after it (%0d in all, %0d held ranges missed)",
      jumps, values.size(), judged, model.st_hr_jump_judged[1], model.st_hr_missed[1]);
endtask

// GO-BACK-N NAK WHILE ONE IS OUTSTANDING
// B starts each round with HOLD_ROOM 511, so that it holds nothing, and
// every copy of A's flit s is made bad at B. The first flit after s is
// dropped with nothing held, and B names s in a go-back-N nak. The flits
// that follow it in the channel are dropped too, then a window of 16 beats
// is made bad, and HOLD_ROOM is set to 8 while the window arrives, so that
// no hold decision falls near the write. A's go-back-N from s then brings
// the flits after s, which B holds behind s (one of them, s + 30, lost once
// and naked selectively), until fewer than 8 slots are free; the flits after
// that are dropped. NAK_RETRY keeps its reset value and A sends posted
// packets only, so that its credits last. The nak of s stays outstanding,
// as s is neither held nor delivered, and the release pointer has not moved
// for less than NAK_RETRY cycles, so every drop in that time must give no
// second go-back-N nak (the reference model judges every one). Three
// rounds; each must have at least four drops at B so judged after the
// write. The loss of s then ends and the link drains.
task test_gbn_nak_outstanding();
  int rounds, s, c0, d0, delay;
  longint deadline, from, x;
  rounds = xt_plusarg_int("rounds", 3);
  delay = xt_plusarg_int("delay", 10);
  err_bring_up(delay, 3201);
  src[0].class_mask = 3'b001;
  xt_watch(1);
  err_saturate(8, 256);
  wait_cycles(300);
  for (int r = 0; r < rounds; r++) begin
    write_reg(1, `RGL_REG_HOLD_ROOM, 511);
    wait_cycles(20);
    s = (model.tx_next_seq[0] + 20) % TB_SEQ_MOD;
    d0 = model.st_rx_drop_new[0];
    from = now;
    phy.ch[0].tgt_list.delete();
    for (int k = 0; k < 60; k++) phy.ch[0].tgt_list.push_back(s);
    phy.ch[0].tgt_list.push_back((s + 30) % TB_SEQ_MOD);
    phy.ch[0].target(rgl_channel::TGT_SEQS, 61);
    rgl_report::info($sformatf(
                     "round %0d: every copy of A's flit %0d lost, and %0d once", r, s,
                     (s + 30) % TB_SEQ_MOD));
    deadline = now + 400 * HD_BPF;
    while (model.st_rx_drop_new[0] == d0 && now < deadline) wait_cycles(1);
    if (model.st_rx_drop_new[0] == d0) begin
      rgl_report::error($sformatf("round %0d: no flit dropped at B after the loss of %0d", r, s));
      break;
    end
    x = now;
    phy.ch[0].uncorrectable_flits(16);
    while (now < x + delay + 6) wait_cycles(1);
    write_reg(1, `RGL_REG_HOLD_ROOM, 8);
    c0 = model.st_gbn_drops[0];
    rgl_report::info($sformatf(
                     "round %0d: first drop at B in cycle %0d, HOLD_ROOM 8 from cycle %0d", r, x, now));
    deadline = now + 1200 * HD_BPF;
    while (model.st_gbn_drops[0] < c0 + 4 && now < deadline) wait_cycles(1);
    wait_cycles(40 * HD_BPF);
    rgl_report::info($sformatf(
                     "round %0d: %0d drops at B while its go-back-N nak was outstanding, B's go-back-N naks:%s",
                     r,
                     model.st_gbn_drops[0] - c0,
                     sm_gbn_naks(from)
                     ));
    if ($test$plusargs("sm_trace"))
      foreach (xt_cyc[k])
      if (xt_cyc[k] >= from && (xt_is_nak(k) || xt_is_held(k)))
        $display("TRACE B cycle %0d ack %0d msg %h", xt_cyc[k], xt_ack[k], xt_msg[k]);
    if (model.st_gbn_drops[0] < c0 + 4)
      rgl_report::error($sformatf(
                        "round %0d: case not reached, %0d drops at B while a go-back-N nak was outstanding and the retry not due, 4 needed",
                        r,
                        model.st_gbn_drops[0] - c0
                        ));
    phy.ch[0].target(rgl_channel::TGT_NONE, 0);
    phy.ch[0].tgt_list.delete();
    err_pause(1500 * HD_BPF);
  end
  xt_inst = -1;
  src[0].class_mask = 3'b111;
  err_finish_traffic(100, max_cycles);
  err_end_checks();
  $display(
      "RESULT go-back-N naks of B: %0d judged against an outstanding one, %0d early; %0d drops while one was outstanding",
      model.st_gbn_judged[1], model.st_gbn_early[1], model.st_gbn_drops[0]);
endtask
