// L0p tests of the two-end control testbench: epochs, index wrap, link loss, lead, late answers
// and long channel delays.

class ctrl_l0p_tests extends ctrl_tests;

  localparam int P_ANNOUNCE = 0;  // the lost end has sent its announcement
  localparam int P_ECHO_RX = 1;  // the lost end has received the echo of it
  localparam int P_ECHO_SENT = 2;  // the partner has sent that echo, not yet received

  bit lead_seen[2][4];

  function new(ctrl_env env);
    super.new(env);
  endfunction

  function int lead_of(int code);
    return 256 / beats_of(code);
  endfunction

  function int narrowest();
    return LARGE ? 3 : 2;
  endfunction

  // returns in the first cycle after A's flit count has moved on
  task wait_flit_start();
    int c = a.restart_count;
    int n = 0;
    while (a.restart_count == c && n < 100) begin
      cycles(1);
      n++;
    end
  endtask

  task inject(ctrl_side s, bit [21:0] m, string what);
    int n = 0;
    env.injected_at[s.id] = -1;
    env.inject_from[s.id] = m;
    env.inject_valid_from[s.id] = 1;
    while (env.inject_valid_from[s.id] && n < 200) begin
      cycles(1);
      n++;
    end
    ctrl_log::check(!env.inject_valid_from[s.id], "testbench", $sformatf(
                    "%s: injected message sent by %s", what, s.name), "sent", "pending");
    ctrl_log::note(
        $sformatf(
        "%s: %s sends %s (last beat at %0d)", what, s.name, msg_text(m), env.injected_at[s.id]));
  endtask

  // every announcement this end sent since the last call
  task check_leads(ctrl_side s, string what);
    foreach (s.ann_flits[i]) begin
      ctrl_flit f = s.ann_flits[i];
      int idx = f.msg[`RGL_L0P_INDEX];
      int lead = (idx - f.index + 1024) % 1024;
      ctrl_log::check(
          f.index >= 0, "testbench", $sformatf(
          "%s: flit carrying an announcement of %s sent while the PHY is ready", what, s.name),
          "index known", "not sent");
      if (f.index < 0) continue;
      lead_seen[s.id][f.code] = 1;
      ctrl_log::check(lead == lead_of(f.code), s.unit_wc(), $sformatf(
                      "%s: announced index %0d minus index %0d of the flit carrying it, at width code %0d",
                      what,
                      idx,
                      f.index,
                      f.code
                      ), $sformatf("256/B = %0d", lead_of(f.code)), $sformatf("%0d", lead));
    end
    s.ann_flits.delete();
  endtask

  // 5. ANNOUNCEMENT LEAD AT EVERY WIDTH
  task l0p_lead();
    l0p_setup();
    a.ann_flits.delete();
    b.ann_flits.delete();
    if (LARGE) begin
      change(a, 1, "A to x8");
      change(b, 2, "B from x8 to x4");
      change(a, 3, "A from x4 to x2");
      change(b, 0, "B from x2 back to x16");
    end else begin
      change(a, 1, "A to x2");
      change(b, 2, "B from x2 to x1");
      change(a, 0, "A from x1 back to x4");
    end
    check_leads(a, "lead");
    check_leads(b, "lead");
    for (int code = 0; code <= narrowest(); code++)
      for (int i = 0; i < 2; i++)
        ctrl_log::check(lead_seen[i][code], "testbench", $sformatf(
                        "an announcement of %s carried at width code %0d", env.side[i].name, code),
                        "seen", "none");
  endtask

  // 6. LATE ACK
  // One request answered after its abandon limit, with reads timed around the abandon cycle.
  task timed_read(ctrl_side s, longint at, bit [11:0] addr, output ctrl_apb_req r);
    while (env.cyc < at - 2) cycles(1);
    r = s.apb(0, addr);
  endtask

  task late_ack_round(int round, ctrl_side s, int code, string what);
    ctrl_side p = s.partner;
    int limit = 2 * env.delay;  // an answer takes effect 2 delays + 9 cycles after at best
    int dn = s.l0p_dones.size(), ab = s.l0p_abandons.size(), rj = s.l0p_rejects.size();
    int cnt_before = ab;
    longint start, at, took;
    int n = 0;
    bit [11:0] cnt_addr = `RGL_REG_CNT_BASE + 4 * `RGL_CNT_L0P_ABANDONED;
    ctrl_apb_req r[2];
    write(s, `RGL_REG_L0P_ABANDON_LIMIT, limit);
    s.req_sent_first = -1;
    s.ack_rx_t = -1;
    s.reject_rx_t = -1;
    write(s, `RGL_REG_L0P_REQUEST, l0p_word(code, 0));
    while (s.req_sent_first < 0 && n < 2000) begin
      cycles(1);
      n++;
    end
    start = s.req_sent_first;
    at = start + limit;
    ctrl_log::check(start >= 0 && env.cyc <= at - 3, "testbench", $sformatf(
                    "%s: request sent and known before the timed reads", what), "known", $sformatf(
                    "sent %0d, now %0d", start, env.cyc));

    // In round 3 the partner also sends a reject ahead of its ack. Sent one delay before the
    // abandon cycle, it takes effect after it.
    if (round == 3) begin
      while (env.cyc < at - env.delay) cycles(1);
      env.inject_from[p.id] = l0p_msg(`RGL_L0P_OP_REJECT, code, 0, 0, 0);
      env.inject_valid_from[p.id] = 1;
    end

    // round 1 reads either side of the abandon, round 2 in it, round 3 the counter in it
    case (round)
      1: begin
        timed_read(s, at - 1, `RGL_REG_L0P_STATUS, r[0]);
        timed_read(s, at + 1, cnt_addr, r[1]);
      end
      2: begin
        timed_read(s, at - 2, `RGL_REG_INT_STATUS, r[0]);
        timed_read(s, at, `RGL_REG_L0P_STATUS, r[1]);
      end
      default: begin
        timed_read(s, at, cnt_addr, r[0]);
        timed_read(s, at + 2, `RGL_REG_INT_STATUS, r[1]);
      end
    endcase
    apb_wait(r[1]);
    ctrl_log::check(
        r[0].done_cycle == at + (round == 1 ? -1 : round == 2 ? -2 : 0) &&
                    r[1].done_cycle == at + (round == 1 ? 1 : round == 2 ? 0 : 2),
        "testbench", $sformatf("%s: reads in the planned cycles", what), "as planned", $sformatf(
        "%0d and %0d, abandon at %0d", r[0].done_cycle, r[1].done_cycle, at));
    case (round)
      1: begin
        ctrl_log::check(r[0].rdata[4:3] == 2'd0, s.unit_rg(), $sformatf(
                        "%s: L0P_STATUS outcome in start + L0P_ABANDON_LIMIT - 1", what),
                        "0 (none)", $sformatf("%0d", r[0].rdata[4:3]));
        ctrl_log::check(r[1].rdata == 32'(cnt_before + 1), s.unit_rg(), $sformatf(
                        "%s: L0P_ABANDONED in start + L0P_ABANDON_LIMIT + 1", what), $sformatf(
                        "%0d", cnt_before + 1), $sformatf("%0d", r[1].rdata));
      end
      2: begin
        ctrl_log::check(r[0].rdata[`RGL_INT_L0P_FAIL] == 1'b0, s.unit_rg(), $sformatf(
                        "%s: INT_STATUS L0P_FAIL before the abandon", what), "0", "1");
        ctrl_log::check(r[1].rdata[4:3] == 2'd3, s.unit_rg(), $sformatf(
                        "%s: L0P_STATUS outcome in start + L0P_ABANDON_LIMIT", what),
                        "3 (abandoned)", $sformatf("%0d", r[1].rdata[4:3]));
      end
      default: begin
        ctrl_log::check(r[0].rdata == 32'(cnt_before), s.unit_rg(), $sformatf(
                        "%s: L0P_ABANDONED in start + L0P_ABANDON_LIMIT (old value)", what),
                        $sformatf("%0d", cnt_before), $sformatf("%0d", r[0].rdata));
        ctrl_log::check(r[1].rdata[`RGL_INT_L0P_FAIL] == 1'b1, s.unit_rg(), $sformatf(
                        "%s: INT_STATUS L0P_FAIL after the abandon", what), "1", "0");
      end
    endcase

    // both directions follow the late ack
    wait_width(code, 6000, $sformatf("%s: both directions switch after the late ack", what), took);
    cycles(settle_cycles());
    ctrl_log::check(s.l0p_abandons.size() == ab + 1 && s.l0p_abandons[ab] == at, s.unit_wc(),
                    $sformatf(
                    "%s: abandoned once, in start %0d + L0P_ABANDON_LIMIT %0d", what, start, limit),
                    $sformatf("1 at %0d", at), $sformatf(
                    "%0d, first at %0d",
                    s.l0p_abandons.size() - ab,
                    s.l0p_abandons.size() > ab ? s.l0p_abandons[ab] : -1
                    ));
    ctrl_log::check(
        s.ack_rx_t >= at, s.unit_wc(), $sformatf(
        "%s: the ack took effect in or after the abandon cycle (the case happened)", what),
        $sformatf(">= %0d", at), $sformatf("%0d", s.ack_rx_t));
    if (round == 3)
      ctrl_log::check(
          s.reject_rx_t >= at && s.reject_rx_t < s.ack_rx_t, "testbench", $sformatf(
          "%s: a reject took effect after the abandon and before the ack (the case happened)", what
          ), $sformatf(">= %0d and before the ack", at), $sformatf(
          "reject %0d ack %0d", s.reject_rx_t, s.ack_rx_t));
    ctrl_log::check(s.l0p_dones.size() == dn && s.l0p_rejects.size() == rj, s.unit_wc(), $sformatf(
                    "%s: not counted done or rejected", what), "0 done 0 rejected", $sformatf(
                    "%0d done %0d rejected", s.l0p_dones.size() - dn, s.l0p_rejects.size() - rj));
    expect_reg(s, `RGL_REG_L0P_STATUS, 32'h78, (32'(code) << 5) | (32'd3 << 3), $sformatf(
               "%s: L0P_STATUS outcome stays abandoned after the switch", what));
    // the follower of an earlier change may have L0P_DONE set, so round 2 masks it
    expect_reg(s, `RGL_REG_INT_STATUS, round == 2 ? 32'h40 : 32'h60, 32'h40, $sformatf(
               "%s: INT_STATUS L0P_FAIL set%s", what, round == 2 ? "" : ", L0P_DONE clear"));
    expect_reg(s, `RGL_REG_CNT_BASE + 4 * `RGL_CNT_L0P_DONE, 32'hffff_ffff, 32'(dn), $sformatf(
               "%s: L0P_DONE counter", what));
    check_lane_idle($sformatf("after %s", what));
    ctrl_log::note($sformatf(
                   "measured: %s: request sent %0d, abandon %0d, ack took effect %0d, partner counts %0d done %0d abandoned",
                   what,
                   start,
                   at,
                   s.ack_rx_t,
                   p.l0p_dones.size(),
                   p.l0p_abandons.size()
                   ));
    write(s, `RGL_REG_L0P_ABANDON_LIMIT, `RGL_DEF_L0P_ABANDON_LIMIT);
  endtask

  task l0p_late_ack();
    l0p_setup();
    late_ack_round(1, a, 1, "late ack to A's shrink");
    late_ack_round(2, b, 0, "late ack to B's growth");
    write(a, `RGL_REG_INT_STATUS, 32'hff);
    late_ack_round(3, a, 1, "second late ack to A's shrink, after a late reject");
    change(a, 0, "A back to full width with the default abandon limit");
  endtask

  // 7. LONG CHANNEL DELAY
  task long_delay_changes();
    int na = a.announces, nb = b.announces;
    change(a, 1, $sformatf("A to half width, one-way delay %0d", env.delay));
    change(a, 0, $sformatf("A back to full width, one-way delay %0d", env.delay));
    // at these delays the echo returns before the announced index, so nothing is announced twice
    ctrl_log::check(a.announces - na == 2 && b.announces - nb == 2, "A and B rgl_width_ctrl",
                    $sformatf("one announcement per end and change at one-way delay %0d", env.delay
                    ), "2 each", $sformatf("A %0d B %0d", a.announces - na, b.announces - nb));
  endtask

  task l0p_long_delay();
    longint took;
    int n = 0;
    env.delay   = 87;
    env.nak_pct = 5;
    start();
    wait_until_active(4000, "link up at an 87-cycle one-way delay");
    traffic(1);
    cycles(300);
    long_delay_changes();

    // retrain, and let the PHY come back with the longer delay
    write(a, `RGL_REG_CONTROL, 1);
    while (env.phy_ready && n < 20) begin
      cycles(1);
      n++;
    end
    ctrl_log::check(!env.phy_ready, "testbench", "PHY retrains on the CONTROL write", "retraining",
                    "ready");
    env.delay = 106;
    cycles(env.train_cycles + 300);
    wait_until_active(100, "link active after retraining at a 106-cycle one-way delay");
    wait_width(0, 100, "full width after retraining", took);
    long_delay_changes();
  endtask

  // 8. ANNOUNCEMENT OF AN EPOCH ALREADY CARRIED OUT
  task l0p_old_epoch();
    bit [21:0] m, v;
    int e0, na0, nb0, n, idx;
    longint c0, took, inj_r4, t_ann_b = -1, wake_at_ann_b = -1;
    l0p_setup();
    change(a, 1, "A to half width");
    change(a, 0, "A back to full width");

    // the last announcement again, then past the wrap of the flit index
    m = a.last_announce;
    ctrl_log::check(m[`RGL_L0P_OP] == `RGL_L0P_OP_ANNOUNCE, "testbench",
                    "A's last announcement recorded", "announce", msg_text(m));
    e0 = b.echoes_sent;
    c0 = a.restart_count;
    inject(a, m, "repeat of A's last announcement");
    while (a.restart_count < c0 + 1024 + 2 * lead_of(0) && env.cyc < 60000) cycles(1);
    ctrl_log::check(
        b.echoes_sent == e0, b.unit_wc(),
        "no echo of an announcement of the last change carried out, past the index wrap",
        "0 echoes", $sformatf("%0d", b.echoes_sent - e0));
    ctrl_log::check(
        a.exp_code == 0 && b.exp_code == 0 && a.vif.width == 0 && b.vif.width == 0 &&
                    env.replay_retrains == 0,
        "A and B rgl_width_ctrl", "no switch after the repeated announcement",
        "full width, no retrain", $sformatf(
        "A %0d/%0d B %0d/%0d retrains %0d",
        a.vif.width,
        a.exp_code,
        b.vif.width,
        b.exp_code,
        env.replay_retrains
        ));

    // same epoch, another width and an index ahead: still ignored
    v = m;
    v[`RGL_L0P_WIDTH] = 2'd1;
    v[`RGL_L0P_INDEX] = 10'(a.restart_count + lead_of(0) + 20);
    idx = v[`RGL_L0P_INDEX];
    c0 = a.restart_count;
    inject(a, v, "announcement of another width with the epoch last carried out");
    while (a.restart_count < c0 + 2 * lead_of(0) + 60 && env.cyc < 60000) cycles(1);
    ctrl_log::check(b.echoes_sent == e0, b.unit_wc(), $sformatf(
                    "no echo of an announcement of the last epoch carried out (index %0d)", idx),
                    "0 echoes", $sformatf("%0d", b.echoes_sent - e0));
    ctrl_log::check(
        a.exp_code == 0 && b.exp_code == 0 && a.vif.width == 0 && b.vif.width == 0 &&
                    env.replay_retrains == 0,
        "A and B rgl_width_ctrl", $sformatf(
        "no switch at index %0d after an announcement of the last epoch carried out", idx),
        "full width, no retrain", $sformatf(
        "A %0d/%0d B %0d/%0d retrains %0d",
        a.vif.width,
        a.exp_code,
        b.vif.width,
        b.exp_code,
        env.replay_retrains
        ));

    // the next growth waits for the partner's wake-ready even if a repeat arrives first
    change(a, 1, "A to half width again");
    m = a.last_announce;
    a.wake_cycles = 300;
    na0 = a.announces;
    nb0 = b.announces;
    write(b, `RGL_REG_L0P_REQUEST, l0p_word(0, 0));
    n = 0;
    while (b.wake_sent_t < 0 && n < 3000) begin
      cycles(1);
      n++;
    end
    ctrl_log::check(b.wake_sent_t >= 0 && a.wake_sent_t < 0, "testbench",
                    "B has sent wake-ready and A has not (A's lanes wake slowly)", "B sent, A not",
                    $sformatf("B %0d A %0d", b.wake_sent_t, a.wake_sent_t));
    e0 = b.echoes_sent;
    inject(a, m, "repeat of A's last announcement during B's growth");
    inj_r4 = env.injected_at[0] + env.delay + 4;
    n = 0;
    while (!(a.exp_code == 0 && b.exp_code == 0 && a.vif.width == 0 && b.vif.width == 0) &&
           n < 6000) begin
      if (t_ann_b < 0 && b.announces > nb0) begin
        t_ann_b = env.cyc;
        wake_at_ann_b = b.wake_rcvd_t;
      end
      if (a.announces == na0)
        ctrl_log::check(b.echoes_sent == e0, b.unit_wc(),
                        "no echo of the repeated announcement during the growth", "0 echoes",
                        $sformatf("%0d", b.echoes_sent - e0));
      cycles(1);
      n++;
    end
    wait_width(0, 10, "growth after the repeated announcement", took);
    ctrl_log::check(t_ann_b >= 0 && wake_at_ann_b >= 0, b.unit_wc(),
                    "B announces the growth only after A's wake-ready took effect", $sformatf(
                    "wake-ready before the announcement"), $sformatf(
                    "announcement at %0d, wake-ready at %0d", t_ann_b, wake_at_ann_b));
    ctrl_log::check(wake_at_ann_b > inj_r4, "testbench",
                    "the repeated announcement reached B before A's wake-ready (the case happened)",
                    $sformatf("> %0d", inj_r4), $sformatf("%0d", wake_at_ann_b));
    ctrl_log::note($sformatf(
                   "measured: repeat took effect at B in %0d, A's wake-ready in %0d, B announced in %0d",
                   inj_r4,
                   wake_at_ann_b,
                   t_ann_b
                   ));
    cycles(settle_cycles());
    check_lane_idle("after the growth");
    a.wake_cycles = 16;
  endtask

  // 9. ANNOUNCED INDEX AT THE WRAP
  // A's request is timed so that its announced index is the target. The offset from the cycle of
  // the request to the announced index is measured once per direction of change.
  task timed_change(bit aim, int code, int target, int offset, output int got, output int at,
                    input string what);
    longint took;
    int dn = a.l0p_dones.size();
    int n = 0;
    wait_flit_start();
    while (aim && (a.restart_count + offset) % 1024 != target && n < 20000) begin
      cycles(1);
      n++;
    end
    at = a.restart_count % 1024;
    a.ann_flits.delete();
    write(a, `RGL_REG_L0P_REQUEST, l0p_word(code, 0));
    wait_width(code, 8000, what, took);
    cycles(settle_cycles());
    got = a.ann_flits.size() ? int'(a.ann_flits[0].msg[`RGL_L0P_INDEX]) : -1;
    ctrl_log::check(a.l0p_dones.size() == dn + 1, a.unit_wc(), $sformatf("%s counted done", what),
                    "1", $sformatf("%0d", a.l0p_dones.size() - dn));
  endtask

  task measure_offset(int code, output int offset, input string what);
    int at, got;
    timed_change(0, code, 0, 0, got, at, what);
    offset = (got - at + 1024) % 1024;
    ctrl_log::note($sformatf(
                   "%s: announced index %0d, %0d flits after the request", what, got, offset));
  endtask

  task l0p_wrap();
    int targets[3] = '{1022, 0, 1};
    int off[2];
    longint took;
    env.nak_pct = 0;  // the message slot after each step is then free, so the timing repeats
    env.delay   = 25;
    start();
    wait_until_active(2000, "link up");
    traffic(1);
    cycles(300);
    measure_offset(1, off[0], "trial shrink");
    measure_offset(0, off[1], "trial growth");
    for (int t = 0; t < 3; t++) begin
      int code = (t == 1) ? 0 : 1;
      int got, at;
      string what = $sformatf("change to width code %0d aimed at index %0d", code, targets[t]);
      for (int attempt = 0; attempt < 2; attempt++) begin
        timed_change(1, code, targets[t], off[code==0], got, at, what);
        ctrl_log::note($sformatf(
                       "%s: request at A's flit count %0d, announced index %0d", what, at, got));
        if (got == targets[t] || attempt == 1) break;
        ctrl_log::note($sformatf("%s: announced %0d, aiming again", what, got));
        off[code==0] = (off[code==0] + got - targets[t] + 1024) % 1024;
        change(a, 1 - code, "change back before aiming again");
      end
      ctrl_log::check(got == targets[t], "testbench", $sformatf(
                      "%s: announced index (the case happened)", what), $sformatf("%0d", targets[t]
                      ), $sformatf("%0d", got));
      ctrl_log::check(
          a.switch_indices.size() != 0 && a.switch_indices[a.switch_indices.size()-1] == got,
          a.unit_wc(), $sformatf("%s: first flit at the new width has the announced index", what),
          $sformatf("%0d", got), $sformatf(
          "%0d", a.switch_indices.size() ? a.switch_indices[a.switch_indices.size()-1] : -1));
      ctrl_log::check(a.announces >= 1 && a.ann_flits.size() == 1, a.unit_wc(), $sformatf(
                      "%s: switched on the first announcement", what), "1 announcement", $sformatf(
                      "%0d", a.ann_flits.size()));
      check_lane_idle($sformatf("after the %s", what));
    end
    if (a.vif.width != 0) change(a, 0, "A back to full width");
  endtask

  // 10. LINK LOSS WITH THE PHY READY
  // A's request to half width; one end's phy_link_up falls at the given point of the change.
  task restore_full(string what);
    ctrl_side s;
    longint   took;
    int rj, dn;
    if (a.exp_code == 0 && b.exp_code == 0 && a.vif.width == 0 && b.vif.width == 0) return;
    if (a.exp_code != 0) s = a;
    else if (b.exp_code != 0) s = b;
    else s = (a.vif.width != 0) ? a : b;
    rj = s.l0p_rejects.size();
    dn = s.l0p_dones.size();
    ctrl_log::note(
        $sformatf(
        "%s: transmitters A %0d B %0d, %s requests full width", what, a.exp_code, b.exp_code, s.name
        ));
    write(s, `RGL_REG_L0P_REQUEST, l0p_word(0, 0));
    wait_width(0, 6000, $sformatf("%s: full width in both directions", what), took);
    cycles(settle_cycles());
    ctrl_log::check(s.l0p_rejects.size() == rj && s.l0p_dones.size() == dn + 1, s.unit_wc(),
                    $sformatf("%s: request of %s for full width done", what, s.name),
                    "1 done 0 rejected", $sformatf(
                    "%0d done %0d rejected", s.l0p_dones.size() - dn, s.l0p_rejects.size() - rj));
    check_lane_idle($sformatf("after %s", what));
  endtask

  task link_loss_case(int point, ctrl_side lost, int low_cycles, string what);
    ctrl_side other = lost.partner;
    int ann0 = lost.announces, echo0 = other.echoes_sent;
    int da = a.l0p_dones.size(), aa = a.l0p_abandons.size();
    int db = b.l0p_dones.size(), ba = b.l0p_abandons.size();
    int downs_lost = lost.downs.size(), downs_other = other.downs.size();
    int ups_lost = lost.ups.size(), ups_other = other.ups.size();
    int retrains_lost = lost.retrains.size(), retrains_other = other.retrains.size();
    int replay = env.replay_retrains;
    longint drop_t, echo_at_drop, down_t[2];
    int ann_a = a.ann_flits.size(), ann_b = b.ann_flits.size();
    bit reached = 0;
    int n = 0;
    write(a, `RGL_REG_L0P_REQUEST, l0p_word(1, 0));
    while (!reached && n < 6000) begin
      cycles(1);
      n++;
      case (point)
        P_ANNOUNCE: reached = lost.announces > ann0;
        P_ECHO_RX: reached = lost.announces > ann0 && lost.echo_t >= 0;
        default: reached = lost.announces > ann0 && other.echoes_sent > echo0;
      endcase
    end
    ctrl_log::check(reached, "testbench", $sformatf("%s: point of the link loss reached", what),
                    "reached", "not reached");
    echo_at_drop = lost.echo_t;
    drop_t = env.cyc + 1;
    env.link_fall_t[lost.id] = drop_t;
    env.link_down_to[lost.id] = 1;
    ctrl_log::note($sformatf("%s: phy_link_up of %s low from %0d", what, lost.name, drop_t));
    cycles(low_cycles);
    ctrl_log::check(lost.downs.size() == downs_lost + 1 && !lost.vif.link_active, lost.unit_fc(),
                    $sformatf("%s: link down within 3 cycles of the fall of phy_link_up", what),
                    "1 down, not active", $sformatf(
                    "%0d down, state %0d", lost.downs.size() - downs_lost, lost.vif.link_state));
    env.link_down_to[lost.id] = 0;
    cycles(20);
    wait_until_active(6000, $sformatf("%s: both ends active again", what));
    n = 0;
    while ((a.pend_valid || b.pend_valid) && n < 3000) begin
      cycles(1);
      n++;
    end
    cycles(settle_cycles() + 200);
    env.link_fall_t[lost.id] = -1;

    // after its own exit from active an end announces nothing for the change in progress
    for (int i = 0; i < 2; i++) begin
      ctrl_side s = env.side[i];
      int first = i ? ann_b : ann_a;
      down_t[i] = s.downs.size() ? s.downs[s.downs.size()-1] : -1;
      for (int k = first; k < s.ann_flits.size(); k++)
      ctrl_log::check(
          s.ann_flits[k].t1 < down_t[i], s.unit_wc(), $sformatf(
          "%s: no announcement by %s after it left active at %0d", what, s.name, down_t[i]), "none",
          $sformatf("%s at first share cycle %0d", msg_text(s.ann_flits[k].msg), s.ann_flits[k].t1
          ));
    end

    ctrl_log::check(
        a.vif.link_active && b.vif.link_active && lost.ups.size() == ups_lost + 1 &&
                    other.ups.size() == ups_other + 1 && other.downs.size() == downs_other + 1,
        "A and B rgl_flow_control", $sformatf("%s: both ends down once and active again", what),
        "1 down 1 up each", $sformatf(
        "%s %0d down %0d up, %s %0d down %0d up",
        lost.name,
        lost.downs.size() - downs_lost,
        lost.ups.size() - ups_lost,
        other.name,
        other.downs.size() - downs_other,
        other.ups.size() - ups_other
        ));
    // The lost end leaves active one cycle after the fall with its switch pending, so it asks
    // for retraining in the cycle after that, and nothing else retrains.
    ctrl_log::check(
        lost.retrains.size() == retrains_lost + 1 && other.retrains.size() == retrains_other &&
        env.replay_retrains == replay, lost.unit_wc(), $sformatf(
        "%s: one retrain request by %s for the exit during the change", what, lost.name),
        "1 request, none by the partner, no bad-flit run", $sformatf(
        "%0d requests, %0d by the partner, %0d bad-flit runs",
        lost.retrains.size() - retrains_lost,
        other.retrains.size() - retrains_other,
        env.replay_retrains - replay
        ));
    if (lost.retrains.size() > retrains_lost)
      ctrl_log::check(
          lost.retrains[retrains_lost] == drop_t + 2, lost.unit_wc(), $sformatf(
          "%s: the retrain request of %s two cycles after phy_link_up fell", what, lost.name),
          $sformatf("%0d", drop_t + 2), $sformatf("%0d", lost.retrains[retrains_lost]));
    ctrl_log::check(
        a.exp_code == 0 && b.exp_code == 0, "A and B rgl_width_ctrl", $sformatf(
        "%s: retraining returns both transmitters to full width", what), "width codes 0 and 0",
        $sformatf("%0d and %0d", a.exp_code, b.exp_code));

    // A's own request ends in the retraining before any switch, so it is abandoned
    ctrl_log::check(
        a.l0p_dones.size() == da && a.l0p_abandons.size() == aa + 1, a.unit_wc(), $sformatf(
        "%s: A's request not switched, counted abandoned", what), "0 done 1 abandoned", $sformatf(
        "%0d done %0d abandoned", a.l0p_dones.size() - da, a.l0p_abandons.size() - aa));
    // only the requesting end counts the outcome of its change
    ctrl_log::check(
        b.l0p_dones.size() == db && b.l0p_abandons.size() == ba, b.unit_wc(), $sformatf(
        "%s: B, which only followed A's change, counts it neither done nor abandoned", what),
        "0 done 0 abandoned", $sformatf(
        "%0d done %0d abandoned", b.l0p_dones.size() - db, b.l0p_abandons.size() - ba));
    ctrl_log::note($sformatf(
                   "measured: %s: A down at %0d, B down at %0d, transmitters A %0d B %0d, B counts %0d done %0d abandoned %0d rejected",
                   what,
                   down_t[0],
                   down_t[1],
                   a.exp_code,
                   b.exp_code,
                   b.l0p_dones.size(),
                   b.l0p_abandons.size(),
                   b.l0p_rejects.size()
                   ));
    restore_full($sformatf("after %s", what));
  endtask

  task l0p_link_loss();
    l0p_setup();
    // every loss falls while the lost end has its switch pending, so each one retrains
    link_loss_case(P_ANNOUNCE, a, 12, "A loses the link after its announcement");
    link_loss_case(P_ECHO_RX, a, 12, "A loses the link after receiving the echo");
    link_loss_case(P_ECHO_SENT, a, env.delay + 20, "A loses the link after B sent the echo");
    link_loss_case(P_ANNOUNCE, b, 12, "B loses the link after its announcement");
    link_loss_case(P_ECHO_RX, b, 12, "B loses the link after receiving the echo");
    link_loss_case(P_ECHO_SENT, b, 12, "B loses the link after A sent the echo");
    change(a, 1, "clean change after the link losses");
    change(a, 0, "back to full width");
  endtask

  task run(string name);
    case (name)
      "l0p_lead": l0p_lead();
      "l0p_late_ack": l0p_late_ack();
      "l0p_long_delay": l0p_long_delay();
      "l0p_old_epoch": l0p_old_epoch();
      "l0p_wrap": l0p_wrap();
      "l0p_link_loss": l0p_link_loss();
      default: super.run(name);
    endcase
  endtask
endclass
