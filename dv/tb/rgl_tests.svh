// TESTS
// Each test is selected by +test=NAME and ends in finish(), which prints the
// verdict line.
class rgl_tests extends rgl_env;
  function new(virtual rgl_port_if va, virtual rgl_port_if vb);
    super.new(va, vb);
  endfunction

  task run();
    int delay;
    if (!$value$plusargs("test=%s", test_name)) test_name = "clean_traffic";
    if (!$value$plusargs("packets=%d", packets))
      case (test_name)
        "clean_traffic": packets = 2000;
        "reset_a_mid_traffic", "reset_b_mid_traffic": packets = 1000;
        default: packets = 600;
      endcase
    void'($value$plusargs("max_cycles=%d", max_cycles));
    if ($test$plusargs("verbose")) rgl_report::verbose = 1;
    if (!$value$plusargs("delay=%d", delay)) delay = $urandom_range(3, 90);
    if ($test$plusargs("no_fec_check")) model.check_fec = 0;
    rgl_report::info($sformatf("test %s", test_name));
    fork
      clock_loop();
    join_none
    bl_start();
    case (test_name)
      "clean_traffic": test_clean(delay);
      "latency": test_latency(delay);
      "rx_rate": test_rx_rate();
      "reset_a_mid_traffic": test_reset_mid(0, delay);
      "reset_b_mid_traffic": test_reset_mid(1, delay);
      "apb_after_reset": test_apb_after_reset(delay);
      "tb_selftest": test_selftest();
      "fec_correctable": test_fec_correctable();
      "ber_default": test_ber_default();
      "replay_uncorrectable": test_replay_uncorrectable();
      "goodput": test_goodput();
      "lane_drop_retrain": test_lane_drop_retrain();
      "retrain_beats_lost": test_retrain_beats_lost();
      "nak_resend_in_flight": test_nak_resend_in_flight();
      "wrap_in_gbn": test_wrap_in_gbn();
      "lp_carrier_loss": test_lp_carrier_loss();
      "mid_flit_resend": test_mid_flit_resend();
      "double_loss_gbn": test_double_loss_gbn();
      "channel_selftest": test_channel_selftest();
      "replay_limit_retrain": test_replay_limit_retrain();
      "error_mix": test_error_mix();
      "fec_directed": test_fec_directed();
      "review_hold_distance": test_review_hold_distance();
      "review_reset_idle": test_review_reset_idle();
      "review_mid_packet_pause": test_review_mid_packet_pause();
      "review_flag_wait": test_review_flag_wait();
      "review_np_deadlock": test_review_np_deadlock();
      "review_init_in_flight": test_review_init_in_flight();
      "credits_stalled_consumer": test_credits_stalled_consumer();
      "credits_np_exhausted": test_credits_np_exhausted();
      "review_init_lost_answers": test_review_init_lost_answers();
      "review_np_store_at_pool": test_review_np_deadlock(1);
      "l0p_widths_a": test_l0p_widths(0);
      "l0p_widths_b": test_l0p_widths(1);
      "l0p_idle_slots": test_l0p_idle_slots();
      "l0p_crossing": test_l0p_crossing();
      "l0p_timeouts": test_l0p_timeouts();
      "l0p_corrupt": test_l0p_corrupt();
      "l0p_index_wrap": test_l0p_index_wrap();
      "l0p_during_replay": test_l0p_during_replay();
      "l0p_retrain_mid": test_l0p_retrain_mid();
      "l0p_latency": test_l0p_latency();
      "regs_map": test_regs_map();
      "regs_counters": test_regs_counters();
      "regs_retrain": test_regs_retrain();
      "regs_interrupts": test_regs_interrupts();
      "regs_collisions": test_regs_collisions();
      "regs_init_epoch": test_regs_init_epoch();
      "credits_update_loss": test_credits_update_loss();
      "cover_init_link_lost": test_cover_init_link_lost();
      "cover_flag_wait_drop": test_cover_flag_wait_drop();
      "cover_sel_queue_full": test_cover_sel_queue_full();
      "cover_crossing_same_width": test_cover_crossing_same_width();
      "ring_drain_arrival": test_ring_drain_arrival();
      "link_down_traffic": test_link_down_traffic();
      "link_down_held_beat": test_link_down_held_beat();
      "link_down_replay": test_link_down_replay();
      "link_down_gbn": test_link_down_gbn();
      "link_down_l0p": test_link_down_l0p();
      "retrain_random": test_retrain_random();
      "link_loss_mid_flit": test_link_loss_mid_flit();
      "three_gaps_lost_nak": test_three_gaps_lost_nak();
      "soak_1e2": test_soak_1e2();
      "rx_rate_after_stall": test_rx_rate_after_stall();
      "bad_limit_retrain": test_bad_limit_retrain();
      "bad_limit_link_lost_traffic": test_bad_limit_link_lost_traffic();
      "replay_timer_ack_start": test_replay_timer_ack_start();
      "replay_timer_new_start": test_replay_timer_new_start();
      "replay_timer_counters": test_replay_timer_counters();
      "replay_timer_write": test_replay_timer_write();
      "gbn_nak_later": test_gbn_nak_later();
      "resend_count_exit": test_resend_count_exit();
      "replay_held_gbn_retrain": test_replay_held_gbn_retrain();
      "replay_held_gbn_timer": test_replay_held_gbn_timer();
      "replay_held_random": test_replay_held_random();
      "replay_ack_held_resend": test_replay_ack_held_resend();
      "replay_nak_freed_ignored": test_replay_nak_freed_ignored();
      "held_repeat_spacing": test_held_repeat_spacing();
      "held_repeat_width": test_held_repeat_width();
      "l0p_request_after_switch": test_l0p_request_after_switch();
      "credits_exact_returns": test_credits_exact_returns();
      "reset_one_cycle_a": test_reset_one_cycle(0);
      "reset_one_cycle_b": test_reset_one_cycle(1);
      "bad_limit_consecutive": test_bad_limit_consecutive();
      "timers_across_widths": test_timers_across_widths();
      "timers_nak_retry": test_timers_nak_retry();
      "timers_l0p_widths": test_timers_l0p_widths();
      "timers_l0p_switch": test_timers_l0p_switch();
      "timers_replay_widths": test_timers_replay_widths();
      "replay_release_end": test_replay_release_end();
      "gbn_freed_dense": test_gbn_freed_dense();
      "timer_writes": test_timer_writes();
      "short_retrain_widths": test_short_retrain_widths();
      "held_repeat_second_gap": test_held_repeat_second_gap();
      "gbn_nak_outstanding": test_gbn_nak_outstanding();
      default: finish($sformatf("unknown test %s", test_name));
    endcase
    finish("");
  endtask

  task test_clean(int delay);
    bring_up(delay);
    set_traffic(20, 15, 1, 256, 70, packets);
    run_traffic(max_cycles);
    drain(20000);
    end_checks();
    for (int d = 0; d < 2; d++)
      if (model.st_delivered[d] < packets)
        rgl_report::error(
            $sformatf(
            "direction %0d delivered %0d of %0d packets", d, model.st_delivered[d], packets));
  endtask

  task test_latency(int delay);
    bring_up(delay);
    set_traffic(85, 5, 1, 48, 100, packets);
    run_traffic(max_cycles);
    drain(20000);
    for (int d = 0; d < 2; d++) begin
      if (model.st_on_accept[d] < 100)
        rgl_report::error($sformatf(
                          "direction %0d: only %0d packets checked for exact Tx latency (100 needed)",
                          d,
                          model.st_on_accept[d]
                          ));
      if (model.st_rx_checked[d] < 100)
        rgl_report::error($sformatf(
                          "direction %0d: only %0d flits checked for exact Rx latency (100 needed)",
                          d,
                          model.st_rx_checked[d]
                          ));
    end
  endtask

  task test_rx_rate();
    int window;
    real arrive[2], exact[2];
    if (!$value$plusargs("window=%d", window)) window = 2000;
    bring_up(20);
    set_traffic(0, 0, 8, 256, 100, -1);
    src[0].enable = 1;
    src[1].enable = 1;
    while (model.st_delivered[0] < 20 || model.st_delivered[1] < 20) wait_cycles(1);
    wait_cycles(300);
    model.win_lo = now + 1;
    model.win_hi = now + 1 + window;
    wait_cycles(window + 8);
    drain(20000);
    for (int d = 0; d < 2; d++) begin
      arrive[d] = real'(model.st_win_arrivals[d]) / window;
      exact[d]  = real'(model.st_win_checked[d]) / window;
      $display(
          "RESULT Rx rate %s: %0.4f flits/cycle delivered at the fixed latency, %0.4f flits/cycle arriving, over %0d cycles",
          d ? "B to A" : "A to B", exact[d], arrive[d], window);
      // one flit per beats-per-flit cycles at full width
      arrive[d] = arrive[d] * tb_beats_of(0);
      exact[d]  = exact[d] * tb_beats_of(0);
      if (arrive[d] < 0.95)
        rgl_report::error($sformatf(
                          "direction %0d: only %0.3f flits/cycle arrived, the Rx rate cannot be measured",
                          d,
                          arrive[d]
                          ));
      else if (exact[d] < arrive[d] - 0.002)
        rgl_report::error($sformatf(
                          "direction %0d: Rx kept %0.4f of %0.4f flits/cycle at the fixed latency",
                          d,
                          exact[d],
                          arrive[d]
                          ));
    end
  endtask

  task test_reset_mid(int i, int delay);
    int base[2];
    bring_up(delay);
    set_traffic(20, 15, 1, 256, 70, packets);
    src[0].enable = 1;
    src[1].enable = 1;
    while (model.st_delivered[0] + model.st_delivered[1] < packets / 2) wait_cycles(1);
    for (int k = 0; k < 2000 && !snk[1-i].parser.open; k++) wait_cycles(1);
    rgl_report::info($sformatf(
                     "%s has %s packet open on m_rx at the reset",
                     rgl_ref_model::inst(
                         1 - i
                     ),
                     snk[1-i].parser.open ? "a" : "no"
                     ));
    reset_instance(i, 24);
    wait_link(20000, $sformatf("the reset of %s", rgl_ref_model::inst(i)));
    model.strict = 1;
    base[0] = model.st_delivered[0];
    base[1] = model.st_delivered[1];
    for (int k = 0; k < 2; k++) src[k].max_packets = src[k].generated + packets / 2;
    run_traffic(max_cycles);
    drain(20000);
    for (int d = 0; d < 2; d++)
      if (model.st_delivered[d] - base[d] < packets / 4)
        rgl_report::error($sformatf(
                          "direction %0d delivered only %0d packets after the reset",
                          d,
                          model.st_delivered[d] - base[d]
                          ));
  endtask

  task test_apb_after_reset(int delay);
    bit [31:0] d;
    bit e;
    bring_up(delay);
    for (int i = 0; i < 2; i++) begin
      expect_reg(i, `RGL_REG_BUILD, 32'h0fff_ffff, {4'h0, 12'(TB_ROWS), 8'(TB_SEGS), 8'(TB_LANES)},
                 "BUILD");
      expect_reg(i, `RGL_REG_REPLAY_TIMER, 32'hffff, `RGL_DEF_REPLAY_TIMER,
                 "REPLAY_TIMER reset value");
      expect_reg(i, `RGL_REG_REPLAY_LIMIT, 32'hff, `RGL_DEF_REPLAY_LIMIT,
                 "REPLAY_LIMIT reset value");
      expect_reg(i, `RGL_REG_NAK_RETRY, 32'hffff, `RGL_DEF_NAK_RETRY, "NAK_RETRY reset value");
      expect_reg(i, `RGL_REG_HOLD_ROOM, 32'h1ff, `RGL_DEF_HOLD_ROOM, "HOLD_ROOM reset value");
      expect_reg(i, `RGL_REG_L0P_ACK_LIMIT, 32'hffff, `RGL_DEF_L0P_ACK_LIMIT,
                 "L0P_ACK_LIMIT reset value");
      expect_reg(i, `RGL_REG_L0P_ABANDON_LIMIT, 32'hffff, `RGL_DEF_L0P_ABANDON_LIMIT,
                 "L0P_ABANDON_LIMIT reset value");
      expect_reg(i, `RGL_REG_INIT_TIMEOUT, 32'hffff, `RGL_DEF_INIT_TIMEOUT,
                 "INIT_TIMEOUT reset value");
      expect_reg(i, `RGL_REG_HELD_REPEAT, 32'hff, `RGL_DEF_HELD_REPEAT, "HELD_REPEAT reset value");
      expect_reg(i, `RGL_REG_CONTROL, '1, 0, "CONTROL");
      expect_reg(i, `RGL_REG_STATUS, 32'hff, 32'h06, "STATUS (active, phy_ready, x16, L0p idle)");
      expect_reg(i, `RGL_REG_L0P_STATUS, '1, 0, "L0P_STATUS");
      expect_reg(i, `RGL_REG_INT_ENABLE, '1, 0, "INT_ENABLE reset value");
      expect_reg(i, `RGL_REG_INT_STATUS, '1, 32'h1, "INT_STATUS after link up");
      // interrupt path
      if (vif[i].irq !== 1'b0)
        rgl_report::error($sformatf("%s: irq high with INT_ENABLE 0", rgl_ref_model::inst(i)));
      apb_write(i, `RGL_REG_INT_ENABLE, 32'hff, 4'hf, e);
      wait_cycles(1);
      if (vif[i].irq !== 1'b1)
        rgl_report::error($sformatf(
                          "%s: irq low with LINK_UP pending and enabled", rgl_ref_model::inst(i)));
      apb_write(i, `RGL_REG_INT_STATUS, 32'h1, 4'hf, e);
      wait_cycles(1);
      expect_reg(i, `RGL_REG_INT_STATUS, '1, 0, "INT_STATUS after clearing bit 0");
      if (vif[i].irq !== 1'b0)
        rgl_report::error($sformatf("%s: irq high after INT_STATUS cleared", rgl_ref_model::inst(i)
                          ));
      apb_write(i, `RGL_REG_INT_ENABLE, 32'h0, 4'hf, e);
      // unused bits and address bits 1:0
      apb_write(i, `RGL_REG_HELD_REPEAT, 32'hffff_ff21, 4'hf, e);
      expect_reg(i, `RGL_REG_HELD_REPEAT, '1, 32'h21, "HELD_REPEAT unused bits");
      expect_reg(i, `RGL_REG_HELD_REPEAT | 12'h3, '1, 32'h21,
                 "HELD_REPEAT with address bits 1:0 set");
      apb_write(i, `RGL_REG_HELD_REPEAT, `RGL_DEF_HELD_REPEAT, 4'hf, e);
      apb_write(i, `RGL_REG_ID, 32'h0, 4'hf, e);
      if (e) rgl_report::error($sformatf("%s: write to ID gave PSLVERR", rgl_ref_model::inst(i)));
      expect_reg(i, `RGL_REG_ID, '1, TB_ID_VALUE, "ID after a write");
      // a write clears a counter in a cycle in which it also counts
      // On the small build a NOP flit counts once in 4 cycles, at a beat the
      // ports do not show, so the read may give span / 4 rounded either way.
      // There the read follows 8 cycles later, and four pairs at staggered
      // phases make one clear meet a count.
      for (int k = 0; k < (TB_SMALL ? 4 : 1); k++) begin
        rgl_apb_req w, r;
        longint span, lo, hi;
        w = apb[i].push(1, `RGL_REG_CNT_BASE + 4 * `RGL_CNT_TX_NOPS, 32'h0, 4'h0);
        if (TB_SMALL) begin
          apb_wait(w);
          wait_cycles(8 + k);
        end
        r = apb[i].push(0, `RGL_REG_CNT_BASE + 4 * `RGL_CNT_TX_NOPS);
        apb_wait(r);
        wait_cycles(16);
        span = r.done_cycle - w.done_cycle;
        lo = span / tb_beats_of(0);
        hi = (span + tb_beats_of(0) - 1) / tb_beats_of(0);
        if (model.nop_run(i, w.done_cycle - 12, r.done_cycle + 12)) begin
          if (r.slverr || r.rdata < lo || r.rdata > hi)
            rgl_report::error($sformatf(
                              "%s: TX_NOPS reads %0d %0d cycles after a clearing write while a NOP leaves every %0d cycles, expected %0d%s",
                              rgl_ref_model::inst(
                                  i
                              ),
                              r.rdata,
                              span,
                              tb_beats_of(0),
                              lo,
                              hi != lo ? $sformatf(" or %0d", hi) : ""
                              ));
        end else
          rgl_report::error(
              $sformatf(
              "%s: NOPs were not continuous around the counter clear", rgl_ref_model::inst(i)));
      end
    end
    set_traffic(20, 15, 1, 256, 70, packets / 4);
    run_traffic(max_cycles);
    drain(20000);
    end_checks();
    for (int i = 0; i < 2; i++) begin
      reset_instance(i, 8);
      wait_link(20000, $sformatf("the reset of %s", rgl_ref_model::inst(i)));
      model.strict = 1;
      wait_cycles(400);
    end
    for (int k = 0; k < 2; k++) src[k].max_packets = src[k].generated + packets / 4;
    run_traffic(max_cycles);
    drain(20000);
    for (int i = 0; i < 2; i++) expect_reg(i, `RGL_REG_ID, '1, TB_ID_VALUE, "ID at the end");
  endtask

  // TESTBENCH SELF-TEST
  // The codec against the specification's check values, the channel coding
  // round trip, and the source against the segment parser. Needs no DUT.
  task test_selftest();
    byte_t m[$];
    flit_t f, g;
    phy_vec_t a, b, c;
    rgl_lp_t lp;
    int nc, diff, pos;
    bit good;
    rgl_channel ch;
    rgl_source s;
    rgl_seg_parser ps;
    rgl_packet sent[$];

    // CRC and RS check values
    m = '{8'h31, 8'h32, 8'h33, 8'h34, 8'h35, 8'h36, 8'h37, 8'h38, 8'h39};
    if (rgl_flit_codec::crc64_bytes(m) != 64'h9D13_A61C_0E5B_0FF5)
      rgl_report::error($sformatf("CRC-64 of 123456789 is %h", rgl_flit_codec::crc64_bytes(m)));
    f = '0;
    f = rgl_flit_codec::protect(f);
    if (f[2047:1936] != {8'h7A, 8'h08, 8'h5B, 8'h2F, 8'h22, 8'hBD, 64'h4F7B_4A0D_72AC_1723})
      rgl_report::error($sformatf("zero flit bytes 242..255 are %h", f[2047:1936]));
    // link payload example
    f = '0;
    f[1888+:48] = 48'h4C10_0011_017B;
    lp = rgl_flit_codec::lp(f);
    if (lp.count != 59 || lp.seq != 5 || lp.ack != 17 || lp.msg != 22'h13_0400)
      rgl_report::error($sformatf("link payload decode %p", lp));
    // correction of one byte per interleave, and a double error
    for (int t = 0; t < 200; t++) begin
      for (int w = 0; w < 64; w++) f[32*w+:32] = $urandom;
      f = rgl_flit_codec::protect(f);
      g = f;
      for (int j = 0; j < 3; j++) begin
        nc = j + 3 * $urandom_range(0, 82);
        g[8*nc+:8] = g[8*nc+:8] ^ 8'($urandom_range(1, 255));
      end
      good = rgl_flit_codec::decode(g, nc);
      if (!good || g != f || nc != 3)
        rgl_report::error($sformatf("three single-byte errors: good %b ncorr %0d", good, nc));
      g = f;
      g[8*0+:8] ^= 8'h11;
      g[8*9+:8] ^= 8'h22;
      good = rgl_flit_codec::decode(g, nc);
      if (good) rgl_report::error("two errors in interleave 0 judged good");
    end
    // lane mapping: flit byte 17 is phy bits 143:136
    f = '0;
    f[8*17+:8] = 8'hA5;
    a = rgl_flit_codec::stripe(f);
    if (a[143:136] != 8'hA5 || rgl_flit_codec::destripe(a) != f) rgl_report::error("lane mapping");
    // channel round trip with precoding state across beats
    ch = new("self-test channel");
    ch.set_delay(3);
    for (int t = 0; t < 50; t++) begin
      for (int w = 0; w < TB_PHY_BITS / 32; w++) a[32*w+:32] = $urandom;
      ch.push(t, a, 1);
      sent_phy.push_back(a);
      ch.pull(t, b, good);
      if (t >= 3) begin
        c = sent_phy.pop_front();
        if (!good || b != c) rgl_report::error($sformatf("channel beat %0d decoded wrong", t));
      end
    end
    // one level slip corrupts at most two adjacent symbols of one lane
    ch.flush();
    sent_phy.delete();
    for (int t = 100; t < 104; t++) begin
      for (int w = 0; w < TB_PHY_BITS / 32; w++) a[32*w+:32] = $urandom;
      if (t == 101) ch.dfe_burst(5 % TB_LANES, 1);
      ch.push(t, a, 1);
      sent_phy.push_back(a);
    end
    for (int t = 103; t < 107; t++) begin
      ch.pull(t, b, good);
      c = sent_phy.pop_front();
      diff = 0;
      for (int k = 0; k < TB_PHY_BITS / 2; k++) if (b[2*k+:2] != c[2*k+:2]) diff++;
      if ((t == 104 && (diff == 0 || diff > 2)) || (t != 104 && diff != 0))
        rgl_report::error($sformatf("level slip: beat %0d has %0d symbol errors", t - 3, diff));
    end
    // source against the parser
    s = new("self-test source", vif[0]);
    ps = new("self-test parser", 0, 0);
    s.enable = 1;
    s.max_packets = 3000;
    s.partial_pct = 30;
    for (
        int t = 0;
        t < 40000 && !(s.generated == s.max_packets && s.idle() && s.next_q.size() == 0);
        t++
    ) begin
      s.build(3'b111);
      if (!s.presenting) continue;
      for (int k = 0; k < s.p_used; k++) sent.push_back(s.next_q[k]);
      ps.parse(s.beat, t, t);
      s.commit();
      foreach (ps.done_q[k]) begin
        rgl_packet e;
        e = sent.pop_front();
        if (e.cls != ps.done_q[k].cls || e.data != ps.done_q[k].data)
          rgl_report::error($sformatf(
                            "source packet %0d parsed as class %0d, %0d words",
                            e.id,
                            ps.done_q[k].cls,
                            ps.done_q[k].len
                            ));
      end
    end
    if (s.started != 3000 || sent.size() != 0)
      rgl_report::error($sformatf(
                        "source self-test: %0d started, %0d unparsed", s.started, sent.size()));
    rgl_report::info(
        $sformatf(
        "self-test done: %0d packets through the parser in %0d beats", s.started, s.accepted_beats
        ));
  endtask

  `include "rgl_tests_errors.svh"
  `include "rgl_tests_review.svh"
  `include "rgl_tests_regs.svh"
  `include "rgl_tests_l0p.svh"
  `include "rgl_tests_cover.svh"
  `include "rgl_tests_linkdown.svh"
  `include "rgl_tests_bad_limit.svh"
  `include "rgl_tests_replay_rules.svh"
  `include "rgl_tests_held.svh"
  `include "rgl_tests_exact.svh"
  `include "rgl_tests_held_width.svh"
  `include "rgl_tests_l0p_after_switch.svh"
  `include "rgl_tests_timers.svh"
  `include "rgl_tests_gbn.svh"
  `include "rgl_tests_writes.svh"
  `include "rgl_tests_timer_write.svh"
  `include "rgl_tests_short_retrain.svh"
  `include "rgl_tests_seq_msgs.svh"
endclass
