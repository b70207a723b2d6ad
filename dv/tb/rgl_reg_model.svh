// REGISTER MODEL
// The register map of the interface specification (offsets, access, reset
// values, implemented bits) and an event tracker that counts, from the flits
// and pulses on the ports, every event that a counter or an interrupt bit
// records. Counts that the reference model keeps itself are taken from it by
// the tests; the tracker covers the rest (resends by kind, ignored naks, timer
// expiries, retrain requests, protocol errors, L0p outcomes) and the NOP count
// cycle by cycle.

typedef enum int {
  RG_RO,
  RG_RW,
  RG_RW1C,
  RG_PULSE,  // write 1 to act, reads 0
  RG_CNT
} rg_access_e;

typedef struct {
  string      name;
  bit [11:0]  addr;
  rg_access_e acc;
  bit [31:0]  reset;
  bit [31:0]  mask;   // bits that hold a value
  bit         fixed;  // reset value known whatever the link does
} rg_reg_t;

class rgl_reg_map;
  rg_reg_t regs[$];
  string cnt_name[`RGL_COUNTERS];

  function new(int lanes = TB_LANES);
    bit [31:0] build;
    build = {4'h0, 12'(lanes == 16 ? 256 : 64), 8'(lanes / 2), 8'(lanes)};
    add("ID", `RGL_REG_ID, RG_RO, `RGL_ID_VALUE, '1, 1);
    add("BUILD", `RGL_REG_BUILD, RG_RO, build, '1, 1);
    add("CONTROL", `RGL_REG_CONTROL, RG_PULSE, 0, 32'h1, 1);
    add("STATUS", `RGL_REG_STATUS, RG_RO, 0, 32'hff, 0);
    add("INT_STATUS", `RGL_REG_INT_STATUS, RG_RW1C, 0, 32'hff, 0);
    add("INT_ENABLE", `RGL_REG_INT_ENABLE, RG_RW, 0, 32'hff, 1);
    add("REPLAY_TIMER", `RGL_REG_REPLAY_TIMER, RG_RW, 512, 32'hffff, 1);
    add("REPLAY_LIMIT", `RGL_REG_REPLAY_LIMIT, RG_RW, 4, 32'hff, 1);
    add("NAK_RETRY", `RGL_REG_NAK_RETRY, RG_RW, 400, 32'hffff, 1);
    add("HOLD_ROOM", `RGL_REG_HOLD_ROOM, RG_RW, 8, 32'h1ff, 1);
    add("L0P_ACK_LIMIT", `RGL_REG_L0P_ACK_LIMIT, RG_RW, 438, 32'hffff, 1);
    add("L0P_ABANDON_LIMIT", `RGL_REG_L0P_ABANDON_LIMIT, RG_RW, 875, 32'hffff, 1);
    add("INIT_TIMEOUT", `RGL_REG_INIT_TIMEOUT, RG_RW, 2048, 32'hffff, 1);
    add("HELD_REPEAT", `RGL_REG_HELD_REPEAT, RG_RW, 16, 32'hff, 1);
    add("L0P_REQUEST", `RGL_REG_L0P_REQUEST, RG_RW, 0, 32'h7, 1);  // [31] go reads 0
    add("L0P_STATUS", `RGL_REG_L0P_STATUS, RG_RO, 0, 32'h7f, 0);
    add("BAD_LIMIT", `RGL_REG_BAD_LIMIT, RG_RW, `RGL_DEF_BAD_LIMIT, 32'hff, 1);
    cnt_name = '{
        "TX_FLITS",
        "TX_NOPS",
        "RX_FLITS",
        "CORRECTED",
        "BAD",
        "DUPLICATES",
        "HELD",
        "NAK_SENT",
        "NAK_RECEIVED",
        "NAK_IGNORED",
        "SEL_RESENDS",
        "GBN_RESENDS",
        "TIMER_EXPIRIES",
        "RETRAINS",
        "L0P_DONE",
        "L0P_REJECTED",
        "L0P_ABANDONED",
        "PROTOCOL_ERRORS",
        "LINK_DOWNS",
        "GBN_NAKS"
    };
    for (int k = 0; k < `RGL_COUNTERS; k++)
      add(cnt_name[k], `RGL_REG_CNT_BASE + 12'(4 * k), RG_CNT, 0, '1, 0);
  endfunction

  function void add(string name, bit [11:0] addr, rg_access_e acc, bit [31:0] reset,
                    bit [31:0] mask, bit fixed);
    rg_reg_t r;
    r.name  = name;
    r.addr  = addr;
    r.acc   = acc;
    r.reset = reset & mask;
    r.mask  = mask;
    r.fixed = fixed;
    regs.push_back(r);
  endfunction

  // index of the register at a byte address (bits 1:0 ignored), -1 if unmapped
  function int find(bit [11:0] addr);
    foreach (regs[k]) if (regs[k].addr == {addr[11:2], 2'b00}) return k;
    return -1;
  endfunction

  static function bit [31:0] lanes_of(bit [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // value of an RW register after a write
  function bit [31:0] after_write(int k, bit [31:0] old, bit [31:0] wdata, bit [3:0] strb);
    bit [31:0] m;
    m = lanes_of(strb);
    return ((old & ~m) | (wdata & m)) & regs[k].mask;
  endfunction

  // INT_STATUS after a write of ones, events aside
  static function bit [31:0] after_w1c(bit [31:0] old, bit [31:0] wdata, bit [3:0] strb);
    return old & ~(wdata & lanes_of(strb));
  endfunction

  // a write with these strobes sets the bit (CONTROL retrain, L0P_REQUEST go)
  static function bit writes_one(bit [31:0] wdata, bit [3:0] strb, int b);
    return wdata[b] && strb[b/8];
  endfunction

  function bit [11:0] cnt_addr(int idx);
    return `RGL_REG_CNT_BASE + 12'(4 * idx);
  endfunction
endclass

// EVENT TRACKER
// Fed once per cycle with the port values of both instances as sampled at the
// rising edge. Events are logged by instance, counter index and cycle, a
// flit's events in the cycle of its last beat. The sender side is followed as
// the specification states it: acknowledgements, held ranges and naks take
// effect in R4, a slot's decision is in its first share cycle (the first
// beat less TB_SHARE_LAG). Effects are applied LAG cycles late, in cycle
// order, so that every effect of a cycle is known when the cycle is applied.
// An event whose count the specification leaves open (an effect within a
// cycle or two of another that decides it) is logged as uncertain.
// Received flits are framed by a receive watch of the tracker's own, as each
// block frames its phy_rx beats. Transmitted flits are framed at full width,
// which the register tests keep: beat 0 after reset and at the first beat
// after phy_ready rises.
typedef struct {
  int kind;  // 0 ack, 1 held range, 2 nak, 3 new flit, 4 resend
  int a;
  int b;
} rg_effect_t;

class rgl_reg_tracker;
  localparam int LAG = 10;
  localparam int EF_ACK = 0;
  localparam int EF_HELD = 1;
  localparam int EF_NAK = 2;
  localparam int EF_NEW = 3;
  localparam int EF_RESEND = 4;

  // FRAMING
  rgl_rx_watch rxw;
  int tx_nb[2];  // next beat of the flit on phy_tx
  bit tx_restart[2];
  longint tx_first[2];
  flit_t tx_asm[2];
  bit nop_beat[2][longint];  // cycles whose beat on phy_tx is part of a NOP flit
  int delay[2];  // channel delay towards instance i, set by the monitor

  longint ev[2][`RGL_COUNTERS][$];
  longint unsure[2][`RGL_COUNTERS][$];
  longint activity[$];  // cycles with anything other than NOPs and credit updates
  longint ups[2][$];  // first non-init flit after init
  int timer_val[2] = '{`RGL_DEF_REPLAY_TIMER, `RGL_DEF_REPLAY_TIMER};
  int limit_val[2] = '{`RGL_DEF_REPLAY_LIMIT, `RGL_DEF_REPLAY_LIMIT};
  int predicted_retrains[2];
  int reserved_kinds_rx[2];
  int reserved_counts_rx[2];
  int init_rule_checks[2];
  int stale_init_rx[2];  // answers to an earlier epoch received in init
  int stale_noninit_rx[2];
  bit init_rule_errors;
  bit debug;  // print every nak and resend decision

  // TRANSMIT SIDE AS SEEN ON phy_tx
  bit active[2];
  int seen_next[2];  // next new sequence number
  longint release_cyc[2];
  bit reset_pulse_pending[2];
  bit in_reset[2];
  int epoch[2];  // epoch of the current init period
  int last_epoch[2];  // epoch of the previous session, -1 after reset
  bit epoch_seen[2];
  longint init_from[2];  // cycle the current init period began on phy_tx
  longint answer_at[2];  // first good arrival that may make the instance active

  // SENDER STATE AT EFFECT TIME
  int next_seq[2];
  int oldest[2];
  bit range_acked[2][TB_SEQ_MOD];  // acknowledged by a held range
  int sel_queue[2][$];
  bit timer_on[2];
  longint timer_start[2];
  int timer_len[2];  // REPLAY_TIMER taken at the last start
  int no_progress[2];
  longint last_prog[2];
  longint last_seln[2][TB_SEQ_MOD];  // last selective nak for the number
  longint last_cover[2][TB_SEQ_MOD];  // last acknowledgement of the number
  int side_q[2][$];  // selectively resent and not yet acknowledged
  longint unsure_to[2][TB_SEQ_MOD];  // resends of the number are not classified
  rg_effect_t eff[2][longint][$];
  longint done_upto = -1;

  function void log(int i, int idx, longint c, bit sure = 1);
    if (sure) ev[i][idx].push_back(c);
    else unsure[i][idx].push_back(c);
  endfunction

  function int count(int i, int idx, longint from, longint to, bit sure = 1);
    int n;
    n = 0;
    if (sure) begin
      for (int k = 0; k < ev[i][idx].size(); k++)
      if (ev[i][idx][k] >= from && ev[i][idx][k] <= to) n++;
    end else
      for (int k = 0; k < unsure[i][idx].size(); k++)
      if (unsure[i][idx][k] >= from && unsure[i][idx][k] <= to) n++;
    return n;
  endfunction

  // no activity in [from, to]
  function bit quiet(longint from, longint to);
    for (int k = activity.size() - 1; k >= 0; k--) begin
      if (activity[k] < from) return 1;
      if (activity[k] <= to) return 0;
    end
    return 1;
  endfunction

  function new();
    rxw = new();
    rxw.predict = 0;
  endfunction

  // every cycle of [from, to] carries a beat of a NOP flit of instance i
  function bit nop_run(int i, longint from, longint to);
    for (longint c = from; c <= to; c++) if (!nop_beat[i].exists(c)) return 0;
    return 1;
  endfunction

  function void sender_reset(int i);
    next_seq[i] = 0;
    oldest[i]   = 0;
    for (int s = 0; s < TB_SEQ_MOD; s++) begin
      range_acked[i][s] = 0;
      last_seln[i][s]   = -100;
      last_cover[i][s]  = -100;
      unsure_to[i][s]   = -100;
    end
    sel_queue[i].delete();
    side_q[i].delete();
    timer_on[i] = 0;
    no_progress[i] = 0;
    seen_next[i] = 0;
    eff[i].delete();
  endfunction

  function void add_effect(int i, longint c, int kind, int a, int b = 0);
    rg_effect_t e;
    e.kind = kind;
    e.a = a;
    e.b = b;
    eff[i][c].push_back(e);
  endfunction

  // OBSERVATION OF CYCLE n; sent_w and sent_b are the framing in which the
  // partner sent the beat on phy_rx
  function void observe(longint n, bit rst_n[2], bit ready[2], bit tx_valid[2],
                        const ref phy_vec_t tx_data[2], input bit rx_valid[2],
                        const ref phy_vec_t rx_data[2], input bit retrain[2], input int sent_w[2],
                        input int sent_b[2]);
    for (int i = 0; i < 2; i++) begin
      rxw.flit_done[i] = 0;
      rxw.observe(i, n, rst_n[i], ready[i], rx_valid[i], rx_data[i], retrain[i], tx_valid[i],
                  tx_data[i], '0, sent_w[i], sent_b[i], delay[i], active[i]);
    end
    for (int i = 0; i < 2; i++) begin
      if (!rst_n[i]) begin
        if (!in_reset[i]) begin
          in_reset[i] = 1;
          active[i]   = 0;
          sender_reset(i);
          epoch_seen[i] = 0;
          last_epoch[i] = -1;
          answer_at[i]  = -1;
        end
        tx_nb[i] = 0;
        tx_restart[i] = 1;
        continue;
      end
      if (in_reset[i]) begin
        in_reset[i] = 0;
        release_cyc[i] = n;
        reset_pulse_pending[i] = 1;
        init_from[i] = n;
      end
      if (retrain[i]) begin
        if (reset_pulse_pending[i] && n <= release_cyc[i] + 8) reset_pulse_pending[i] = 0;
        else begin
          log(i, `RGL_CNT_RETRAINS, n);
          activity.push_back(n);
        end
      end
      if (!ready[i]) tx_restart[i] = 1;
      if (tx_valid[i]) tx_beat(i, n, tx_data[i], ready[i]);
      if (rxw.flit_done[i])
        observe_rx(i, n, rxw.flit_f[i], rxw.flit_good[i], rxw.flit_ncorr[i]);
    end
    apply_upto(n - LAG);
  endfunction

  function void tx_beat(int i, longint n, const ref phy_vec_t p, input bit ready);
    if (tx_restart[i] && ready) begin
      tx_restart[i] = 0;
      tx_nb[i] = 0;
    end
    if (tx_nb[i] == 0) begin
      tx_first[i] = n;
      tx_asm[i]   = '0;
    end
    rgl_flit_codec::beat_to_flit(tx_asm[i], p, TB_LANES, tx_nb[i]);
    tx_nb[i]++;
    if (tx_nb[i] < tb_beats_of(0)) return;
    tx_nb[i] = 0;
    observe_tx(i, n, tx_first[i], tx_asm[i]);
  endfunction

  // a flit on phy_tx, first beat in cycle first, last in n
  function void observe_tx(int i, longint n, longint first, const ref flit_t f);
    rgl_lp_t lp;
    lp = rgl_flit_codec::lp(f);
    if (lp.count == `RGL_COUNT_INIT) begin
      if (active[i]) begin
        active[i] = 0;
        sender_reset(i);
        log(i, `RGL_CNT_LINK_DOWNS, n);
        activity.push_back(n);
        init_from[i]  = n;
        answer_at[i]  = -1;
        epoch_seen[i] = 0;
      end
      if (!epoch_seen[i]) begin
        epoch_seen[i] = 1;
        epoch[i] = lp.msg[`RGL_INIT_EPOCH];
        if (last_epoch[i] < 0 && epoch[i] != 0)
          rgl_report::error($sformatf(
                            "phy_tx of %s: init epoch %0d after reset, expected 0",
                            rgl_ref_model::inst(
                                i
                            ),
                            epoch[i]
                            ));
        if (last_epoch[i] >= 0 && epoch[i] == last_epoch[i])
          rgl_report::error($sformatf(
                            "phy_tx of %s: init epoch %0d again after the link went down",
                            rgl_ref_model::inst(
                                i
                            ),
                            epoch[i]
                            ));
      end else if (lp.msg[`RGL_INIT_EPOCH] != epoch[i])
        rgl_report::error(
            $sformatf(
            "phy_tx of %s: init epoch changed within one init period", rgl_ref_model::inst(i)));
      return;
    end
    if (lp.count > TB_PAY_WORDS) return;
    if (!active[i]) begin
      // the spec's entry rule: a good flit with heard = 1 and echo = own epoch
      init_rule_checks[i]++;
      if (!epoch_seen[i] || answer_at[i] < 0 || answer_at[i] > n - 5) begin
        init_rule_errors = 1;
        rgl_report::error($sformatf(
                          "phy_tx of %s: first non-init flit without a good answer to its init epoch %0d since cycle %0d (first answer in cycle %0d)",
                          rgl_ref_model::inst(
                              i
                          ),
                          epoch[i],
                          init_from[i],
                          answer_at[i]
                          ));
      end
      active[i] = 1;
      ups[i].push_back(n);
      activity.push_back(n);
      last_epoch[i] = epoch[i];
      sender_reset(i);
    end
    if (lp.count == 0) begin
      log(i, `RGL_CNT_TX_NOPS, n);
      for (longint c = first; c <= n; c++) nop_beat[i][c] = 1;
    end else begin
      log(i, `RGL_CNT_TX_FLITS, n);
      activity.push_back(n);
      if (lp.seq == seen_next[i]) begin
        seen_next[i] = (seen_next[i] + 1) % TB_SEQ_MOD;
        add_effect(i, first - TB_SHARE_LAG, EF_NEW, lp.seq);
      end else add_effect(i, first - TB_SHARE_LAG, EF_RESEND, lp.seq);
    end
    if (lp.msg[`RGL_MSG_KIND] == `RGL_KIND_CTRL && lp.msg[`RGL_MSG_SUB] == `RGL_SUB_NAK) begin
      log(i, `RGL_CNT_NAK_SENT, n);
      if (lp.msg[`RGL_NAK_GBN]) log(i, `RGL_CNT_GBN_NAKS, n);
      activity.push_back(n);
    end
  endfunction

  // a flit on phy_rx, framed by the receiver, last beat in cycle n (R0);
  // f is corrected when good
  function void observe_rx(int i, longint n, const ref flit_t f, input bit good, input int ncorr);
    rgl_lp_t lp;
    bit init_msg;
    if (!good) begin
      log(i, `RGL_CNT_BAD, n);
      activity.push_back(n);
      return;
    end
    if (ncorr != 0) begin
      log(i, `RGL_CNT_CORRECTED, n);
      activity.push_back(n);
    end
    lp = rgl_flit_codec::lp(f);
    if (lp.count > TB_PAY_WORDS && lp.count != `RGL_COUNT_INIT) begin
      log(i, `RGL_CNT_BAD, n);
      reserved_counts_rx[i]++;
      activity.push_back(n);
      return;
    end
    init_msg = lp.msg[`RGL_MSG_KIND] == `RGL_KIND_CTRL && lp.msg[`RGL_MSG_SUB] == `RGL_SUB_INIT;
    if (init_msg && lp.msg[`RGL_INIT_HEARD] && epoch_seen[i] && !active[i] &&
        lp.msg[`RGL_INIT_ECHO] == epoch[i] && n >= init_from[i] && answer_at[i] < 0)
      answer_at[i] = n;
    if (init_msg && lp.msg[`RGL_INIT_HEARD] && epoch_seen[i] && !active[i] &&
        lp.msg[`RGL_INIT_ECHO] != epoch[i]) begin
      if (lp.count == `RGL_COUNT_INIT) stale_init_rx[i]++;
      else stale_noninit_rx[i]++;
    end
    if (lp.count == `RGL_COUNT_INIT || !active[i]) return;
    if (lp.msg[`RGL_MSG_KIND] == `RGL_KIND_RSVD) begin
      log(i, `RGL_CNT_PROTOCOL_ERRORS, n);
      reserved_kinds_rx[i]++;
      activity.push_back(n);
    end
    add_effect(i, n + 4, EF_ACK, lp.ack);
    if (lp.msg[`RGL_MSG_KIND] == `RGL_KIND_HELD)
      add_effect(i, n + 4, EF_HELD, lp.msg[`RGL_HELD_MISSING], lp.msg[`RGL_HELD_HIGH]);
    if (lp.msg[`RGL_MSG_KIND] == `RGL_KIND_CTRL && lp.msg[`RGL_MSG_SUB] == `RGL_SUB_NAK) begin
      add_effect(i, n + 4, EF_NAK, lp.msg[`RGL_NAK_SEQ], lp.msg[`RGL_NAK_GBN]);
      activity.push_back(n);
    end
  endfunction

  // SENDER EFFECTS
  function int span(int i);
    return (next_seq[i] - oldest[i] + TB_SEQ_MOD) % TB_SEQ_MOD;
  endfunction

  function bit unacked(int i, int s);
    int k;
    k = (s - oldest[i] + TB_SEQ_MOD) % TB_SEQ_MOD;
    return k < span(i) && !range_acked[i][s];
  endfunction

  function int unacked_count(int i);
    int n;
    n = 0;
    for (int k = 0; k < span(i); k++) if (!range_acked[i][(oldest[i]+k)%TB_SEQ_MOD]) n++;
    return n;
  endfunction

  // drop queued resends of acknowledged flits; their side-store copies go too
  function void drop_acked_resends(int i);
    int keep[$];
    for (int k = 0; k < sel_queue[i].size(); k++)
    if (unacked(i, sel_queue[i][k])) keep.push_back(sel_queue[i][k]);
    sel_queue[i] = keep;
    keep.delete();
    for (int k = 0; k < side_q[i].size(); k++)
    if (unacked(i, side_q[i][k])) keep.push_back(side_q[i][k]);
    side_q[i] = keep;
  endfunction

  function bit queued(int i, int s);
    for (int k = 0; k < sel_queue[i].size(); k++) if (sel_queue[i][k] == s) return 1;
    return 0;
  endfunction

  function bit in_side(int i, int s);
    for (int k = 0; k < side_q[i].size(); k++) if (side_q[i][k] == s) return 1;
    return 0;
  endfunction

  function bit new_near(int i, int s, longint c, int w);
    for (longint t = c - w; t <= c + w; t++)
    if (eff[i].exists(t))
      for (int k = 0; k < eff[i][t].size(); k++)
      if (eff[i][t][k].kind == EF_NEW && eff[i][t][k].a == s) return 1;
    return 0;
  endfunction

  function void apply_upto(longint upto);
    while (done_upto < upto) begin
      done_upto++;
      for (int i = 0; i < 2; i++) apply_cycle(i, done_upto);
    end
  endfunction

  function void apply_cycle(int i, longint c);
    rg_effect_t q[$];
    int k, m, h, km, kh;
    if (eff[i].exists(c)) q = eff[i][c];
    // acknowledgements and held ranges first
    foreach (q[x]) begin
      if (q[x].kind == EF_ACK) begin
        k = (q[x].a - oldest[i] + TB_SEQ_MOD) % TB_SEQ_MOD;
        if (k > 0 && k <= span(i)) begin
          for (int j = 0; j < k; j++) begin
            range_acked[i][(oldest[i]+j)%TB_SEQ_MOD] = 0;
            last_cover[i][(oldest[i]+j)%TB_SEQ_MOD]  = c;
          end
          oldest[i] = q[x].a;
          while (oldest[i] != next_seq[i] && range_acked[i][oldest[i]]) begin
            range_acked[i][oldest[i]] = 0;
            oldest[i] = (oldest[i] + 1) % TB_SEQ_MOD;
          end
          no_progress[i] = 0;
          last_prog[i]   = c;
          if (unacked_count(i) > 0) begin
            timer_on[i] = 1;
            timer_start[i] = c;
            timer_len[i] = timer_val[i];
          end else timer_on[i] = 0;
          drop_acked_resends(i);
        end
      end else if (q[x].kind == EF_HELD) begin
        m  = q[x].a;
        h  = q[x].b;
        km = (m - oldest[i] + TB_SEQ_MOD) % TB_SEQ_MOD;
        kh = (h - oldest[i] + TB_SEQ_MOD) % TB_SEQ_MOD;
        if (km < span(i) && kh < span(i) && kh > km) begin
          for (int j = km + 1; j <= kh; j++) begin
            range_acked[i][(oldest[i]+j)%TB_SEQ_MOD] = 1;
            last_cover[i][(oldest[i]+j)%TB_SEQ_MOD]  = c;
          end
          drop_acked_resends(i);
          // a missing oldest flit is resent as for a selective nak, unless
          // it is queued or in the side store already; with more than two
          // selective resends outstanding the side store's content is not
          // known here
          if (km == 0 && !range_acked[i][m] && !queued(
                  i, m
              ) && in_side(
                  i, m
              ) && side_q[i].size() > 2)
            unsure_to[i][m] = c + 16;
          if (km == 0 && !range_acked[i][m] && !queued(i, m) && !in_side(i, m)) begin
            if (debug)
              $display(
                  "TRK %s cycle %0d held range (%0d, %0d) queues a resend of the oldest",
                  rgl_ref_model::inst(
                      i
                  ),
                  c,
                  m,
                  h
              );
            last_seln[i][m] = c;
            if (sel_queue[i].size() < 16) sel_queue[i].push_back(m);
          end
        end
      end
    end
    // naks
    foreach (q[x]) begin
      if (q[x].kind != EF_NAK) continue;
      if (debug)
        $display(
            "TRK %s cycle %0d nak %0d %s unacked %b oldest %0d next %0d sel_queue %0d acknowledged in %0d",
            rgl_ref_model::inst(
                i
            ),
            c,
            q[x].a,
            q[x].b ? "gbn" : "sel",
            unacked(
                i, q[x].a
            ),
            oldest[i],
            next_seq[i],
            sel_queue[i].size(),
            last_cover[i][q[x].a]
        );
      if (unacked(i, q[x].a)) begin
        if (!q[x].b) begin
          last_seln[i][q[x].a] = c;
          if (sel_queue[i].size() < 16) sel_queue[i].push_back(q[x].a);
        end
      end else log(i, `RGL_CNT_NAK_IGNORED, c, !new_near(i, q[x].a, c, 3));
    end
    // slot decisions
    foreach (q[x]) begin
      if (q[x].kind == EF_NEW) begin
        if (unacked_count(i) == 0) begin
          timer_on[i] = 1;
          timer_start[i] = c;
          timer_len[i] = timer_val[i];
        end
        range_acked[i][q[x].a] = 0;
        next_seq[i] = (q[x].a + 1) % TB_SEQ_MOD;
      end else if (q[x].kind == EF_RESEND) begin
        bit sure;
        sure = c != last_seln[i][q[x].a] && c != last_cover[i][q[x].a] && c > unsure_to[i][q[x].a];
        k = -1;
        for (int y = 0; y < sel_queue[i].size(); y++) if (k < 0 && sel_queue[i][y] == q[x].a) k = y;
        if (debug)
          $display(
              "TRK %s cycle %0d resend %0d %s",
              rgl_ref_model::inst(
                  i
              ),
              c,
              q[x].a,
              k >= 0 ? "selective" : "go-back-N"
          );
        if (k >= 0) begin
          sel_queue[i].delete(k);
          if (!in_side(i, q[x].a)) side_q[i].push_back(q[x].a);
          log(i, `RGL_CNT_SEL_RESENDS, c, sure);
          if (!sure) log(i, `RGL_CNT_GBN_RESENDS, c, 0);
        end else begin
          log(i, `RGL_CNT_GBN_RESENDS, c, sure);
          if (!sure) log(i, `RGL_CNT_SEL_RESENDS, c, 0);
        end
      end
    end
    if (eff[i].exists(c)) eff[i].delete(c);
    // replay timer
    if (timer_on[i] && timer_len[i] != 0 && c == timer_start[i] + timer_len[i]) begin
      log(i, `RGL_CNT_TIMER_EXPIRIES, c, c - last_prog[i] > 2);
      activity.push_back(c);
      timer_start[i] = c;
      timer_len[i]   = timer_val[i];
      no_progress[i]++;
      if (limit_val[i] != 0 && no_progress[i] >= limit_val[i]) begin
        predicted_retrains[i]++;
        no_progress[i] = 0;
      end
    end
  endfunction
endclass
