// L0P REQUEST IN THE CYCLE AFTER A SWITCH
// Included into class rgl_tests. A writes L0P_REQUEST so that the request
// takes effect in the cycle after its transmitter has decided to switch to
// the narrowest width. The request is then taken by the last flit at the
// old width, while the framing already runs at the new one. On the small
// build the new width is x1, whose flits send their link payload a cycle
// later than the old width's. Timers (L0p abandon): the abandon timer starts
// in the cycle the request is sent, and the request is abandoned in start +
// L0P_ABANDON_LIMIT, so the L0P_FAIL interrupt rises in the cycle after. The
// limit is shorter than the partner's fastest answer.
//
// The write is placed from the announced switch index: the switch flit's
// first beat is on phy_tx_data 7 cycles after the switch decision (4 on the
// large build), and a write whose setup phase is in cycle P moves L0p
// control in P + 2. The test checks that its request went out in the last
// flit at the old width, so that a run which misses the case fails rather
// than passes.

task test_l0p_request_after_switch();
  int first[2], narrow, s0, k_ann, k_req, n, cycles_per_flit, limit, trial;
  longint t_ann, switch_at, want_setup, t_req;
  bit [`RGL_FIDX_W-1:0] index;
  rgl_apb_req r;
  fork
    l0p_irq_watch();
  join_none
  limit = l0p_plusarg_int("abandon", 40);
  bring_up(l0p_plusarg_int("delay", $urandom_range(30, 60)));
  l0p_read_counts();
  set_traffic(60, 10, 1, 64, 100, -1);
  src[0].enable = 1;
  src[1].enable = 1;
  wait_cycles(100);
  // the width before the switch: full, then the next narrower
  first = '{0, 1};
  narrow = TB_NARROWEST;
  foreach (first[trial]) begin
    if (first[trial] != 0)
      l0p_change(0, first[trial], $sformatf("trial %0d, to %s", trial, l0p_x(first[trial])));
    wait_cycles($urandom_range(0, 63));
    // the change to the narrowest width, up to its announcement
    s0 = model.l0p_sent[0].size();
    l0p_request(0, narrow, 0);
    k_ann = -1;
    for (int c = 0; c < 2000 && k_ann < 0; c++) begin
      wait_cycles(1);
      k_ann = l0p_find_sent(0, `RGL_L0P_OP_ANNOUNCE, s0);
    end
    if (k_ann < 0) begin
      finish($sformatf("trial %0d: no announcement of A's change to %s", trial, l0p_x(narrow)));
      return;
    end
    t_ann = model.l0p_sent_cycle[0][k_ann];
    index = model.l0p_sent[0][k_ann][`RGL_L0P_INDEX];
    n = int'(`RGL_FIDX_W'(index - `RGL_FIDX_W'(model.l0p_sent_index[0][k_ann])));
    cycles_per_flit = 16 / model.tx_w[0];
    switch_at = t_ann + 1 + longint'(n - 1) * cycles_per_flit;
    // the switch flit's first share is placed in the cycle after the decision and leaves 6
    // cycles later on the small build, 3 on the large
    want_setup = switch_at - (TB_SMALL ? 8 : 5);
    write_reg(0, `RGL_REG_L0P_ABANDON_LIMIT, limit);
    l0p_arm_irq(0, `RGL_INT_L0P_FAIL);
    if (now >= want_setup - 1) begin
      finish($sformatf("trial %0d: cycle %0d passed before the request could be placed", trial,
                       want_setup));
      return;
    end
    while (now < want_setup - 1) wait_cycles(1);
    s0 = model.l0p_sent[0].size();
    rgl_report::info($sformatf(
                     "trial %0d: switch flit %0d announced in cycle %0d, first beat due in %0d; A requests %s",
                     trial,
                     index,
                     t_ann,
                     switch_at,
                     l0p_x(
                         first[trial]
                     )
                     ));
    r = apb[0].push(1, `RGL_REG_L0P_REQUEST, {1'b1, 28'h0, 1'b0, 2'(first[trial])});
    apb_wait(r);
    wait_cycles(limit + 200);
    k_req = l0p_find_sent(0, `RGL_L0P_OP_REQ, s0);
    if (r.setup_cycle != want_setup || model.sw_cycle[0].size() == 0 ||
        model.sw_cycle[0][$] != switch_at || k_req < 0) begin
      finish($sformatf(
             "trial %0d: case not reached (write setup in %0d, wanted %0d; last switch in %0d, predicted %0d; request %s)",
             trial,
             r.setup_cycle,
             want_setup,
             model.sw_cycle[0].size() ? model.sw_cycle[0][$] : -1,
             switch_at,
             k_req < 0 ? "not sent" : "sent"));
      return;
    end
    t_req = model.l0p_sent_cycle[0][k_req];
    if (t_req != switch_at - 1) begin
      finish($sformatf(
             "trial %0d: case not reached: request sent in cycle %0d, not in the last flit before the switch (%0d)",
             trial,
             t_req,
             switch_at - 1
             ));
      return;
    end
    rgl_report::info($sformatf(
                     "trial %0d: request sent in cycle %0d at x%0d, L0P_FAIL interrupt in %0d, expected %0d",
                     trial,
                     t_req,
                     TB_LANES >> first[trial],
                     l0p_irq_rise[0],
                     t_req + limit + 1
                     ));
    if (l0p_irq_rise[0] != t_req + limit + 1)
      rgl_report::error($sformatf(
                        "trial %0d: A: L0P_FAIL interrupt first seen in cycle %0d, expected %0d (request sent in %0d at the end of the %s flits, L0P_ABANDON_LIMIT %0d, acts in %0d)",
                        trial,
                        l0p_irq_rise[0],
                        t_req + limit + 1,
                        t_req,
                        l0p_x(
                            first[trial]
                        ),
                        limit,
                        t_req + limit
                        ));
    l0p_out[0] = L0P_OUT_ABANDONED;
    write_reg(0, `RGL_REG_L0P_ABANDON_LIMIT, `RGL_DEF_L0P_ABANDON_LIMIT);
    write_reg(0, `RGL_REG_INT_ENABLE, 0);
    // B may still ack after the abandon, and A then follows; otherwise A
    // changes back itself
    wait_cycles(1500);
    if (!l0p_both_at(first[trial])) l0p_change(0, first[trial], $sformatf("trial %0d, back", trial));
    if (first[trial] != 0) l0p_change(1, 0, $sformatf("trial %0d, to full width", trial));
    l0p_read_counts();
  end
  l0p_finish_traffic();
endtask
