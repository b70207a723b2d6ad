// Directed tests of the two-end control testbench, one task per test name.

class ctrl_tests;
  ctrl_env  env;
  ctrl_side a;
  ctrl_side b;

  // Cycle budget of each test for the watchdog, about twice the cycles it takes on either build.
  static function longint budget(string name);
    case (name)
      "init_long_delay": return 11000;
      "init_lost_heard": return 8000;
      "init_timeout": return 5000;
      "reset_one_end": return 7000;
      "credits": return 32000;
      "l0p_change": return 10000;
      "l0p_abandon": return 8000;
      "l0p_crossing": return 8000;
      "l0p_corrupt": return 11000;
      "l0p_retrain": return 10000;
      "l0p_lead": return 7000;
      "l0p_late_ack": return 7000;
      "l0p_long_delay": return 9000;
      "l0p_old_epoch": return LARGE ? 10000 : 16000;
      "l0p_wrap": return LARGE ? 13000 : 35000;
      "l0p_link_loss": return 17000;
      default: return 2000;
    endcase
  endfunction

  function new(ctrl_env env);
    this.env = env;
    a = env.side[0];
    b = env.side[1];
  endfunction

  task cycles(int n);
    repeat (n) begin
      @(negedge a.vif.clk);
      #4;
    end
  endtask

  task apb_wait(ctrl_apb_req r, int limit = 200);
    int n = 0;
    while (!r.done && n < limit) begin
      cycles(1);
      n++;
    end
    ctrl_log::check(r.done, "testbench", $sformatf("APB transfer to 0x%03h finished", r.addr),
                    "done", "pending");
  endtask

  task write(ctrl_side s, bit [11:0] addr, bit [31:0] data);
    ctrl_apb_req r = s.apb(1, addr, data);
    apb_wait(r);
    ctrl_log::check(!r.slverr, s.unit_rg(), $sformatf("PSLVERR of a write to 0x%03h", addr), "0",
                    "1");
  endtask

  task read(ctrl_side s, bit [11:0] addr, output bit [31:0] data);
    ctrl_apb_req r = s.apb(0, addr);
    apb_wait(r);
    data = r.rdata;
  endtask

  task expect_reg(ctrl_side s, bit [11:0] addr, bit [31:0] mask, bit [31:0] value, string what);
    bit [31:0] d;
    read(s, addr, d);
    ctrl_log::check((d & mask) == value, s.unit_rg(), what, $sformatf("0x%0h", value), $sformatf(
                    "0x%0h", d & mask));
  endtask

  // both ends leave reset together
  task start(int reset_cycles = 4);
    env.reset_end(0, reset_cycles);
    env.reset_end(1, reset_cycles);
    cycles(reset_cycles + 1);
  endtask

  task wait_until_active(int limit, string what);
    int n = 0;
    while (!(a.vif.link_active && b.vif.link_active) && n < limit) begin
      cycles(1);
      n++;
    end
    ctrl_log::check(a.vif.link_active && b.vif.link_active, "A and B rgl_flow_control", what,
                    $sformatf("both active within %0d cycles", limit), $sformatf(
                    "A state %0d B state %0d", a.vif.link_state, b.vif.link_state));
  endtask

  task traffic(bit on);
    a.traffic = on;
    b.traffic = on;
  endtask

  function bit [31:0] l0p_word(int code, bit prio);
    return 32'h8000_0000 | (32'(prio) << 2) | 32'(code);
  endfunction

  // waits until both ends use the width in both directions
  task wait_width(int code, int limit, string what, output longint took);
    int n = 0;
    while (!(a.vif.width == code && b.vif.width == code && a.exp_code == code && b.exp_code == code)
           && n < limit) begin
      cycles(1);
      n++;
    end
    took = n;
    ctrl_log::check(
        a.vif.width == code && b.vif.width == code && a.exp_code == code && b.exp_code == code,
        "A and B rgl_width_ctrl", what, $sformatf(
        "width code %0d at both ends within %0d cycles", code, limit), $sformatf(
        "A %0d (tx %0d) B %0d (tx %0d)", a.vif.width, a.exp_code, b.vif.width, b.exp_code));
  endtask

  // Lanes go idle only once the receiver has switched too, one channel delay and one flit after
  // the partner's transmitter, so checks after a change wait longer than that.
  function int settle_cycles();
    int n = env.delay + 2 * 16 + 20;
    return n > 100 ? n : 100;
  endfunction

  task check_lane_idle(string what);
    for (int i = 0; i < 2; i++) begin
      ctrl_side s = env.side[i];
      bit [LANES-1:0] used = (LANES'(1) << lanes_of(s.vif.width)) - 1;
      ctrl_log::check(s.vif.phy_lane_idle == ~used, s.unit_wc(), $sformatf("phy_lane_idle %s", what
                      ), $sformatf("%h", ~used), $sformatf("%h", s.vif.phy_lane_idle));
    end
  endtask

  // 1. INIT WITH FLITS IN FLIGHT
  task init_long_delay();
    longint ra, rb;
    env.delay = 87;
    start();
    wait_until_active(4000, "link up with an 87-cycle one-way delay");
    ra = a.ups[0] - a.first_cycle_after_reset;
    rb = b.ups[0] - b.first_cycle_after_reset;
    ctrl_log::note($sformatf("measured: link up %0d (A) and %0d (B) cycles after reset", ra, rb));
    cycles(5000);
    for (int i = 0; i < 2; i++) begin
      ctrl_side s = env.side[i];
      ctrl_log::check(
          s.ups.size() == 1 && s.downs.size() == 0 && s.vif.link_active, s.unit_fc(),
          "link up once and no link down in 5,000 cycles", "1 up 0 down active", $sformatf(
          "%0d up %0d down active=%0d", s.ups.size(), s.downs.size(), s.vif.link_active));
      ctrl_log::check(s.retrains.size() == 1, s.unit_fc(), "one retrain request after reset", "1",
                      $sformatf("%0d", s.retrains.size()));
    end
    ctrl_log::check(a.ignored_init + b.ignored_init > 0, "testbench",
                    "init flits arrived while active (the case happened)", "> 0", $sformatf(
                    "%0d", a.ignored_init + b.ignored_init));
    ctrl_log::note(
        $sformatf(
        "measured: good init flits ignored while active A %0d B %0d", a.ignored_init, b.ignored_init
        ));
  endtask

  // every init flit with heard = 1 towards A is lost
  task init_lost_heard();
    env.delay = 87;
    env.corrupt_heard_to[0] = 1;
    start();
    wait_until_active(4000, "link up with every heard=1 init flit towards A lost");
    ctrl_log::check(a.up_by_non_init, a.unit_fc(),
                    "A enters active on a good non-init flit carrying B's link-init message",
                    "non-init flit", "init flit");
    ctrl_log::note($sformatf(
                   "measured: link up %0d (A) and %0d (B) cycles after reset, %0d flits lost towards A",
                   a.ups[0] - a.first_cycle_after_reset,
                   b.ups[0] - b.first_cycle_after_reset,
                   env.corrupted[0]
                   ));
    cycles(3000);
    for (int i = 0; i < 2; i++) begin
      ctrl_side s = env.side[i];
      ctrl_log::check(s.ups.size() == 1 && s.downs.size() == 0 && s.vif.link_active, s.unit_fc(),
                      "link up once and no link down in 3,000 cycles", "1 up 0 down active",
                      $sformatf("%0d up %0d down", s.ups.size(), s.downs.size()));
    end
  endtask

  // INIT_TIMEOUT: no non-init flit reaches A after it becomes active
  task init_timeout();
    int t = 400;
    longint target;
    ctrl_apb_req r;
    env.delay = 20;
    // Every non-init flit to A is bad for longer than the bad-flit limit, which would
    // retrain before the time-out, so that limit is off here.
    r = a.apb(1, `RGL_REG_BAD_LIMIT, 0);
    r = a.apb(1, `RGL_REG_INIT_TIMEOUT, t);
    env.corrupt_non_init_to[0] = 1;
    start();
    apb_wait(r);
    wait_until_active(2000, "link up before the time-out");
    while (a.downs.size() == 0 && env.cyc < 4000) cycles(1);
    ctrl_log::check(a.downs.size() == 1, a.unit_fc(), "init time-out takes the link down", "1 down",
                    $sformatf("%0d", a.downs.size()));
    if (a.downs.size() != 0)
      ctrl_log::note($sformatf(
                     "measured: A up at %0d (R4 of its deciding flit %0d), down at %0d, INIT_TIMEOUT %0d: down - R4 = %0d",
                     a.ups[0],
                     a.ups[0] - 1,
                     a.downs[0],
                     t,
                     a.downs[0] - (a.ups[0] - 1)
                     ));

    // the partner goes down on A's next init flit, then both come up again
    while (a.ups.size() < 2 && env.cyc < 8000) cycles(1);
    ctrl_log::check(a.ups.size() == 2, a.unit_fc(), "A active again after the time-out", "2 ups",
                    $sformatf("%0d", a.ups.size()));
    ctrl_log::check(b.downs.size() == 1, b.unit_fc(),
                    "B goes down on A's init flits after the time-out", "1 down", $sformatf(
                    "%0d", b.downs.size()));

    // a non-init flit that takes effect in the last cycle of the time-out keeps the link up
    target = a.ups[1] - 1 + t;
    env.keep_lo_to[0] = target - (BEATS_FULL - 1);
    env.keep_hi_to[0] = target;
    cycles(t + 200);
    ctrl_log::check(a.downs.size() == 1 && a.vif.link_active, a.unit_fc(), $sformatf(
                    "a good non-init flit with R4 in %0d..%0d (start + INIT_TIMEOUT) keeps the link up",
                    target - (BEATS_FULL - 1),
                    target
                    ), "no second down", $sformatf("%0d downs", a.downs.size()));
    env.corrupt_non_init_to[0] = 0;
    cycles(500);
    wait_until_active(10, "link active at the end");
  endtask

  // 2. RESET OF ONE END
  task reset_one_end();
    ctrl_apb_req id_read, en_write, en_read, st_read;
    longint f;
    bit [31:0] d;
    env.delay   = 30;
    env.nak_pct = 5;
    start();
    wait_until_active(2000, "link up");
    traffic(1);
    cycles(800);
    ctrl_log::check(a.accepted_beats > 0 && b.accepted_beats > 0, "A and B rgl_flow_control",
                    "traffic flows before the reset", "beats accepted", $sformatf(
                    "A %0d B %0d", a.accepted_beats, b.accepted_beats));

    // reset A alone, with APB accesses queued for the first cycle after reset
    a.ups.delete();
    a.downs.delete();
    a.retrains.delete();
    env.reset_end(0, 6);
    id_read  = a.apb(0, `RGL_REG_ID);
    st_read  = a.apb(0, `RGL_REG_INT_STATUS);
    en_write = a.apb(1, `RGL_REG_INT_ENABLE, 32'h0000_00ff);
    en_read  = a.apb(0, `RGL_REG_INT_ENABLE);
    cycles(8);
    apb_wait(en_read);
    f = a.first_cycle_after_reset;
    ctrl_log::check(id_read.setup_cycle == f && id_read.done_cycle == f + 1, a.unit_rg(),
                    "APB read with its setup phase in the first cycle after reset", $sformatf(
                    "setup %0d done %0d", f, f + 1), $sformatf(
                    "setup %0d done %0d", id_read.setup_cycle, id_read.done_cycle));
    ctrl_log::check(id_read.rdata == `RGL_ID_VALUE && !id_read.slverr, a.unit_rg(),
                    "ID read in the first cycle after reset", $sformatf("%08h", `RGL_ID_VALUE),
                    $sformatf("%08h slverr %0d", id_read.rdata, id_read.slverr));
    ctrl_log::check(st_read.rdata == 0, a.unit_rg(), "INT_STATUS after reset", "0", $sformatf(
                    "%08h", st_read.rdata));
    ctrl_log::check(en_read.rdata == 32'hff, a.unit_rg(), "INT_ENABLE written after reset", "ff",
                    $sformatf("%08h", en_read.rdata));

    wait_until_active(3000, "both ends active again after the reset of A");
    ctrl_log::check(a.ups.size() == 1 && a.downs.size() == 0, a.unit_fc(),
                    "A comes up once after its reset", "1 up 0 down", $sformatf(
                    "%0d up %0d down", a.ups.size(), a.downs.size()));
    ctrl_log::check(b.ups.size() == 2 && b.downs.size() == 1, b.unit_fc(),
                    "B goes down once (on A's first good init flit) and comes up again",
                    "2 ups 1 down", $sformatf("%0d ups %0d downs", b.ups.size(), b.downs.size()));
    if (b.downs.size() != 0)
      ctrl_log::note($sformatf(
                     "measured: A reset released at %0d, retrain at %0d, B down at %0d, A up at %0d, B up at %0d",
                     f,
                     a.retrains.size() ? a.retrains[a.retrains.size()-1] : -1,
                     b.downs[0],
                     a.ups.size() ? a.ups[0] : -1,
                     b.ups[b.ups.size()-1]
                     ));
    cycles(1500);
    ctrl_log::check(a.vif.link_active && b.vif.link_active && b.downs.size() == 1,
                    "A and B rgl_flow_control", "link stays up after the reset", "active", "down");
    ctrl_log::check(a.accepted_beats > 0, a.unit_fc(), "traffic flows again after the reset",
                    "beats accepted", "none");
    expect_reg(a, `RGL_REG_CNT_BASE + 4 * `RGL_CNT_RETRAINS, 32'hffff_ffff, 0,
               "RETRAINS does not count the request after reset");
    expect_reg(a, `RGL_REG_INT_STATUS, 32'h3, 32'h1, "A INT_STATUS link up, no link down");
    expect_reg(b, `RGL_REG_CNT_BASE + 4 * `RGL_CNT_LINK_DOWNS, 32'hffff_ffff, 1, "B LINK_DOWNS");
    expect_reg(b, `RGL_REG_INT_STATUS, 32'h3, 32'h3, "B INT_STATUS link up and link down");
    expect_reg(a, `RGL_REG_STATUS, 32'h7, 32'h6, "A STATUS active with phy_ready");
  endtask

  // 3. CREDITS
  task credits();
    int np_before;
    bit np_seen, p_seen, c_seen, pc_seen;
    env.delay   = 40;
    env.nak_pct = 10;
    start();
    wait_until_active(2000, "link up");
    traffic(1);
    cycles(3000);
    ctrl_log::note($sformatf(
                   "measured: normal phase accepted beats A %0d B %0d, flag holds checked %0d",
                   a.accepted_beats,
                   b.accepted_beats,
                   a.held_checks + b.held_checks
                   ));
    ctrl_log::check(a.accepted_beats > 200 && b.accepted_beats > 200, "A and B rgl_flow_control",
                    "traffic flows with credits", "> 200 beats each", $sformatf(
                    "A %0d B %0d", a.accepted_beats, b.accepted_beats));

    // exhaustion: B holds every return for A's packets
    b.stall_returns = 1;
    b.stall_np = 1;
    cycles(5000);
    ctrl_log::check(a.vif.credit_ready == 3'b000, a.unit_fc(),
                    "credit flags all low once A's credits are exhausted", "000", $sformatf(
                    "%03b", a.vif.credit_ready));
    np_before = a.lim[2];

    // returns resume except the non-posted request releases; A favours small non-posted packets
    b.stall_returns = 0;
    a.prefer_np = 1;
    for (int i = 0; i < 3000; i++) begin
      cycles(1);
      if (a.vif.credit_ready[0]) p_seen = 1;
      if (a.vif.credit_ready[2]) c_seen = 1;
    end
    pc_seen = p_seen && c_seen;
    ctrl_log::check(a.lim[2] == 16'(np_before), a.unit_fc(),
                    "non-posted header limit moves only with m_rx_np_done", $sformatf(
                    "%0d", np_before), $sformatf("%0d", a.lim[2]));
    ctrl_log::check(b.ret_tot[2] == 0 || a.lim[2] == 16'(b.size_of(2) + b.ret_tot[2]), b.unit_fc(),
                    "advertised non-posted header limit", "size + np_done pulses", $sformatf(
                    "%0d", a.lim[2]));
    ctrl_log::check(a.vif.credit_ready[1] == 1'b0 && 16'(a.lim[2] - a.used[2]) < (LARGE ? 8 : 2),
                    a.unit_fc(),
                    "non-posted headers exhausted and flag low while no request is released",
                    "flag 0, available headers below the flag charge", $sformatf(
                    "flag %0d available %0d", a.vif.credit_ready[1], 16'(a.lim[2] - a.used[2])));
    ctrl_log::check(pc_seen, a.unit_fc(), "posted and completion flags back after the returns",
                    "both seen set", $sformatf("%03b", a.vif.credit_ready));
    b.stall_np = 0;
    np_seen = 0;
    for (int i = 0; i < 2000; i++) begin
      cycles(1);
      if (a.vif.credit_ready[1]) np_seen = 1;
    end
    ctrl_log::check(np_seen && a.lim[2] != 16'(np_before), a.unit_fc(),
                    "non-posted flag and limit back after m_rx_np_done pulses", "seen", $sformatf(
                    "flag seen %0d limit %0d", np_seen, a.lim[2]));
    a.prefer_np = 0;

    // credit updates lost in the channel, both ways
    env.corrupt_credit_pct_to[0] = 70;
    env.corrupt_credit_pct_to[1] = 70;
    cycles(3000);
    ctrl_log::note(
        $sformatf(
        "measured: flits lost towards A %0d, towards B %0d", env.corrupted[0], env.corrupted[1]));
    env.corrupt_credit_pct_to[0] = 0;
    env.corrupt_credit_pct_to[1] = 0;

    // drain and compare the limits with the returns
    traffic(0);
    cycles(2500);
    for (int i = 0; i < 2; i++) begin
      ctrl_side s = env.side[i];
      ctrl_side r = s.partner;
      for (int k = 0; k < 8; k++) begin
        ctrl_log::check(s.lim[k] == 16'(r.size_of(k) + r.ret_tot[k]), r.unit_fc(), $sformatf(
                        "limit of select %0d after lost updates (repaired by later ones)", k),
                        $sformatf("%0d", 16'(r.size_of(k) + r.ret_tot[k])), $sformatf(
                        "%0d", s.lim[k]));
        ctrl_log::check(16'(s.lim[k] - s.used[k]) == 16'(r.size_of(k)), s.unit_fc(), $sformatf(
                        "every credit of select %0d back after the drain", k), $sformatf(
                        "%0d", r.size_of(k)), $sformatf("%0d", 16'(s.lim[k] - s.used[k])));
      end
      ctrl_log::check(s.vif.credit_ready == 3'b111, s.unit_fc(), "all flags set after the drain",
                      "111", $sformatf("%03b", s.vif.credit_ready));
    end
    ctrl_log::note($sformatf(
                   "measured: beats A %0d B %0d, updates applied A %0d B %0d, credit messages sent A %0d B %0d, flag holds %0d",
                   a.accepted_beats,
                   b.accepted_beats,
                   a.updates_applied,
                   b.updates_applied,
                   a.credit_msgs,
                   b.credit_msgs,
                   a.held_checks + b.held_checks
                   ));
    ctrl_log::check(a.held_checks + b.held_checks > 50, "testbench",
                    "beats waited with their flags set (the case happened)", "> 50", $sformatf(
                    "%0d", a.held_checks + b.held_checks));
  endtask

  // 4. L0P
  task l0p_setup();
    env.delay   = 25;
    env.nak_pct = 5;
    start();
    wait_until_active(2000, "link up");
    traffic(1);
    cycles(300);
  endtask

  task change(ctrl_side s, int code, string what);
    longint took, idle0, idle1, ans;
    int dones = s.l0p_dones.size();
    idle0 = a.idle_beats + b.idle_beats;
    write(s, `RGL_REG_L0P_REQUEST, l0p_word(code, 0));
    wait_width(code, 6000, what, took);
    cycles(settle_cycles());
    idle1 = a.idle_beats + b.idle_beats;
    ctrl_log::check(s.l0p_dones.size() == dones + 1, s.unit_wc(), $sformatf("%s counted done", what
                    ), $sformatf("%0d", dones + 1), $sformatf("%0d", s.l0p_dones.size()));
    ans = s.partner.answer_delays.size() ? s.partner.answer_delays[s.partner.answer_delays.size()-1] : -1;
    ctrl_log::note($sformatf(
                   "measured: %s took %0d cycles, answer %0d cycles after R4 of the request, idle beat cycles (both ends) %0d, echo-window hits %0d",
                   what,
                   took,
                   ans,
                   idle1 - idle0,
                   a.window_hits + b.window_hits
                   ));
    ctrl_log::check(idle1 - idle0 <= 2 * beats_of(code) * 2, "A and B rgl_width_ctrl", $sformatf(
                    "%s costs at most two idle flit slots per end", what), $sformatf(
                    "<= %0d idle beat cycles", 2 * beats_of(code) * 2), $sformatf(
                    "%0d", idle1 - idle0));
    expect_reg(s, `RGL_REG_L0P_STATUS, 32'h7f & ~32'h7, (32'(code) << 5) | (32'd1 << 3), $sformatf(
               "L0P_STATUS after %s", what));
    expect_reg(s, `RGL_REG_STATUS, 32'h18, 32'(code) << 3, $sformatf("STATUS width after %s", what
               ));
    check_lane_idle($sformatf("after %s", what));
  endtask

  task l0p_change();
    int narrowest = LARGE ? 3 : 2;
    int rej;
    bit [31:0] d;
    l0p_setup();
    change(a, 1, "A request to half width");
    change(a, 0, "A request back to full width");
    for (int code = 2; code <= narrowest; code++) begin
      change(b, code, $sformatf("B request to width code %0d", code));
      change(b, 0, "B request back to full width");
    end

    // local rejects
    rej = a.l0p_rejects.size();
    write(a, `RGL_REG_L0P_REQUEST, l0p_word(0, 0));
    cycles(20);
    ctrl_log::check(a.l0p_rejects.size() == rej + 1, a.unit_wc(),
                    "request for the width in force rejected", $sformatf("%0d", rej + 1), $sformatf(
                    "%0d", a.l0p_rejects.size()));
    expect_reg(a, `RGL_REG_L0P_STATUS, 32'h18, 32'd2 << 3, "L0P_STATUS outcome rejected");
    if (!LARGE) begin
      write(a, `RGL_REG_L0P_REQUEST, l0p_word(3, 0));
      cycles(20);
      ctrl_log::check(a.l0p_rejects.size() == rej + 2, a.unit_wc(),
                      "request for width code 3 on the small build rejected", $sformatf(
                      "%0d", rej + 2), $sformatf("%0d", a.l0p_rejects.size()));
      rej++;
    end
    rej = a.l0p_rejects.size();
    begin
      ctrl_apb_req r1 = a.apb(1, `RGL_REG_L0P_REQUEST, l0p_word(1, 0));
      ctrl_apb_req r2 = a.apb(1, `RGL_REG_L0P_REQUEST, l0p_word(2, 0));
      longint took;
      apb_wait(r2);
      wait_width(1, 6000, "first of two back-to-back requests", took);
      ctrl_log::check(a.l0p_rejects.size() == rej + 1, a.unit_wc(),
                      "request while one is in progress counted rejected", $sformatf("%0d", rej + 1
                      ), $sformatf("%0d", a.l0p_rejects.size()));
    end
    change(a, 0, "A request back to full width");
    read(a, `RGL_REG_CNT_BASE + 4 * `RGL_CNT_L0P_DONE, d);
    ctrl_log::check(d == a.l0p_dones.size(), a.unit_rg(), "L0P_DONE counter", $sformatf(
                    "%0d", a.l0p_dones.size()), $sformatf("%0d", d));
  endtask

  task l0p_abandon();
    longint took;
    int limit;
    l0p_setup();
    for (int round = 0; round < 2; round++) begin
      limit = round ? 875 : 600;
      write(a, `RGL_REG_L0P_ABANDON_LIMIT, limit);
      env.corrupt_request_to[1] = 1;
      a.req_sent_first = -1;
      write(a, `RGL_REG_L0P_REQUEST, l0p_word(1, 0));
      while (a.l0p_abandons.size() < round + 1 && env.cyc < 60000) cycles(1);
      ctrl_log::check(a.l0p_abandons.size() == round + 1, a.unit_wc(),
                      "request abandoned when the partner never answers", "abandoned", "not");
      if (a.l0p_abandons.size() == round + 1) begin
        longint at = a.l0p_abandons[round];
        ctrl_log::note($sformatf(
                       "measured: request sent at %0d, abandoned at %0d, limit %0d: %0d cycles",
                       a.req_sent_first,
                       at,
                       limit,
                       at - a.req_sent_first
                       ));
        ctrl_log::check(at == a.req_sent_first + limit, a.unit_wc(),
                        "abandon in (request sent) + L0P_ABANDON_LIMIT", $sformatf(
                        "cycle %0d", a.req_sent_first + limit), $sformatf(
                        "cycle %0d (%0d after)", at, at - a.req_sent_first));
      end
      cycles(50);
      env.corrupt_request_to[1] = 0;
      ctrl_log::check(a.vif.width == 0 && b.vif.width == 0 && a.exp_code == 0 && b.exp_code == 0,
                      "A and B rgl_width_ctrl", "width unchanged after an abandon", "0", $sformatf(
                      "A %0d B %0d", a.vif.width, b.vif.width));
      expect_reg(a, `RGL_REG_L0P_STATUS, 32'h18, 32'd3 << 3, "L0P_STATUS outcome abandoned");
      expect_reg(a, `RGL_REG_CNT_BASE + 4 * `RGL_CNT_L0P_ABANDONED, 32'hffff_ffff, round + 1,
                 "L0P_ABANDONED counter");
    end
    change(a, 1, "request after the abandons");
    change(a, 0, "back to full width");
  endtask

  task crossing(int code_a, bit prio_a, int code_b, bit prio_b, int want, ctrl_side winner,
                string what);
    longint took;
    int da = a.l0p_dones.size(), db = b.l0p_dones.size();
    int ra = a.l0p_rejects.size(), rb = b.l0p_rejects.size();
    ctrl_apb_req qa, qb;
    ctrl_side loser = winner.partner;
    int dw = winner.l0p_dones.size(), rl = loser.l0p_rejects.size();
    qa = a.apb(1, `RGL_REG_L0P_REQUEST, l0p_word(code_a, prio_a));
    qb = b.apb(1, `RGL_REG_L0P_REQUEST, l0p_word(code_b, prio_b));
    apb_wait(qa);
    apb_wait(qb);
    ctrl_log::check(qa.done_cycle == qb.done_cycle, "testbench", "requests written in one cycle",
                    "same cycle", "different");
    wait_width(want, 6000, what, took);
    cycles(100);
    ctrl_log::check(
        winner.l0p_dones.size() == dw + 1 && loser.l0p_rejects.size() == rl + 1, $sformatf(
        "%s and %s rgl_width_ctrl", winner.name, loser.name), $sformatf(
        "%s: %s counts done, %s counts its request rejected", what, winner.name, loser.name),
        "1 done 1 rejected", $sformatf(
        "%0d done %0d rejected", winner.l0p_dones.size() - dw, loser.l0p_rejects.size() - rl));
    ctrl_log::note($sformatf("measured: %s reached in %0d cycles", what, took));
  endtask

  task l0p_crossing();
    env.expect_answer = 0;
    l0p_setup();
    crossing(1, 0, 2, 0, 1, a, "crossing, no priority: higher width wins");
    change(a, 0, "back to full width");
    crossing(1, 0, 2, 1, 2, b, "crossing, lower width with priority wins");
    change(b, 0, "back to full width");
    crossing(2, 1, 1, 1, 1, b, "crossing, both priority: higher width wins");
    change(a, 0, "back to full width");
  endtask

  task l0p_corrupt();
    longint took;
    int aa, ba;
    l0p_setup();

    // lost announcements: no receiver arms, each transmitter announces a new index
    env.corrupt_announce_to[1] = 2;
    env.corrupt_announce_to[0] = 1;
    change(a, 1, "change with lost announcements");
    ctrl_log::note($sformatf(
                   "measured: announcements sent A %0d B %0d, echoes sent A %0d B %0d",
                   a.announces,
                   b.announces,
                   a.echoes_sent,
                   b.echoes_sent
                   ));
    ctrl_log::check(a.announces >= 3 && b.announces >= 2, "A and B rgl_width_ctrl",
                    "a new index announced after each lost announcement", "A >= 3 B >= 2",
                    $sformatf("A %0d B %0d", a.announces, b.announces));
    env.corrupt_announce_to[0] = 2;
    change(b, 0, "growth with lost announcements");
    ctrl_log::check(env.replay_retrains == 0, "A and B rgl_width_ctrl",
                    "no run of bad flits with lost announcements only", "0 retrains", $sformatf(
                    "%0d", env.replay_retrains));

    // a lost echo: the echoing receiver switches alone, the bad flits end in retraining and both
    // ends return to full width
    aa = a.l0p_abandons.size();
    ba = b.l0p_abandons.size();
    env.corrupt_echo_to[0] = 1;
    write(a, `RGL_REG_L0P_REQUEST, l0p_word(1, 0));
    while (env.replay_retrains == 0 && env.cyc < 30000) cycles(1);
    ctrl_log::check(env.replay_retrains == 1, "A and B rgl_width_ctrl",
                    "a lost echo ends in retraining", "1 retrain", $sformatf(
                    "%0d", env.replay_retrains));
    cycles(env.train_cycles + 100);
    wait_width(0, 3000, "full width after the retraining that follows a lost echo", took);
    ctrl_log::note($sformatf(
                   "measured: abandons counted after the lost echo A %0d B %0d",
                   a.l0p_abandons.size(),
                   b.l0p_abandons.size()
                   ));
    ctrl_log::check(
        a.l0p_abandons.size() == aa + 1 && b.l0p_abandons.size() == ba, "A and B rgl_width_ctrl",
        "the change cancelled by retraining is counted abandoned once, by A whose request it was",
        "A 1 B 0", $sformatf("A %0d B %0d", a.l0p_abandons.size() - aa, b.l0p_abandons.size() - ba
        ));
    cycles(1000);
    ctrl_log::check(
        a.vif.width == 0 && b.vif.width == 0 && a.exp_code == 0 && b.exp_code == 0 &&
                    a.vif.link_active && b.vif.link_active,
        "A and B rgl_width_ctrl", "full width and active after the retraining", "0 0 active",
        $sformatf("A %0d B %0d", a.vif.width, b.vif.width));
    change(a, 1, "clean change after the lost echo");
    change(a, 0, "back to full width");
  endtask

  task l0p_retrain();
    longint took;
    int ab;
    l0p_setup();
    ab = a.l0p_abandons.size();
    write(a, `RGL_REG_L0P_REQUEST, l0p_word(1, 0));
    while (a.announces == 0 && env.cyc < 20000) cycles(1);
    ctrl_log::check(a.announces > 0 && a.exp_code == 0, a.unit_wc(),
                    "announcement before the switch", "announced", "not announced");
    write(a, `RGL_REG_CONTROL, 1);
    cycles(env.train_cycles + 200);
    wait_width(0, 3000, "full width after a retrain in the middle of a change", took);
    ctrl_log::check(a.l0p_abandons.size() == ab + 1, a.unit_wc(),
                    "change cancelled by retraining counted abandoned", $sformatf("%0d", ab + 1),
                    $sformatf("%0d", a.l0p_abandons.size()));
    cycles(2000);
    ctrl_log::check(a.vif.width == 0 && b.vif.width == 0 && a.exp_code == 0 && b.exp_code == 0,
                    "A and B rgl_width_ctrl", "no switch after the cancelled change", "0",
                    $sformatf("A %0d B %0d", a.vif.width, b.vif.width));
    change(a, 1, "change after the retrain");
    write(b, `RGL_REG_CONTROL, 1);
    cycles(env.train_cycles + 200);
    wait_width(0, 3000, "full width after a retrain at half width", took);
    cycles(500);
    ctrl_log::check(a.vif.link_active && b.vif.link_active, "A and B rgl_flow_control",
                    "link stays active through retraining", "active", "down");
    retrain_request();
  endtask

  // A software request made while the PHY retrains is not taken up and counts as rejected.
  task retrain_request();
    int rj = a.l0p_rejects.size(), rq = a.requests_sent, n = 0;
    bit [31:0] cnt0;
    longint took;
    bit [11:0] cnt_addr = `RGL_REG_CNT_BASE + 4 * `RGL_CNT_L0P_REJECTED;
    read(a, cnt_addr, cnt0);
    write(a, `RGL_REG_INT_STATUS, 32'hff);
    write(a, `RGL_REG_CONTROL, 1);
    while (env.phy_ready && n < 20) begin
      cycles(1);
      n++;
    end
    write(a, `RGL_REG_L0P_REQUEST, l0p_word(1, 0));
    n = 0;
    while (a.l0p_rejects.size() == rj && n < 4) begin
      cycles(1);
      n++;
    end
    ctrl_log::check(!env.phy_ready && a.l0p_rejects.size() == rj + 1, a.unit_wc(),
                    "request written while the PHY retrains is counted rejected at once",
                    "PHY retraining, 1 rejected", $sformatf(
                    "phy_ready %0d, %0d rejected", env.phy_ready, a.l0p_rejects.size() - rj));
    cycles(env.train_cycles + 300);
    ctrl_log::check(a.l0p_rejects.size() == rj + 1 && a.requests_sent == rq, a.unit_wc(),
                    "request during retraining rejected once and never sent", "1 rejected 0 sent",
                    $sformatf(
                    "%0d rejected %0d sent", a.l0p_rejects.size() - rj, a.requests_sent - rq));
    expect_reg(a, `RGL_REG_L0P_STATUS, 32'h18, 32'd2 << 3,
               "L0P_STATUS outcome rejected after a request during retraining");
    expect_reg(a, cnt_addr, 32'hffff_ffff, cnt0 + 1,
               "L0P_REJECTED counts the request made during retraining");
    expect_reg(a, `RGL_REG_INT_STATUS, 32'h40, 32'h40,
               "INT_STATUS L0P_FAIL after a request during retraining");
    wait_width(0, 10, "full width after a request during retraining", took);
  endtask

  task run(string name);
    case (name)
      "init_long_delay": init_long_delay();
      "init_lost_heard": init_lost_heard();
      "init_timeout": init_timeout();
      "reset_one_end": reset_one_end();
      "credits": credits();
      "l0p_change": l0p_change();
      "l0p_abandon": l0p_abandon();
      "l0p_crossing": l0p_crossing();
      "l0p_corrupt": l0p_corrupt();
      "l0p_retrain": l0p_retrain();
      default: ctrl_log::fail("testbench", "test name", "a known test", name);
    endcase
  endtask
endclass
