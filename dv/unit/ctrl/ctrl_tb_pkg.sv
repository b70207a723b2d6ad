// Glue, channel, PHY, client and checkers of the two-end control testbench.

`include "rgl_defs.vh"

package ctrl_tb_pkg;

  localparam int LANES = `CTRL_LANES;
  localparam int SEGMENTS = LANES / 2;
  localparam int BEATS_FULL = 16 / LANES;
  localparam bit LARGE = (LANES == 16);
  // A share presented at T3 is on phy_tx_data one cycle later on the large build and four
  // cycles later on the small build, which takes it from 64-byte beats.
  localparam int TX_LAG = LARGE ? 1 : 4;
  localparam int MAX_MESSAGES = 25;
  localparam int FAIL_TAIL = 500;  // cycles a failed run goes on, for the messages that follow

  // pool sizes by select index {pool, data}
  localparam int SIZE_L[8] = '{
      `RGL_L_HDR_P,
      `RGL_L_DATA_P,
      `RGL_L_HDR_NP,
      `RGL_L_DATA_NP,
      `RGL_L_HDR_CPL,
      `RGL_L_DATA_CPL,
      `RGL_L_HDR_SH,
      `RGL_L_DATA_SH
  };
  localparam int SIZE_S[8] = '{
      `RGL_S_HDR_P,
      `RGL_S_DATA_P,
      `RGL_S_HDR_NP,
      `RGL_S_DATA_NP,
      `RGL_S_HDR_CPL,
      `RGL_S_DATA_CPL,
      `RGL_S_HDR_SH,
      `RGL_S_DATA_SH
  };

  typedef bit [`RGL_FLIT_BITS-1:0] flit_t;
  typedef bit [LANES*128-1:0] beat_t;

  // REPORTING
  class ctrl_log;
    static int failures;
    static int checks;
    static string test_name = "";
    static int seed;
    static longint cycle;
    static longint first_fail_cycle = -1;

    static function void pass_check();
      checks++;
    endfunction

    // one failure case: test, seed, cycle, unit by its ports, expected and seen
    static function void fail(string unit, string what, string expected, string seen);
      failures++;
      if (first_fail_cycle < 0) first_fail_cycle = cycle;
      if (failures <= MAX_MESSAGES)
        $error(
            "FAILCASE test=%s lanes=%0d seed=%0d cycle=%0d unit=%s | %s | expected %s | seen %s",
            test_name,
            LANES,
            seed,
            cycle,
            unit,
            what,
            expected,
            seen
        );
    endfunction

    static function void check(bit ok, string unit, string what, string expected, string seen);
      if (ok) checks++;
      else fail(unit, what, expected, seen);
    endfunction

    static function void note(string text);
      $display("NOTE test=%s lanes=%0d cycle=%0d %s", test_name, LANES, cycle, text);
    endfunction
  endclass

  function automatic int lanes_of(int code);
    return LANES >> code;
  endfunction

  function automatic int beats_of(int code);
    return 16 / (LANES >> code);
  endfunction

  // share whose beat holds byte 236
  function automatic int lp_share_of(int code);
    return 236 / (16 * (LANES >> code));
  endfunction

  // PHY lane mapping of the interface specification
  function automatic beat_t beat_of(flit_t f, int code, int k);
    beat_t b = '0;
    int w = LANES >> code;
    int nb = 16 * w;
    for (int j = 0; j < nb; j++) begin
      int lane = j % w;
      int pos = j / w;
      b[128*lane+8*pos+:8] = f[8*(nb*k+j)+:8];
    end
    return b;
  endfunction

  // Stand-in for the CRC of the receive path: any flipped bit of bytes 0 to 249 is seen.
  function automatic bit [63:0] flit_check(flit_t f);
    bit [63:0] h = 64'h0123_4567_89ab_cdef;
    for (int i = 0; i < 30; i++) begin
      h = {h[50:0], h[63:51]} ^ f[64*i+:64];
      h = h * 64'h9e37_79b9_7f4a_7c15;
    end
    h = h ^ {48'h0, f[240*8+:16]};
    h = h * 64'hff51_afd7_ed55_8ccd;
    return h;
  endfunction

  function automatic bit [21:0] l0p_msg(int op, int code, bit prio, bit epoch, int index);
    bit [21:0] m = '0;
    m[`RGL_MSG_SUB] = `RGL_SUB_L0P;
    m[`RGL_L0P_OP] = 3'(op);
    m[`RGL_L0P_WIDTH] = 2'(code);
    m[`RGL_L0P_PRIO] = prio;
    m[`RGL_L0P_EPOCH] = epoch;
    m[`RGL_L0P_INDEX] = 10'(index);
    return m;
  endfunction

  function automatic bit is_l0p(bit [21:0] m);
    return m[`RGL_MSG_KIND] == `RGL_KIND_CTRL && m[`RGL_MSG_SUB] == `RGL_SUB_L0P;
  endfunction

  function automatic bit is_init_msg(bit [21:0] m);
    return m[`RGL_MSG_KIND] == `RGL_KIND_CTRL && m[`RGL_MSG_SUB] == `RGL_SUB_INIT;
  endfunction

  function automatic string msg_text(bit [21:0] m);
    if (is_init_msg(m))
      return $sformatf(
          "init heard=%0d epoch=%0d echo=%0d",
          m[`RGL_INIT_HEARD],
          m[`RGL_INIT_EPOCH],
          m[`RGL_INIT_ECHO]
      );
    if (is_l0p(m))
      return $sformatf(
          "l0p op=%0d width=%0d prio=%0d epoch=%0d index=%0d",
          m[`RGL_L0P_OP],
          m[`RGL_L0P_WIDTH],
          m[`RGL_L0P_PRIO],
          m[`RGL_L0P_EPOCH],
          m[`RGL_L0P_INDEX]
      );
    if (m[`RGL_MSG_KIND] == `RGL_KIND_CREDIT)
      return $sformatf("credit select=%0d limit=%0d", m[`RGL_CREDIT_SEL], m[`RGL_CREDIT_LIMIT]);
    return $sformatf("msg 0x%06h", m);
  endfunction

  class ctrl_flit;
    int unsigned serial;
    flit_t data;
    bit init;
    bit bad;
    int code;  // width code of the slot
    longint t1;  // first share cycle
    int index = -1;  // flit index at the transmitter
    bit [21:0] msg;
    bit msg_from_wc;
    bit msg_from_fc;
  endclass

  // record of one transmit framing cycle (T1)
  class ctrl_share;
    bit valid;
    bit slot_start;
    bit slot_end;
    int share;
    int code;
  endclass

  class ctrl_beat_exp;
    bit valid;
    beat_t data;
    ctrl_flit flit;
    int share;
  endclass

  class ctrl_rx_item;
    longint t;
    bit good;
    bit [47:0] lp;
    ctrl_flit flit;
  endclass

  class ctrl_return;
    longint t;
    int hdr[4];
    int data[4];
    int np;
  endclass

  class ctrl_apb_req;
    bit write;
    bit [11:0] addr;
    bit [31:0] wdata;
    bit done;
    bit [31:0] rdata;
    bit slverr;
    longint setup_cycle;
    longint done_cycle;
  endclass

  typedef class ctrl_env;

  // ONE END: glue that stands in for the datapath, client, returns, APB master and checks
  class ctrl_side;
    int id;
    string name;
    virtual ctrl_end_if #(.LANES(LANES)) vif;
    ctrl_env env;
    ctrl_side partner;

    // reset
    int reset_left;
    longint first_cycle_after_reset = -1;
    bit prev_rst_n;

    // transmit framing history, index 0 is this cycle
    ctrl_share hist[3];
    ctrl_flit t3_flit;
    ctrl_beat_exp beat_exp;  // presented at T3 this cycle
    ctrl_beat_exp beat_line[TX_LAG];  // presented at T3 in the last TX_LAG cycles
    ctrl_beat_exp beat_prev;  // presented at T3 TX_LAG cycles ago, now on phy_tx_data
    beat_t protected_next;  // small build, beat completed at T3 this cycle
    int unsigned serial;
    ctrl_flit sent[int unsigned];  // flits sent to the partner, by serial
    int restart_count;
    bit ready_low_since_rx;  // framing restarted since the last received flit
    bit rx_tolerant;  // the partner was reset, or an echo was lost, and framing has not restarted since
    int bad_run;
    int unsigned last_rx_serial;
    bit have_rx_serial;

    // receive link payload pipeline, R1 to R4
    ctrl_rx_item rx_q[$];
    ctrl_rx_item r4;  // item driven this cycle

    // link state model
    bit was_active;
    longint up_cycle = -1;
    longint start_r4 = -1;  // R4 of the flit with which the link entered active
    bit non_init_seen;  // a good non-init flit has taken effect since entering active
    bit good_init_since_entry;
    longint entry_cycle;  // entry to init (reset release or link down)
    longint expect_up_at = -1;
    bit up_by_non_init;  // the deciding flit was a non-init flit
    bit own_epoch;  // 0 after reset, inverted each time the link goes down
    int prev_link_state;
    longint expect_down_at = -1;
    longint expect_timeout_at = -1;
    int ignored_init;  // good init flits ignored while active
    longint ups[$];
    longint downs[$];
    longint retrains[$];
    longint l0p_dones[$];
    longint l0p_rejects[$];
    longint l0p_abandons[$];
    bit checks_on = 1;

    // transmit width model
    int exp_code;
    bit pend_valid;
    int pend_index;
    int pend_code;
    bit pend_epoch;
    longint pend_sent;
    longint echo_t = -1;
    int announces;
    int echoes_sent;
    longint wake_sent_t = -1;
    longint wake_rcvd_t = -1;
    longint switches[$];  // first-beat cycles of flits at a new width
    int switch_codes[$];
    longint idle_beats;  // cycles without a beat while the PHY is ready and flits run
    int window_hits;

    // L0p timing
    longint req_sent_first = -1;  // first request sent since the last clear
    longint req_rx_t = -1;  // R4 of the partner's request
    longint ack_rx_t = -1;  // R4 of the first ack since the last clear
    longint reject_rx_t = -1;  // R4 of the first reject since the last clear
    bit echo_while_inactive;  // the echo of the pending announcement took effect outside active
    int echo_link_state;
    bit [21:0] last_announce;
    ctrl_flit ann_flits[$];  // flits that carried this end's announcements
    int switch_indices[$];  // flit index of each first flit at a new width
    longint answer_delays[$];
    int requests_sent;

    // client
    int present_pct = 70;
    bit prefer_np;
    int bp_pct = 25;
    bit traffic;
    bit beat_valid;
    bit [SEGMENTS-1:0] beat_seg_valid;
    bit [SEGMENTS-1:0] beat_start;
    bit [SEGMENTS*2-1:0] beat_class;
    bit [SEGMENTS*8-1:0] beat_length;
    bit prev_waiting;
    bit [2:0] prev_flags;
    bit [2:0] prev_pool;
    int accepted_beats;
    int held_checks;

    // sender credit model
    bit [15:0] lim[8];
    bit [15:0] used[8];
    int updates_applied;

    // receiver returns, for the partner's packets
    ctrl_return ret_q[$];
    longint np_release[$];
    bit stall_returns;
    bit stall_np;
    int np_hold_max = 100;
    bit report_np_hdr = 1;  // the unpacker also reports non-posted packets on ret_hdr
    longint ret_tot[8];
    longint ret_tot_prev[8];  // up to the previous cycle
    longint ret_lo[8];  // lower bound for the next update
    bit have_prev_sel;
    int prev_sel;
    int credit_msgs;

    // APB
    ctrl_apb_req apb_q[$];
    ctrl_apb_req apb_cur;
    int apb_phase;

    // lanes
    int lane_awake[LANES];
    int wake_cycles = 16;

    function new(int id, virtual ctrl_end_if #(.LANES(LANES)) vif, ctrl_env env);
      this.id   = id;
      this.name = id ? "B" : "A";
      this.vif  = vif;
      this.env  = env;
      foreach (hist[i]) hist[i] = new();
      beat_exp = new();
      foreach (beat_line[i]) beat_line[i] = new();
      beat_prev = beat_line[TX_LAG-1];
      clear_model();
    endfunction

    function void clear_model();
      was_active = 0;
      own_epoch = 0;
      prev_link_state = `RGL_LINK_DOWN;
      non_init_seen = 0;
      good_init_since_entry = 0;
      expect_up_at = -1;
      expect_down_at = -1;
      expect_timeout_at = -1;
      start_r4 = -1;
      exp_code = 0;
      pend_valid = 0;
      echo_t = -1;
      have_rx_serial = 0;
      rx_q.delete();
      reset_credit_model();
      model_active = 0;
      beat_valid = 0;
      prev_waiting = 0;
      restart_count = 0;
      t3_flit = null;
      if (beat_exp != null) beat_exp.valid = 0;
      foreach (beat_line[i]) if (beat_line[i] != null) beat_line[i].valid = 0;
      foreach (hist[i]) if (hist[i] != null) hist[i].valid = 0;
      ret_q.delete();
      np_release.delete();
      foreach (lane_awake[i]) lane_awake[i] = 0;
    endfunction

    function string unit_fc();
      return $sformatf("%s rgl_flow_control", name);
    endfunction
    function string unit_wc();
      return $sformatf("%s rgl_width_ctrl", name);
    endfunction
    function string unit_ls();
      return $sformatf("%s rgl_lane_stripe", name);
    endfunction
    function string unit_rg();
      return $sformatf("%s rgl_regs", name);
    endfunction

    function int size_of(int sel);
      return LARGE ? SIZE_L[sel] : SIZE_S[sel];
    endfunction

    // APB
    function ctrl_apb_req apb(bit write, bit [11:0] addr, bit [31:0] wdata = 0);
      ctrl_apb_req r = new();
      r.write = write;
      r.addr  = addr;
      r.wdata = wdata;
      apb_q.push_back(r);
      return r;
    endfunction

    function void apb_drive(bit rst_n);
      if (!rst_n) begin
        if (apb_cur != null) begin
          apb_cur.done = 1;
          apb_cur = null;
        end
        apb_phase = 0;
      end else if (apb_phase == 1) apb_phase = 2;
      else if (apb_phase == 0 && apb_q.size() != 0) begin
        apb_cur = apb_q.pop_front();
        apb_cur.setup_cycle = env.cyc;
        apb_phase = 1;
      end
      vif.psel = (apb_phase != 0);
      vif.penable = (apb_phase == 2);
      vif.pwrite = (apb_cur != null) ? apb_cur.write : 1'b0;
      vif.paddr = (apb_cur != null) ? apb_cur.addr : 12'h0;
      vif.pwdata = (apb_cur != null) ? apb_cur.wdata : 32'h0;
      vif.pstrb = (apb_cur != null && apb_cur.write) ? 4'hf : 4'h0;
    endfunction

    function void apb_sample();
      if (apb_phase != 2 || vif.rst_n !== 1'b1) return;
      ctrl_log::check(vif.pready === 1'b1, unit_rg(), $sformatf(
                      "PREADY in the access phase of 0x%03h", apb_cur.addr), "1", $sformatf(
                      "%b", vif.pready));
      apb_cur.rdata = vif.prdata;
      apb_cur.slverr = vif.pslverr;
      apb_cur.done = 1;
      apb_cur.done_cycle = env.cyc;
      apb_cur = null;
      apb_phase = 0;
    endfunction

    // PHASE A: inputs that follow from earlier cycles
    function void drive_inputs();
      bit rst_n = (reset_left == 0);
      if (reset_left > 0) reset_left--;
      vif.rst_n = rst_n;
      if (rst_n && !prev_rst_n) first_cycle_after_reset = env.cyc;
      if (!rst_n) clear_model();

      // R4
      r4 = null;
      while (rx_q.size() != 0 && rx_q[0].t < env.cyc) void'(rx_q.pop_front());
      if (rx_q.size() != 0 && rx_q[0].t == env.cyc) r4 = rx_q.pop_front();
      vif.rx_lp_valid = (r4 != null);
      vif.rx_good = (r4 != null) ? r4.good : 1'b0;
      vif.rx_lp = (r4 != null) ? r4.lp : $urandom();

      // lanes wake a fixed time after leaving idle
      for (int l = 0; l < LANES; l++) begin
        if (vif.phy_lane_idle[l] === 1'b1 || !rst_n) lane_awake[l] = 0;
        else if (lane_awake[l] < wake_cycles) lane_awake[l]++;
        vif.phy_lane_ready[l] = (lane_awake[l] >= wake_cycles);
      end

      drive_returns(rst_n);
      drive_client(rst_n);
      apb_drive(rst_n);
      prev_rst_n = rst_n;
    endfunction

    function void drive_returns(bit rst_n);
      bit [`RGL_POOLS*4-1:0] hdr = '0;
      bit [`RGL_POOLS*12-1:0] data = '0;
      bit np = 0;
      foreach (ret_tot[i]) ret_tot_prev[i] = ret_tot[i];
      if (rst_n && !stall_returns && ret_q.size() != 0 && ret_q[0].t <= env.cyc) begin
        ctrl_return r = ret_q.pop_front();
        for (int p = 0; p < 4; p++) begin
          int h = r.hdr[p];
          if (p == 1 && !report_np_hdr) h = 0;
          hdr[4*p+:4] = 4'(h);
          data[12*p+:12] = 12'(r.data[p]);
          if (p != 1) ret_tot[2*p] += r.hdr[p];
          ret_tot[2*p+1] += r.data[p];
        end
        for (int i = 0; i < r.np; i++)
        np_release.push_back(env.cyc + $urandom_range(0, np_hold_max));
      end
      if (rst_n && !stall_np && np_release.size() != 0) begin
        int k = -1;
        foreach (np_release[i])
        if (np_release[i] <= env.cyc) begin
          k = i;
          break;
        end
        if (k >= 0) begin
          np_release.delete(k);
          np = 1;
          ret_tot[2] += 1;
        end
      end
      vif.ret_hdr  = hdr;
      vif.ret_data = data;
      vif.np_done  = np;
    endfunction

    function void drive_client(bit rst_n);
      if (!rst_n) beat_valid = 0;
      if (rst_n && !beat_valid && traffic && $urandom_range(0, 99) < present_pct) begin
        int nv = $urandom_range(1, SEGMENTS);
        int last = -1;
        bit [2:0] flags = vif.credit_ready;
        beat_seg_valid = '0;
        beat_start = '0;
        beat_class = '0;
        beat_length = '0;
        for (int s = 0; s < nv; s++) begin
          beat_seg_valid[s] = 1;
          if (flags != 0 && $urandom_range(0, 1)) begin
            int c;
            do c = $urandom_range(0, 2); while (!flags[c]);
            if (prefer_np && flags[1] && $urandom_range(0, 3) != 0) c = 1;
            beat_start[s] = 1;
            beat_class[2*s+:2] = 2'(c);
            beat_length[8*s+:8] = 8'($urandom_range(0, 6));
            last = s;
          end
        end
        if (last >= 0 && !prefer_np && $urandom_range(0, 3) == 0)
          beat_length[8*last+:8] = 8'($urandom_range(0, 255));
        beat_valid = 1;
      end
      vif.s_tx_valid = beat_valid;
      vif.s_tx_seg_valid = beat_valid ? beat_seg_valid : '0;
      vif.s_tx_start = beat_valid ? beat_start : '0;
      vif.s_tx_class = beat_class;
      vif.s_tx_length = beat_length;
    endfunction

    bit model_active;
    function void reset_credit_model();
      foreach (lim[i]) begin
        lim[i]  = 0;
        used[i] = 0;
      end
      foreach (ret_tot[i]) begin
        ret_tot[i] = 0;
        ret_tot_prev[i] = 0;
        ret_lo[i] = 0;
      end
      have_prev_sel = 0;
    endfunction

    // PHASE B: glue outputs that depend on this cycle's unit outputs
    function void drive_glue();
      bit rdy;
      ctrl_share h;
      if (vif.rst_n && vif.link_state == `RGL_LINK_DOWN && prev_link_state != `RGL_LINK_DOWN)
        own_epoch = !own_epoch;
      prev_link_state = vif.link_state;
      apb_sample();
      if (vif.rst_n && vif.link_active && !model_active) reset_credit_model();
      model_active = vif.rst_n && vif.link_active;

      // client ready stands in for the packer's
      rdy = vif.rst_n && vif.link_active && beat_valid && ($urandom_range(0, 99) >= bp_pct);
      for (int s = 0; s < SEGMENTS; s++)
      if (beat_start[s] && !vif.credit_ready[beat_class[2*s+:2]]) rdy = 0;
      vif.s_tx_ready = rdy;

      // framing history
      h = hist[2];
      hist[2] = hist[1];
      hist[1] = hist[0];
      hist[0] = h;
      h.valid = vif.rst_n && vif.tx_run;
      h.slot_start = vif.tx_slot_start;
      h.slot_end = vif.tx_slot_end;
      h.share = vif.tx_share;
      h.code = vif.tx_width;

      vif.fc_msg_taken = 0;
      vif.wc_msg_taken = 0;
      begin
        ctrl_beat_exp t = beat_line[TX_LAG-1];
        for (int i = TX_LAG - 1; i > 0; i--) beat_line[i] = beat_line[i-1];
        beat_line[0] = beat_exp;
        beat_prev = beat_line[TX_LAG-1];
        beat_exp = t;
      end
      beat_exp.valid = 0;
      if (!LARGE) vif.tx_beat = protected_next;
      h = hist[2];
      if (vif.rst_n && h.valid) begin
        if (h.slot_start || t3_flit == null) begin
          t3_flit = new();
          t3_flit.serial = ++serial;
          t3_flit.init = !vif.link_active;
          t3_flit.code = h.code;
          t3_flit.t1 = env.cyc - 2;
          t3_flit.data = '0;
          if (!t3_flit.init)
            for (int w = 0; w < `RGL_PAY_WORDS; w++) t3_flit.data[32*w+:32] = $urandom();
          for (int b = 250; b < 256; b++) t3_flit.data[8*b+:8] = 8'($urandom());
          t3_flit.data[250*8+:32] = {7'h5a, 1'(id), 24'(t3_flit.serial)};
        end
        if (h.share == lp_share_of(t3_flit.code)) build_link_payload(t3_flit);
        if (LARGE) begin
          vif.tx_flit = t3_flit.data;
        end else begin
          // The beat protect unit is stood in for by a register of the beat, loaded in T3
          // of the share that completes it, or in T2 of that share at x1.
          int beat = h.share >> h.code;
          int part = h.share & ((1 << h.code) - 1);
          vif.tx_flit = '0;
          if (part == (1 << h.code) - (h.code == 2 ? 2 : 1))
            protected_next = t3_flit.data[512*beat+:512];
        end
        vif.tx_flit_valid = 1;
        vif.tx_flit_share = 4'(h.share);
        beat_exp.valid = 1;
        beat_exp.data = beat_of(t3_flit.data, t3_flit.code, h.share);
        beat_exp.flit = t3_flit;
        beat_exp.share = h.share;
        ctrl_log::check(h.code == t3_flit.code, unit_wc(), "tx_width constant within a flit slot",
                        $sformatf("%0d", t3_flit.code), $sformatf("%0d", h.code));
        if (h.slot_end) begin
          sent[t3_flit.serial] = t3_flit;
          t3_flit = null;
        end
      end else begin
        vif.tx_flit = '0;
        vif.tx_flit_valid = 0;
        vif.tx_flit_share = '0;
      end
    endfunction

    // link payload in the T3 of the link-payload share
    function void build_link_payload(ctrl_flit f);
      bit [47:0] lp = '0;
      bit [21:0] m = '0;
      longint sent_cycle = env.cyc + TX_LAG + (beats_of(f.code) - 1 - lp_share_of(f.code));
      if (f.init) begin
        lp[`RGL_LP_COUNT] = `RGL_COUNT_INIT;
        if (vif.fc_msg_valid) begin
          m = vif.fc_msg;
          vif.fc_msg_taken = 1;
          f.msg_from_fc = 1;
          if (!vif.link_active)
            ctrl_log::check(is_init_msg(m), unit_fc(), "message of an init flit", "init message",
                            msg_text(m));
          if (is_init_msg(m))
            ctrl_log::check(m[`RGL_INIT_EPOCH] == own_epoch, unit_fc(),
                            "epoch of a sent init message (0 after reset, inverted at each down)",
                            $sformatf("%0d", own_epoch), $sformatf("%0d", m[`RGL_INIT_EPOCH]));
          if (is_init_msg(m) && m[`RGL_INIT_HEARD] && env.checks_heard)
            ctrl_log::check(good_init_since_entry, unit_fc(),
                            "heard bit only after a good init flit since entering init", "heard=0",
                            "heard=1");
        end
      end else begin
        lp[`RGL_LP_COUNT] = ($urandom_range(0, 3) == 0) ? 6'd0 : 6'($urandom_range(1, 59));
        lp[`RGL_LP_SEQ]   = 10'($urandom());
        lp[`RGL_LP_ACK]   = 10'($urandom());
        if (vif.fc_msg_valid && is_init_msg(vif.fc_msg)) begin
          // a link init from flow control goes ahead of every other message
          m = vif.fc_msg;
          vif.fc_msg_taken = 1;
          f.msg_from_fc = 1;
        end else if (env.inject_valid_from[id] && vif.link_active) begin
          // message injected by the test in place of the units' own
          m = env.inject_from[id];
          env.inject_valid_from[id] = 0;
          env.injected_at[id] = sent_cycle;
          if (env.trace) $display("TRACE %0d %s injects %s", env.cyc, name, msg_text(m));
        end else if ($urandom_range(0, 99) < env.nak_pct) begin
          m[`RGL_MSG_SUB] = `RGL_SUB_NAK;
          m[10:0] = 11'($urandom());
        end else if (vif.wc_msg_valid) begin
          m = vif.wc_msg;
          vif.wc_msg_taken = 1;
          f.msg_from_wc = 1;
          ctrl_log::check(is_l0p(m), unit_wc(), "width control message kind", "L0p message",
                          msg_text(m));
          wc_message_sent(m, sent_cycle);
          if (m[`RGL_L0P_OP] == `RGL_L0P_OP_ANNOUNCE) ann_flits.push_back(f);
        end else if (vif.fc_msg_valid) begin
          m = vif.fc_msg;
          vif.fc_msg_taken = 1;
          f.msg_from_fc = 1;
          if (vif.link_active) fc_message_sent(m);
        end
      end
      lp[`RGL_LP_MSG] = m;
      f.msg = m;
      f.data[236*8+:48] = lp;
      f.data[242*8+:64] = flit_check(f.data);
      f.bad = env.corrupt(this, f, sent_cycle);
      if (f.bad) begin
        // the channel error also scrambles the link payload, which must then go unused
        f.data[236*8+:48] = lp ^ {$urandom(), 16'($urandom())} ^ 48'h1;
      end
    endfunction

    // credit updates from the receiver side, checked against the returns driven so far
    function void fc_message_sent(bit [21:0] m);
      int sel;
      longint hi, lo;
      bit [15:0] adv, base;
      credit_msgs++;
      ctrl_log::check(m[`RGL_MSG_KIND] == `RGL_KIND_CREDIT, unit_fc(),
                      "flow control message while active", "credit update", msg_text(m));
      if (m[`RGL_MSG_KIND] != `RGL_KIND_CREDIT) return;
      sel = m[`RGL_CREDIT_SEL];
      if (have_prev_sel)
        ctrl_log::check(
            sel == (prev_sel + 1) % 8, unit_fc(), $sformatf(
            "credit update rotation (%0d cycles after entering active)", env.cyc - up_cycle),
            $sformatf("select %0d", (prev_sel + 1) % 8), $sformatf("select %0d", sel));
      have_prev_sel = 1;
      prev_sel = sel;
      adv = m[`RGL_CREDIT_LIMIT];
      base = 16'(size_of(sel));
      hi = ret_tot[sel];
      lo = ret_lo[sel];
      ctrl_log::check(16'(adv - base - 16'(lo)) <= 16'(hi - lo), unit_fc(), $sformatf(
                      "advertised limit of select %0d (size + credits returned)", sel), $sformatf(
                      "%0d..%0d", 16'(base + 16'(lo)), 16'(base + 16'(hi))), $sformatf("%0d", adv));
      foreach (ret_lo[i]) ret_lo[i] = ret_tot_prev[i];
    endfunction

    function void wc_message_sent(bit [21:0] m, longint sent_cycle);
      int op = m[`RGL_L0P_OP];
      if (env.trace)
        $display(
            "TRACE %0d %s sends %s (last beat at %0d)", env.cyc, name, msg_text(m), sent_cycle
        );
      case (op)
        `RGL_L0P_OP_REQ: begin
          requests_sent++;
          if (req_sent_first < 0) req_sent_first = sent_cycle;
        end
        `RGL_L0P_OP_ACK, `RGL_L0P_OP_REJECT: begin
          if (req_rx_t >= 0) begin
            answer_delays.push_back(sent_cycle - req_rx_t);
            if (env.expect_answer)
              ctrl_log::check(sent_cycle - req_rx_t <= vif.l0p_ack_limit, unit_wc(),
                              "answer sent within L0P_ACK_LIMIT of R4 of the request", $sformatf(
                              "<= %0d cycles", vif.l0p_ack_limit), $sformatf(
                              "%0d cycles", sent_cycle - req_rx_t));
            req_rx_t = -1;
          end
        end
        `RGL_L0P_OP_ANNOUNCE: begin
          announces++;
          if (m[`RGL_L0P_WIDTH] < exp_code)
            ctrl_log::check(wake_sent_t >= 0 && wake_rcvd_t >= 0, unit_wc(),
                            "announce of a wider width after wake-ready sent and received", "both",
                            $sformatf("sent %0d received %0d", wake_sent_t, wake_rcvd_t));
          last_announce = m;
          pend_valid = 1;
          echo_while_inactive = 0;
          pend_index = m[`RGL_L0P_INDEX];
          pend_code = m[`RGL_L0P_WIDTH];
          pend_epoch = m[`RGL_L0P_EPOCH];
          pend_sent = sent_cycle;
          echo_t = -1;
        end
        `RGL_L0P_OP_ECHO: echoes_sent++;
        `RGL_L0P_OP_WAKE: if (wake_sent_t < 0) wake_sent_t = sent_cycle;
        default:
        ctrl_log::fail(unit_wc(), "L0p op of a sent message", "1 to 6", $sformatf("%0d", op));
      endcase
    endfunction

    // PHASE C: checks and bookkeeping of this cycle
    function void observe();
      bit rst_n = vif.rst_n;
      if (!rst_n) begin
        check_reset_outputs();
        return;
      end

      // events
      if (vif.ev_link_up) ups.push_back(env.cyc);
      if (vif.ev_link_down) downs.push_back(env.cyc);
      if (vif.phy_retrain) retrains.push_back(env.cyc);
      if (vif.ev_l0p_done) l0p_dones.push_back(env.cyc);
      if (vif.ev_l0p_rejected) l0p_rejects.push_back(env.cyc);
      if (vif.ev_l0p_abandoned) l0p_abandons.push_back(env.cyc);
      if (env.cyc == first_cycle_after_reset)
        ctrl_log::check(vif.phy_retrain === 1'b0, unit_fc(),
                        "no retrain request in the first cycle after reset", "phy_retrain=0", "1");
      if (env.cyc - first_cycle_after_reset == 1)
        ctrl_log::check(vif.fc_retrain_req === 1'b1, unit_fc(),
                        "retrain request in the second cycle after reset", "phy_retrain=1",
                        $sformatf("%b", vif.fc_retrain_req));

      check_phy_tx();
      observe_rx();
      observe_link();
      observe_r4();
      observe_credits();
    endfunction

    function void check_reset_outputs();
      ctrl_log::check(vif.pready === 1'b0, unit_rg(), "PREADY in reset", "0", $sformatf(
                      "%b", vif.pready));
      // from the first edge that samples reset low
      if (reset_left < env.reset_len_of[id] - 1) begin
        ctrl_log::check(vif.phy_tx_valid === 1'b0, unit_ls(), "phy_tx_valid in reset", "0",
                        $sformatf("%b", vif.phy_tx_valid));
        ctrl_log::check(vif.phy_retrain === 1'b0, unit_fc(), "phy_retrain in reset", "0", $sformatf(
                        "%b", vif.phy_retrain));
        ctrl_log::check(vif.phy_lane_idle === '0, unit_wc(), "phy_lane_idle in reset", "0",
                        $sformatf("%h", vif.phy_lane_idle));
        ctrl_log::check(vif.irq === 1'b0, unit_rg(), "irq in reset", "0", $sformatf("%b", vif.irq));
      end
    endfunction

    beat_t beat_hist[3];  // expected beats of the previous cycles
    function void check_phy_tx();
      beat_hist[2] = beat_hist[1];
      beat_hist[1] = beat_hist[0];
      beat_hist[0] = beat_prev.data;
      if (env.cyc - first_cycle_after_reset < 3 + TX_LAG) return;
      if (beat_prev.valid) begin
        ctrl_log::check(vif.phy_tx_valid === 1'b1, unit_ls(), $sformatf(
                        "phy_tx_valid %0d cycle(s) after T3", TX_LAG), "1", $sformatf(
                        "%b", vif.phy_tx_valid));
        if (vif.phy_tx_data !== beat_prev.data) begin
          int off = -1;
          foreach (beat_hist[i]) if (beat_hist[i] == vif.phy_tx_data) off = i + 1;
          ctrl_log::fail(unit_ls(), $sformatf(
                         "phy_tx_data beat %0d of flit %0d at width code %0d (lane mapping), %0d cycle(s) after T3",
                         beat_prev.share,
                         beat_prev.flit.serial,
                         beat_prev.flit.code,
                         TX_LAG
                         ), "mapped bytes", off < 0 ? "different bytes" : $sformatf(
                         "the beat presented at T3 %0d cycles earlier", off));
        end else ctrl_log::pass_check();
        if (beat_prev.share == 0) first_beat(beat_prev.flit);
      end else begin
        ctrl_log::check(vif.phy_tx_valid === 1'b0, unit_ls(), "phy_tx_valid without a beat", "0",
                        $sformatf("%b", vif.phy_tx_valid));
        if (vif.phy_ready && vif.link_active && partner.vif.link_active) idle_beats++;
      end
    endfunction

    // transmit width model, at the first beat of every flit
    function void first_beat(ctrl_flit f);
      if (!vif.phy_ready) return;
      f.index = restart_count % 1024;
      restart_count++;
      if (pend_valid && f.index == pend_index) begin
        bit early = (echo_t >= 0 && echo_t < f.t1 - env.echo_window);
        bit late = (echo_t < 0 || echo_t > f.t1 + env.echo_window);
        if (early)
          ctrl_log::check(f.code == pend_code, unit_wc(), $sformatf(
                          "switch at announced flit index %0d, echo at %0d, first share at %0d",
                          pend_index,
                          echo_t,
                          f.t1
                          ), $sformatf("width code %0d", pend_code), $sformatf("%0d", f.code));
        else if (late)
          ctrl_log::check(f.code == exp_code, unit_wc(), $sformatf(
                          "no switch at flit index %0d without an echo before it", pend_index),
                          $sformatf("width code %0d", exp_code), $sformatf("%0d", f.code));
        else window_hits++;
        if (f.code == pend_code && f.code != exp_code) begin
          exp_code = pend_code;
          switches.push_back(env.cyc);
          if (env.trace)
            $display(
                "TRACE %0d %s first flit at width code %0d, index %0d",
                env.cyc,
                name,
                f.code,
                f.index
            );
          switch_codes.push_back(f.code);
          switch_indices.push_back(f.index);
          wake_sent_t = -1;
          wake_rcvd_t = -1;
        end
        pend_valid = 0;
      end else begin
        ctrl_log::check(f.code == exp_code, unit_wc(), $sformatf(
                        "width of flit index %0d (no switch announced for it)", f.index), $sformatf(
                        "width code %0d", exp_code), $sformatf("%0d", f.code));
      end
      if (f.code < 3) begin
        bit [LANES-1:0] mask = (LANES'(1) << lanes_of(f.code)) - 1;
        ctrl_log::check((vif.phy_lane_idle & mask) == '0, unit_wc(), $sformatf(
                        "lanes of a flit at width code %0d not reported idle while its first beat is on phy_tx_data",
                        f.code
                        ), $sformatf("phy_lane_idle & %h = 0", mask), $sformatf(
                        "phy_lane_idle %h", vif.phy_lane_idle));
      end
    endfunction

    // receive side of the striper, R1
    function void observe_rx();
      ctrl_rx_item it;
      flit_t d;
      bit [31:0] tag;
      int unsigned ser;
      if (!vif.rx_flit_valid) return;
      d = vif.rx_flit;
      tag = d[250*8+:32];
      ser = tag[23:0];
      it = new();
      it.t = env.cyc + 3;
      it.lp = d[236*8+:48];
      it.good = (flit_check(d) == d[242*8+:64]);
      if (it.good) bad_run = 0;
      else if (++bad_run == env.bad_run_retrain && env.bad_run_retrain > 0) begin
        env.replay_retrains++;
        if (env.trace)
          $display("TRACE %0d %s: %0d bad flits in a row, retraining", env.cyc, name, bad_run);
        env.retrain();
      end
      if (tag[31:25] != 7'h5a || tag[24] != 1'(partner.id) || !partner.sent.exists(ser)) begin
        if (!rx_tolerant)
          ctrl_log::fail(unit_ls(), $sformatf(
                         "received flit index %0d at rx width code %0d is one the partner sent",
                         vif.rx_flit_index,
                         vif.rx_width
                         ), "a sent flit", $sformatf("tag %08h", tag));
        it.good = 0;
      end else begin
        ctrl_flit f = partner.sent[ser];
        it.flit = f;
        if (d !== f.data && !rx_tolerant)
          ctrl_log::fail(unit_ls(), $sformatf(
                         "received flit %0d (sent at width code %0d, index %0d) equals the sent flit",
                         ser,
                         f.code,
                         f.index
                         ), "equal", "different bytes");
        else ctrl_log::pass_check();
        if (have_rx_serial && !ready_low_since_rx)
          ctrl_log::check(ser == last_rx_serial + 1, unit_ls(),
                          "flits received in order without loss while the PHY stays ready",
                          $sformatf("flit %0d", last_rx_serial + 1), $sformatf("flit %0d", ser));
        if (!f.bad)
          ctrl_log::check(it.good, "testbench", "flit check of an uncorrupted flit", "good", "bad");
        last_rx_serial = ser;
        have_rx_serial = 1;
        ready_low_since_rx = 0;
      end
      rx_q.push_back(it);
    endfunction

    function void observe_link();
      bit active = vif.link_active;
      if (active && !was_active) begin
        ctrl_log::check(expect_up_at == env.cyc, unit_fc(),
                        "link enters active the cycle after R4 of the deciding flit", $sformatf(
                        "cycle %0d", expect_up_at), $sformatf("cycle %0d", env.cyc));
        up_cycle = env.cyc;
        start_r4 = expect_up_at - 1;
        expect_timeout_at = start_r4 + vif.init_timeout + 1;
      end
      if (!active && was_active) begin
        bit expected = (env.cyc == expect_down_at) ||
            (env.link_fall_t[id] >= 0 && env.cyc >= env.link_fall_t[id] &&
             env.cyc <= env.link_fall_t[id] + 3) ||
            (env.cyc == expect_timeout_at && !non_init_seen) || env.down_allowed[id];
        ctrl_log::check(expected, unit_fc(), "link leaves active only for a stated cause",
                        $sformatf(
                        "cycle %0d (init flit) or %0d (time-out)", expect_down_at, expect_timeout_at
                        ), $sformatf("down at %0d", env.cyc));
        entry_cycle = env.cyc;
        good_init_since_entry = 0;
        non_init_seen = 0;
        expect_up_at = -1;
        ret_q.delete();
        partner.ret_q.delete();
        partner.np_release.delete();
        np_release.delete();
      end
      if (active && was_active) begin
        if (expect_down_at == env.cyc)
          ctrl_log::fail(unit_fc(),
                         "link down the cycle after R4 of a good init flit after a non-init flit",
                         "down", "still active");
        if (expect_timeout_at == env.cyc && !non_init_seen)
          ctrl_log::fail(
              unit_fc(), $sformatf(
              "init time-out: down at R4 %0d + INIT_TIMEOUT %0d + 1", start_r4, vif.init_timeout),
              "down", "still active");
      end
      if (!active && !was_active && expect_up_at == env.cyc)
        ctrl_log::fail(unit_fc(), "link enters active the cycle after R4 of the deciding flit",
                       $sformatf("active at %0d", expect_up_at), "not active");
      was_active = active;
    endfunction

    function void observe_r4();
      bit [47:0] lp;
      bit [21:0] m;
      bit init;
      if (r4 == null) return;
      if (!r4.good) return;
      lp = r4.lp;
      m = lp[`RGL_LP_MSG];
      init = (lp[`RGL_LP_COUNT] == `RGL_COUNT_INIT);
      if (vif.link_state == `RGL_LINK_INIT) begin
        // the answer: an init message with heard set that echoes this end's epoch, in an init
        // flit or in a non-init flit of a partner that is already active
        if (is_init_msg(m) && m[`RGL_INIT_HEARD] && m[`RGL_INIT_ECHO] == own_epoch) begin
          expect_up_at   = env.cyc + 1;
          up_by_non_init = !init;
        end
        if (init) good_init_since_entry = 1;
      end else if (vif.link_state == `RGL_LINK_DOWN) begin
        if (init) good_init_since_entry = 1;
      end else if (vif.link_active) begin
        if (init) begin
          if (non_init_seen) expect_down_at = env.cyc + 1;
          else ignored_init++;
        end else begin
          non_init_seen = 1;
        end
      end
      // echoes take effect in every link state, the other L0p messages only while active
      if (!init && is_l0p(m)) begin
        int op = m[`RGL_L0P_OP];
        if (env.trace)
          $display(
              "TRACE %0d %s receives %s (R4, link state %0d)",
              env.cyc,
              name,
              msg_text(
                  m
              ),
              vif.link_state
          );
        if (op == `RGL_L0P_OP_ECHO && pend_valid && m[`RGL_L0P_INDEX] == pend_index &&
            m[`RGL_L0P_EPOCH] == pend_epoch && echo_t < 0) begin
          echo_t = env.cyc;
          echo_while_inactive = !vif.link_active;
          echo_link_state = vif.link_state;
        end
      end
      if (vif.link_active && !init) begin
        // sender credit model
        if (m[`RGL_MSG_KIND] == `RGL_KIND_CREDIT) begin
          lim[m[`RGL_CREDIT_SEL]] = m[`RGL_CREDIT_LIMIT];
          updates_applied++;
        end
        if (is_l0p(m)) begin
          int op = m[`RGL_L0P_OP];
          if (op == `RGL_L0P_OP_REQ) req_rx_t = env.cyc;
          if (op == `RGL_L0P_OP_ACK && ack_rx_t < 0) ack_rx_t = env.cyc;
          if (op == `RGL_L0P_OP_REJECT && reject_rx_t < 0) reject_rx_t = env.cyc;
          if (op == `RGL_L0P_OP_WAKE && wake_rcvd_t < 0) wake_rcvd_t = env.cyc;
        end
      end
      // the deciding flit may also enter active through a non-init flit
      if (vif.link_state == `RGL_LINK_INIT && !init && expect_up_at == env.cyc + 1)
        non_init_seen = 1;
    endfunction

    function void observe_credits();
      bit acc = vif.s_tx_valid && vif.s_tx_ready;
      bit [2:0] flags = vif.credit_ready;
      bit [2:0] pool = vif.credit_pool;
      ctrl_log::check(pool[1] == 1'b0 || !flags[1], unit_fc(),
                      "non-posted never from the shared pools", "credit_pool[1]=0", "1");
      // flags held while a presented beat waits
      if (prev_waiting && vif.link_active && was_active) begin
        for (int s = 0; s < SEGMENTS; s++) begin
          if (beat_start[s]) begin
            int c = beat_class[2*s+:2];
            if (prev_flags[c]) begin
              held_checks++;
              ctrl_log::check(flags[c] && pool[c] == prev_pool[c], unit_fc(), $sformatf(
                              "flag and pool of class %0d held while the beat waits", c), $sformatf(
                              "ready=1 pool=%0d", prev_pool[c]), $sformatf(
                              "ready=%0d pool=%0d", flags[c], pool[c]));
            end
          end
        end
      end
      if (acc && vif.link_active) begin
        ctrl_return r = new();
        r.t = env.cyc + 2 * env.delay + 30 + $urandom_range(0, 20);
        accepted_beats++;
        for (int s = 0; s < SEGMENTS; s++) begin
          if (beat_start[s]) begin
            int c = beat_class[2*s+:2];
            int p = (c != 1 && pool[c]) ? 3 : c;
            ctrl_log::check(flags[c], unit_fc(), "a started class had its flag at acceptance", "1",
                            "0");
            used[2*p] += 1;
            used[2*p+1] += 16'(beat_length[8*s+:8]) + 1;
            r.hdr[p] += 1;
            r.data[p] += beat_length[8*s+:8] + 1;
            if (c == 1) r.np++;
          end
        end
        for (int i = 0; i < 8; i++)
        ctrl_log::check(16'(lim[i] - used[i]) < 16'h8000, unit_fc(), $sformatf(
                        "sender charge within the limit received, select %0d", i), $sformatf(
                        "consumed <= limit %0d", lim[i]), $sformatf("consumed %0d", used[i]));
        partner.ret_q.push_back(r);
        beat_valid = 0;
      end
      prev_waiting = beat_valid && vif.link_active;
      prev_flags = flags;
      prev_pool = pool;
    endfunction
  endclass

  // BOTH ENDS, CHANNEL AND PHY
  class ctrl_env;
    ctrl_side side[2];
    longint cyc;
    int delay = 10;
    int train_cycles = 24;
    bit phy_ready;
    bit phy_link_up = 1;
    int train_left;
    bit trained_once;
    beat_t chan_data[2][$];
    bit chan_valid[2][$];
    int reset_len_of[2];
    bit down_allowed[2];
    int nak_pct;
    int echo_window = 2;
    bit expect_answer = 1;
    bit checks_heard = 1;
    int bad_run_retrain = 32;  // stands in for the replay limit of the full block
    int replay_retrains;
    bit trace;

    // channel errors, by receiving end
    bit corrupt_heard_to[2];
    bit corrupt_non_init_to[2];
    longint keep_lo_to[2] = '{-1, -1};  // a non-init flit whose R4 falls in this window stays good
    longint keep_hi_to[2] = '{-1, -1};
    int corrupt_credit_pct_to[2];
    bit corrupt_request_to[2];
    int corrupt_announce_to[2];
    int corrupt_echo_to[2];
    int corrupt_init_pct_to[2];
    int corrupted[2];

    // per-end PHY link and injected messages, by sending end
    bit link_down_to[2];
    longint link_fall_t[2] = '{-1, -1};
    bit [21:0] inject_from[2];
    bit inject_valid_from[2];
    longint injected_at[2] = '{-1, -1};

    function new(virtual ctrl_end_if #(.LANES(LANES)) a, virtual ctrl_end_if #(.LANES(LANES)) b);
      side[0] = new(0, a, this);
      side[1] = new(1, b, this);
      side[0].partner = side[1];
      side[1].partner = side[0];
      for (int i = 0; i < 2; i++) begin
        side[i].vif.phy_link_up = 1;
        side[i].vif.phy_ready = 0;
        side[i].vif.phy_rx_valid = 0;
        side[i].vif.phy_rx_data = '0;
        side[i].vif.rst_n = 0;
        side[i].vif.s_tx_ready = 0;
        side[i].vif.fc_msg_taken = 0;
        side[i].vif.wc_msg_taken = 0;
        side[i].vif.tx_flit_valid = 0;
      end
    endfunction

    // channel errors; the receiving end is s.partner
    function bit corrupt(ctrl_side s, ctrl_flit f, longint sent_cycle);
      int to = s.partner.id;
      bit [21:0] m = f.msg;
      bit bad = 0;
      if (f.init) begin
        if (corrupt_heard_to[to] && is_init_msg(m) && m[`RGL_INIT_HEARD]) bad = 1;
        if ($urandom_range(0, 99) < corrupt_init_pct_to[to]) bad = 1;
      end else begin
        if (corrupt_non_init_to[to])
          bad = !(sent_cycle + delay + 4 >= keep_lo_to[to] && sent_cycle + delay + 4 <= keep_hi_to[to]);
        if (m[`RGL_MSG_KIND] == `RGL_KIND_CREDIT && $urandom_range(
                0, 99
            ) < corrupt_credit_pct_to[to])
          bad = 1;
        if (is_l0p(m)) begin
          int op = m[`RGL_L0P_OP];
          if (op == `RGL_L0P_OP_REQ && corrupt_request_to[to]) bad = 1;
          if (op == `RGL_L0P_OP_ANNOUNCE && corrupt_announce_to[to] > 0) begin
            corrupt_announce_to[to]--;
            bad = 1;
          end
          if (op == `RGL_L0P_OP_ECHO && corrupt_echo_to[to] > 0) begin
            corrupt_echo_to[to]--;
            bad = 1;
            s.rx_tolerant = 1;
          end
        end
      end
      if (bad) corrupted[to]++;
      if (bad && trace && is_l0p(m))
        $display("TRACE %0d channel loses %s towards %s", cyc, msg_text(m), to ? "B" : "A");
      return bad;
    endfunction

    function void reset_end(int i, int cycles);
      side[i].reset_left = cycles;
      side[1-i].rx_tolerant = 1;
      reset_len_of[i] = cycles;
    endfunction

    function void retrain();
      train_left = train_cycles;
    endfunction

    // one cycle, at the falling edge
    task step();
      cyc++;
      ctrl_log::cycle = cyc;

      // PHY and channel outputs of this cycle
      if (train_left > 0) begin
        train_left--;
        phy_ready = 0;
        if (train_left == 0) begin
          phy_ready = 1;
          trained_once = 1;
        end
      end
      for (int i = 0; i < 2; i++) begin
        side[i].vif.phy_ready   = phy_ready;
        side[i].vif.phy_link_up = phy_link_up && !link_down_to[i];
        if (chan_data[1-i].size() >= delay) begin
          side[i].vif.phy_rx_data  = chan_data[1-i].pop_front();
          side[i].vif.phy_rx_valid = chan_valid[1-i].pop_front();
        end else begin
          side[i].vif.phy_rx_data  = '0;
          side[i].vif.phy_rx_valid = 0;
        end
      end
      side[0].drive_inputs();
      side[1].drive_inputs();
      #1;
      side[0].drive_glue();
      side[1].drive_glue();
      #1;
      side[0].observe();
      side[1].observe();

      // beats enter the channel; a retraining loses what is in it
      for (int i = 0; i < 2; i++) begin
        if (!phy_ready) begin
          chan_data[i].delete();
          chan_valid[i].delete();
          side[1-i].ready_low_since_rx = 1;
          side[1-i].rx_tolerant = 0;
          side[i].wake_sent_t = -1;
          side[i].wake_rcvd_t = -1;
          side[i].restart_count = 0;
          side[i].exp_code = 0;
          side[i].pend_valid = 0;
        end else begin
          chan_data[i].push_back(side[i].vif.phy_tx_valid === 1'b1 ? side[i].vif.phy_tx_data : '0);
          chan_valid[i].push_back(side[i].vif.rst_n && side[i].vif.phy_tx_valid === 1'b1);
        end
      end
      if ((side[0].vif.rst_n && side[0].vif.phy_retrain) || (side[1].vif.rst_n && side[1].vif.phy_retrain))
        retrain();
      if (train_left > 0) phy_ready = 0;
    endtask
  endclass

  `include "ctrl_tests.svh"
  `include "ctrl_tests_l0p.svh"

endpackage
