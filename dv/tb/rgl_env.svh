// ENVIRONMENT
// One process steps every component in a fixed order: the drive phase runs at
// the falling edge (so registered outputs such as s_tx_credit_ready already
// hold the current cycle's value), the sample phase at the rising edge, where
// every handshake of the cycle is read before any register updates.
class rgl_env;
  virtual rgl_port_if vif              [2];
  rgl_source          src              [2];
  rgl_sink            snk              [2];
  rgl_apb_master      apb              [2];
  rgl_phy             phy;
  rgl_ref_model       model;

  string              test_name;
  longint             now;
  longint             max_cycles            = 60000;
  int                 packets               = 600;

  // reset control
  bit                 rst_req          [2];
  longint             rst_release      [2];
  bit                 probe_on_release [2];
  rgl_apb_req         probe            [2];
  bit                 rst_drv          [2];
  bit                 rst_prev         [2];
  bit                 seen_reset       [2];
  longint             first_after_reset[2];
  longint             release_cycle    [2];
  longint             last_reset_cycle;
  int                 ready_run        [2];
  phy_vec_t           sent_phy         [$];
  bit                 gap_reported     [2];
  bit                 finished;
  bit                 rst_low_prev     [2];
  longint             gap_start        [2];
  // No beat is sent after a rise of phy_ready from a slot that began before
  // it, so on the small build the first beat can wait for the end of an x1
  // slot and the share lag (22 cycles).
  localparam int TX_GAP_GRACE = TB_SMALL ? 22 : 16;
  int link_downs_seen;
  bit link_up_prev[2] = '{1, 1};
  longint link_lost_at = -1000;  // last fall of phy_link_up at either end
  int switches_seen[2];

  function new(virtual rgl_port_if va, virtual rgl_port_if vb);
    vif[0] = va;
    vif[1] = vb;
    model = new();
    phy = new(va, vb);
    for (int i = 0; i < 2; i++) begin
      src[i] = new($sformatf("source %s", rgl_ref_model::inst(i)), vif[i]);
      snk[i] = new($sformatf("sink %s", rgl_ref_model::inst(i)), vif[i], 1 - i);
      apb[i] = new($sformatf("APB %s", rgl_ref_model::inst(i)), vif[i]);
      rst_req[i] = 1;
      rst_release[i] = 16;
      probe_on_release[i] = 1;
      rst_drv[i] = 0;
      rst_prev[i] = 0;
      first_after_reset[i] = -1;
      rst_low_prev[i] = 1;  // rst_n is low from time zero, before the first edge
    end
    last_reset_cycle = 0;
    drive_idle();
  endfunction

  // time-zero values
  function void drive_idle();
    for (int i = 0; i < 2; i++) begin
      vif[i].rst_n = 1'b0;
      vif[i].s_tx_valid = 1'b0;
      vif[i].s_tx_data = '0;
      vif[i].s_tx_seg_valid = '0;
      vif[i].s_tx_start = '0;
      vif[i].s_tx_end = '0;
      vif[i].s_tx_offset = '0;
      vif[i].s_tx_empty = '0;
      vif[i].s_tx_class = '0;
      vif[i].s_tx_length = '0;
      vif[i].m_rx_ready = 1'b0;
      vif[i].m_rx_np_done = 1'b0;
      vif[i].phy_rx_data = '0;
      vif[i].phy_rx_valid = 1'b0;
      vif[i].phy_link_up = 1'b1;
      vif[i].phy_ready = 1'b1;
      vif[i].phy_lane_ready = '1;
      vif[i].psel = 1'b0;
      vif[i].penable = 1'b0;
      vif[i].pwrite = 1'b0;
      vif[i].paddr = '0;
      vif[i].pwdata = '0;
      vif[i].pstrb = '0;
      vif[i].pprot = '0;
    end
  endfunction

  // CYCLE LOOP
  task clock_loop();
    now = 0;
    @(negedge vif[0].clk);
    forever begin
      rgl_report::now = now;
      drive_all(now);
      @(posedge vif[0].clk);
      sample_all(now);
      @(negedge vif[0].clk);
      now++;
    end
  endtask

  function void drive_all(longint n);
    bit ready;
    for (int i = 0; i < 2; i++) begin
      if (rst_req[i] && rst_release[i] == n) rst_req[i] = 0;
      rst_drv[i]   = !rst_req[i];
      vif[i].rst_n = rst_drv[i];
      if (rst_drv[i] && !rst_prev[i]) begin
        first_after_reset[i] = n;
        release_cycle[i] = n;
        if (probe_on_release[i]) begin
          probe[i] = apb[i].push(0, `RGL_REG_ID, 0, 0, 1);
          probe_on_release[i] = 0;
          // a beat offered in the first cycle after reset must wait for the link
          src[i].force_next = !$test$plusargs("no_first_cycle_beat");
        end
      end
      rst_prev[i] = rst_drv[i];
    end
    phy.drive(n);
    for (int i = 0; i < 2; i++) begin
      src[i].drive(n, rst_drv[i]);
      snk[i].drive(n, ready);
      apb[i].drive(n, rst_drv[i]);
    end
  endfunction

  function rgl_beat_t tx_beat(int i);
    rgl_beat_t b;
    b.data = vif[i].s_tx_data;
    b.seg_valid = vif[i].s_tx_seg_valid;
    b.start = vif[i].s_tx_start;
    b.stop = vif[i].s_tx_end;
    b.offset = vif[i].s_tx_offset;
    b.empty = vif[i].s_tx_empty;
    b.cls = vif[i].s_tx_class;
    b.length = vif[i].s_tx_length;
    b.abort = '0;
    return b;
  endfunction

  function bit link_quiet();
    return !model.recovering[0] && !model.recovering[1] &&
        model.tx_state[0] == TXS_ACTIVE && model.tx_state[1] == TXS_ACTIVE &&
        now > last_reset_cycle + 50 && now > link_lost_at + 8 &&
        vif[0].phy_link_up === 1'b1 && vif[1].phy_link_up === 1'b1;
  endfunction

  function void port_checks(int i);
    string who;
    who = rgl_ref_model::inst(i);
    if (!rst_drv[i]) begin
      if (vif[i].s_tx_ready !== 1'b0)
        rgl_report::error($sformatf(
                          "%s: s_tx_ready is %b while rst_n is low", who, vif[i].s_tx_ready));
      if (vif[i].m_rx_valid !== 1'b0)
        rgl_report::error($sformatf(
                          "%s: m_rx_valid is %b while rst_n is low", who, vif[i].m_rx_valid));
      if (vif[i].pready !== 1'b0)
        rgl_report::error($sformatf("%s: PREADY is %b while rst_n is low", who, vif[i].pready));
      // registered outputs are quiet from the first edge that samples rst_n low
      if (rst_low_prev[i] && (vif[i].phy_tx_valid !== 1'b0 || vif[i].phy_retrain !== 1'b0 ||
          vif[i].irq !== 1'b0 || vif[i].phy_lane_idle !== '0))
        rgl_report::error($sformatf(
                          "%s: while rst_n is low phy_tx_valid %b phy_retrain %b irq %b phy_lane_idle %h (all must be 0)",
                          who,
                          vif[i].phy_tx_valid,
                          vif[i].phy_retrain,
                          vif[i].irq,
                          vif[i].phy_lane_idle
                          ));
      ready_run[i] = 0;
      rst_low_prev[i] = 1;
      return;
    end
    rst_low_prev[i] = 0;
    if (!seen_reset[i]) begin
      return;
    end
    if ($isunknown(
            {
              vif[i].s_tx_ready,
              vif[i].s_tx_credit_ready,
              vif[i].m_rx_valid,
              vif[i].phy_tx_valid,
              vif[i].phy_retrain,
              vif[i].irq,
              vif[i].phy_lane_idle
            }
        ))
      rgl_report::error($sformatf(
                        "%s: unknown control output (s_tx_ready %b credit_ready %b m_rx_valid %b phy_tx_valid %b phy_retrain %b irq %b lane_idle %h)",
                        who,
                        vif[i].s_tx_ready,
                        vif[i].s_tx_credit_ready,
                        vif[i].m_rx_valid,
                        vif[i].phy_tx_valid,
                        vif[i].phy_retrain,
                        vif[i].irq,
                        vif[i].phy_lane_idle
                        ));
    if (vif[i].psel === 1'b1 && $isunknown(vif[i].pready))
      rgl_report::error($sformatf("%s: PREADY unknown", who));
    if (vif[i].phy_tx_valid === 1'b1 && $isunknown(vif[i].phy_tx_data))
      rgl_report::error($sformatf("%s: unknown bits in phy_tx_data", who));
    // flits back to back while the PHY is ready
    ready_run[i] = phy.ready ? ready_run[i] + 1 : 0;
    if (ready_run[i] > TX_GAP_GRACE && vif[i].phy_tx_valid !== 1'b1 && !gap_reported[i]) begin
      rgl_report::error(
          $sformatf("%s: no beat on phy_tx %0d cycles after phy_ready rose", who, ready_run[i]));
      gap_reported[i] = 1;
      gap_start[i] = now;
    end
    if (gap_reported[i] && vif[i].phy_tx_valid === 1'b1)
      rgl_report::info(
          $sformatf("%s: phy_tx beats resume after a gap of %0d cycles", who, now - gap_start[i]));
    if (vif[i].phy_tx_valid === 1'b1 || ready_run[i] == 0) gap_reported[i] = 0;
  endfunction

  function void sample_all(longint n);
    rgl_beat_t b;
    phy_vec_t p;
    int downs;
    for (int i = 0; i < 2; i++) begin
      port_checks(i);
      if (!rst_drv[i]) begin
        if (!seen_reset[i] || first_after_reset[i] >= 0) begin
          model.instance_reset(i);
          snk[1-i].clear_np();
          first_after_reset[i] = -1;
          last_reset_cycle = n;
        end
        seen_reset[i] = 1;
      end
    end

    // transmit monitors
    for (int i = 0; i < 2; i++) begin
      model.nop_hist[i][n%4096] = 0;
      model.last_tx_new[i] = 0;
      model.last_tx_mid[i] = 0;
      model.last_tx_pfx[i] = -1;
      if (!rst_drv[i]) continue;
      if (vif[i].s_tx_valid === 1'b1 && vif[i].s_tx_ready === 1'b1) begin
        if (!model.is_active(i, n) && !model.txp[i].open)
          rgl_report::error(
              $sformatf(
              "%s: s_tx beat accepted while the link is not active", rgl_ref_model::inst(i)));
        b = tx_beat(i);
        model.tx_beat(i, b, n);
      end
      if (vif[i].phy_tx_valid === 1'b1) begin
        bit last;
        p = vif[i].phy_tx_data;
        last = model.tx_beat_in(i, p, n, phy.ready);
        phy.ch[i].tx_w = model.cur_w[i];
        phy.ch[i].tx_b = model.cur_b[i];
        phy.ch[i].tx_last = last;
        if (last) phy.ch[i].tx_flit = model.tx_asm[i];
      end
      // framing restarts with the first beat after phy_ready rises
      if (!phy.ready) begin
        model.ready_low_any = n;
        model.tx_restart[i] = 1;
        model.ready_low_at[i] = n;
        model.pend_cancel(i, n);
      end
      else if (vif[i].phy_tx_valid !== 1'b1 && model.tx_state[i] == TXS_ACTIVE)
        model.st_missing_slots[i] += 1.0 / (16 / model.tx_w[i]);
      // a wider flit needs its lanes awake at both ends
      if (model.st_switches[i] != switches_seen[i]) begin
        switches_seen[i] = model.st_switches[i];
        for (int l = 0; l < model.tx_w[i]; l++)
        if (!phy.lane_ready[i][l] || !phy.lane_ready[1-i][l]) begin
          rgl_report::error($sformatf(
                            "phy_tx of %s: x%0d in use while lane %0d is not ready (ready A %h, B %h)",
                            rgl_ref_model::inst(
                                i
                            ),
                            model.tx_w[i],
                            l,
                            phy.lane_ready[0],
                            phy.lane_ready[1]
                            ));
          break;
        end
      end
    end

    // a fall of phy_link_up stops the receiver at once
    for (int i = 0; i < 2; i++) begin
      if (link_up_prev[i] && vif[i].phy_link_up !== 1'b1 && rst_drv[i]) begin
        model.phy_link_lost(i, n);
        link_lost_at = n;
      end
      link_up_prev[i] = vif[i].phy_link_up === 1'b1;
    end

    // receive side: beats this cycle on phy_rx
    for (int d = 0; d < 2; d++)
    if (phy.rx_valid[1-d] && rst_drv[1-d])
      model.rx_beat_in(d, phy.rx_data[1-d], phy.rx_w[1-d], phy.rx_b[1-d], n);
    // what the model saw of each transmitted flit, for targeted corruption
    for (int i = 0; i < 2; i++) begin
      phy.ch[i].tx_new = model.last_tx_new[i];
      phy.ch[i].tx_mid = model.last_tx_mid[i];
      phy.ch[i].tx_pfx = model.last_tx_pfx[i];
    end
    phy.sample(n);

    // sinks, sources, registers
    for (int i = 0; i < 2; i++) begin
      // writes of the timer registers that the reference model judges by
      if (rst_drv[i] && vif[i].psel === 1'b1 && vif[i].penable === 1'b1 &&
          vif[i].pwrite === 1'b1 && vif[i].pready === 1'b1)
        model.reg_write(i, vif[i].paddr, vif[i].pwdata, vif[i].pstrb, n);
      snk[i].sample(n);
      foreach (snk[i].got_q[k]) model.rx_packet(1 - i, snk[i].got_q[k], n);
      src[i].sample(n, link_quiet());
      apb[i].sample(n);
      // pulses of m_rx_np_done count only while active
      if (rst_drv[i] && vif[i].m_rx_np_done === 1'b1 && model.is_active(i, n))
        model.credit_return(i, 2 * `RGL_CLASS_NP, 1, n);
    end

    // pending non-posted releases belong to the old link
    downs = model.st_link_downs[0] + model.st_link_downs[1];
    if (downs != link_downs_seen) begin
      snk[0].clear_np();
      snk[1].clear_np();
      snk[0].exit_at = model.left_active_at[0];
      snk[1].exit_at = model.left_active_at[1];
      link_downs_seen = downs;
    end

    if (n >= max_cycles) finish($sformatf("cycle watchdog: test still running at cycle %0d", n));
    if (rgl_report::errors > rgl_report::max_errors) finish("");
  endfunction

  // The flit whose last beat is on phy_tx of instance i now, by the model's
  // framing; 0 if the beat is not the last of its flit.
  function bit peek_tx_flit(int i, output flit_t f);
    phy_vec_t p;
    f = model.tx_asm[i];
    if (model.tx_b[i] != 16 / model.tx_w[i] - 1) return 0;
    p = vif[i].phy_tx_data;
    if (model.tx_b[i] == 0) f = '0;
    rgl_flit_codec::beat_to_flit(f, p, model.tx_w[i], model.tx_b[i]);
    return 1;
  endfunction

  // HELPERS FOR TESTS
  task wait_cycles(int k);
    repeat (k) @(posedge vif[0].clk);
  endtask

  function bit link_up();
    return model.tx_state[0] == TXS_ACTIVE && model.tx_state[1] == TXS_ACTIVE &&
        !model.recovering[0] && !model.recovering[1] &&
        vif[0].s_tx_credit_ready === 3'b111 && vif[1].s_tx_credit_ready === 3'b111;
  endfunction

  task wait_link(int limit, string what);
    longint deadline;
    deadline = now + limit;
    while (!link_up()) begin
      if (now > deadline)
        finish($sformatf(
               "link not up %0d cycles after %s (seen on phy_tx: A %s, B %s; recovering %b%b; s_tx_credit_ready A %b B %b)",
               limit,
               what,
               model.tx_state[0].name(),
               model.tx_state[1].name(),
               model.recovering[0],
               model.recovering[1],
               vif[0].s_tx_credit_ready,
               vif[1].s_tx_credit_ready
               ));
      wait_cycles(1);
    end
    rgl_report::info($sformatf("link up with all credit flags set (%s)", what));
  endtask

  task apb_wait(rgl_apb_req r);
    longint deadline;
    deadline = now + 200;
    while (!r.done) begin
      if (now > deadline) finish("APB transfer never completed");
      wait_cycles(1);
    end
    if (r.aborted) rgl_report::error("APB transfer cut by reset");
  endtask

  task apb_read(int i, bit [11:0] addr, output bit [31:0] data, output bit err);
    rgl_apb_req r;
    r = apb[i].push(0, addr);
    apb_wait(r);
    data = r.rdata;
    err  = r.slverr;
  endtask

  task apb_write(int i, bit [11:0] addr, bit [31:0] data, bit [3:0] strb, output bit err);
    rgl_apb_req r;
    r = apb[i].push(1, addr, data, strb);
    apb_wait(r);
    err = r.slverr;
  endtask

  task read_counter(int i, int idx, output int unsigned v);
    bit [31:0] d;
    bit e;
    apb_read(i, `RGL_REG_CNT_BASE + 4 * idx, d, e);
    if (e)
      rgl_report::error($sformatf("%s: PSLVERR reading counter %0d", rgl_ref_model::inst(i), idx));
    v = d;
  endtask

  task write_reg(int i, bit [11:0] addr, bit [31:0] data);
    bit e;
    apb_write(i, addr, data, 4'hf, e);
    if (e) rgl_report::error($sformatf("%s: PSLVERR writing %h", rgl_ref_model::inst(i), addr));
    if (addr == `RGL_REG_HOLD_ROOM) model.hold_room[i] = data[8:0];
    if (addr == `RGL_REG_CONTROL && data[0]) model.sw_retrain_at[i] = now;
  endtask

  task expect_reg(int i, bit [11:0] addr, bit [31:0] mask, bit [31:0] value, string what);
    bit [31:0] d;
    bit e;
    apb_read(i, addr, d, e);
    if (e) rgl_report::error($sformatf("%s: PSLVERR reading %s", rgl_ref_model::inst(i), what));
    else if ((d & mask) != (value & mask))
      rgl_report::error(
          $sformatf(
          "%s: %s reads %h, expected %h (mask %h)", rgl_ref_model::inst(i), what, d, value, mask));
  endtask

  function void check_probe(int i, string what);
    if (probe[i] == null || !probe[i].done) begin
      rgl_report::error(
          $sformatf(
          "%s: APB read in the first cycle after %s did not complete", rgl_ref_model::inst(i), what
          ));
      return;
    end
    if (probe[i].setup_cycle != release_cycle[i] || probe[i].aborted)
      rgl_report::error(
          $sformatf("%s: APB read after %s was cut or started late", rgl_ref_model::inst(i), what));
    else if (probe[i].slverr || probe[i].rdata != TB_ID_VALUE)
      rgl_report::error($sformatf(
                        "%s: ID read in the first cycle after %s gave %h (PSLVERR %b), expected %h",
                        rgl_ref_model::inst(
                            i
                        ),
                        what,
                        probe[i].rdata,
                        probe[i].slverr,
                        TB_ID_VALUE
                        ));
    else
      rgl_report::info($sformatf(
                       "%s: ID read set up in cycle %0d, the first after %s: %h",
                       rgl_ref_model::inst(
                           i
                       ),
                       probe[i].setup_cycle,
                       what,
                       probe[i].rdata
                       ));
  endfunction

  // reset one instance for k cycles, APB read of ID in the first cycle after
  task reset_instance(int i, int k);
    // retraining and go-back-N of the partner are expected until both re-init
    model.strict = 0;
    rst_req[i] = 1;
    rst_release[i] = now + 2 + k;
    probe_on_release[i] = 1;
    probe[i] = null;
    rgl_report::info($sformatf("reset of %s alone for %0d cycles", rgl_ref_model::inst(i), k));
    while (!(rst_drv[i] && now > rst_release[i] + 4)) wait_cycles(1);
    check_probe(i, $sformatf("the reset of %s", rgl_ref_model::inst(i)));
  endtask

  task bring_up(int delay);
    phy.ch[0].set_delay(delay);
    phy.ch[1].set_delay(delay);
    rgl_report::info($sformatf("channel delay %0d cycles each way", delay));
    while (now < rst_release[0] + 4) wait_cycles(1);
    check_probe(0, "the first reset");
    check_probe(1, "the first reset");
    wait_link(20000, "reset");
  endtask

  function void set_traffic(int gap, int partial, int lmin, int lmax, int ready, int npk);
    for (int i = 0; i < 2; i++) begin
      src[i].gap_pct = gap;
      src[i].partial_pct = partial;
      src[i].len_min = lmin;
      src[i].len_max = lmax;
      src[i].max_packets = npk;
      snk[i].ready_pct = ready;
      snk[i].always_ready = (ready >= 100);
    end
  endfunction

  task run_traffic(int limit);
    longint deadline;
    deadline = now + limit;
    src[0].enable = 1;
    src[1].enable = 1;
    while (!(src[0].generated == src[0].max_packets && src[0].next_q.size() == 0 && src[0].idle() &&
             src[1].generated == src[1].max_packets && src[1].next_q.size() == 0 && src[1].idle())) begin
      if (now > deadline) finish("sources did not finish their packets (s_tx stalled)");
      wait_cycles(1);
    end
  endtask

  task drain(int limit);
    longint deadline;
    src[0].enable = 0;
    src[1].enable = 0;
    deadline = now + limit;
    while (!(src[0].idle() && src[1].idle() && model.pending(
        0, 1
    ) == 0 && model.pending(
        1, 1
    ) == 0)) begin
      if (now > deadline)
        finish($sformatf(
               "%0d and %0d packets still undelivered %0d cycles after the sources stopped",
               model.pending(
                   0, 1
               ),
               model.pending(
                   1, 1
               ),
               limit
               ));
      wait_cycles(1);
    end
    wait_cycles(64);
    for (int i = 0; i < 2; i++)
      if (snk[i].parser.open)
        rgl_report::error($sformatf(
                          "%s: a packet is left open on m_rx (no end and no abort)", snk[i].name));
  endtask

  // counters and status after traffic, clean runs only
  task end_checks();
    for (int i = 0; i < 2; i++) begin
      expect_reg(i, `RGL_REG_ID, '1, TB_ID_VALUE, "ID");
      expect_reg(i, `RGL_REG_STATUS, 32'h7, {29'h0, 1'b1, `RGL_LINK_ACTIVE}, "STATUS link state");
      expect_reg(i, `RGL_REG_CNT_BASE + 4 * `RGL_CNT_TX_FLITS, '1,
                 model.st_tx_new_since_reset[i] + model.st_tx_resend_since_reset[i], "TX_FLITS");
      expect_reg(i, `RGL_REG_CNT_BASE + 4 * `RGL_CNT_RX_FLITS, '1,
                 model.st_rx_payload_since_reset[1-i], $sformatf(
                 "RX_FLITS (good non-init flits received while active: %0d)",
                 model.st_rx_good_active_since_reset[1-i]
                 ));
      expect_reg(i, `RGL_REG_CNT_BASE + 4 * `RGL_CNT_BAD, '1, 0, "bad flit counter");
      expect_reg(i, `RGL_REG_CNT_BASE + 4 * `RGL_CNT_NAK_SENT, '1, 0, "nak sent counter");
    end
  endtask

  // VERDICT
  function void summary();
    for (int d = 0; d < 2; d++) begin
      $display(
          "SUMMARY %s: accepted %0d delivered %0d dropped %0d pending %0d | tx new %0d nop %0d init %0d resend %0d | Tx latency exact %0d queued %0d | rx payload %0d bad %0d corrected %0d | Rx latency exact %0d not eligible %0d (after a release %0d, of them late %0d)",
          d ? "B to A" : "A to B", model.st_accepted_pkts[d], model.st_delivered[d],
          model.st_dropped[d], model.pending(d, 0), model.st_tx_new[d], model.st_tx_nop[d],
          model.st_tx_init[d], model.st_tx_resend[d], model.st_on_accept[d], model.st_queued[d],
          model.st_rx_payload[d], model.st_rx_bad[d], model.st_rx_corrected[d],
          model.st_rx_checked[d], model.st_rx_skipped[d], model.st_rx_after_release[d],
          model.st_rx_after_release_late[d]);
    end
    $display("SUMMARY credit updates received by A %0d, B %0d; credit charges checked A %0d, B %0d",
             model.st_credit_updates[0], model.st_credit_updates[1], model.st_credit_checks[0],
             model.st_credit_checks[1]);
    $display(
        "SUMMARY receiver messages of A, B: due held ranges judged %0d, %0d (%0d, %0d after c moved onto a second gap), missed %0d, %0d; go-back-N naks judged against an earlier one %0d, %0d, early %0d, %0d; moves of c onto a second gap A to B %0d, B to A %0d",
        model.st_hr_judged[0], model.st_hr_judged[1], model.st_hr_jump_judged[0],
        model.st_hr_jump_judged[1], model.st_hr_missed[0], model.st_hr_missed[1],
        model.st_gbn_judged[0], model.st_gbn_judged[1], model.st_gbn_early[0],
        model.st_gbn_early[1], model.st_rx_jumps[0], model.st_rx_jumps[1]);
    $display(
        "SUMMARY cycles %0d, channel delay %0d, PHY trainings %0d, aborts on m_rx %0d/%0d, errors %0d",
        now, phy.ch[0].delay, phy.trainings, model.st_aborts[0], model.st_aborts[1],
        rgl_report::errors);
  endfunction

  function void finish(string reason);
    string why;
    // some simulators run on to the end of the time step after $finish
    if (finished) return;
    finished = 1;
    for (int i = 0; i < 2; i++) begin
      string l;
      l = "";
      for (int k = 0; k < 8; k++)
      l = {l, $sformatf(" %0d/%0d", model.limit_at(i, k, now), model.cr_used[i][k])};
      $display("SUMMARY %s credit limit/consumed by select 0..7:%s", rgl_ref_model::inst(i), l);
    end
    summary();
    why = (reason != "") ? reason : rgl_report::first_error;
    if (reason == "" && rgl_report::errors == 0) begin
      $display("TEST %s PASS", test_name);
      $finish;
    end else begin
`ifdef VERILATOR
      $fatal(1, "TEST %s FAIL: %s", test_name, why);
`else
      $error("test failed");
      $display("TEST %s FAIL: %s", test_name, why);
      $finish;
`endif
    end
  endfunction
endclass
