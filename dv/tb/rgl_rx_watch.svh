// RECEIVE FRAMING AND BAD-FLIT LIMIT
// Each receiver's framing is followed from its own phy_rx beats as the
// interface specification gives it, not from the sender's: the beat phase
// and flit index restart with the first valid beat after phy_ready rises, at
// full width, and the width changes at the flit index of an announcement
// that the receiver took while active. A receiver that lost beats is thus
// out of step here exactly as in the block. The width changes at the switch
// flit of an announcement taken while active, found by counting frames (B
// valid beats at the receive width, good or bad) from the carrier: it is the
// (256/B)th frame after it. From the flits so framed the watch predicts
// every bad-flit retrain request (phy_retrain in R5 of the flit that brings
// the run of bad flits to BAD_LIMIT), logs for every receive switch R1 of
// the last frame at the old width, and keeps the cycles in which the
// receiver was armed.
class rgl_rx_watch;
  localparam int HIST = 8192;

  // BAD-FLIT RUN, by receiving instance
  int limit[2] = '{`RGL_DEF_BAD_LIMIT, `RGL_DEF_BAD_LIMIT};
  int run[2];
  bit run_unsure[2];  // the limit was written during the run
  bit framing_known[2];  // phy_ready has been low since reset
  longint pred[2][$];  // R5 of each predicted bad-flit retrain still due
  longint pred_log[2][$];  // every one
  longint pred_unsure[2][$];  // the same where the run or framing is not known
  longint pulses[2][$];  // phy_retrain pulses, the one after reset included
  int bad[2];
  int good[2];
  int max_run[2];
  int missed[2];  // predicted pulses not seen
  bit predict = 1;  // 0: frame and judge flits only, predict no retrain

  // LAST FLIT FRAMED, by receiving instance, for a caller that follows
  // every flit: set in the cycle of its last beat, corrected when good
  bit flit_done[2];
  flit_t flit_f[2];
  bit flit_good[2];
  int flit_ncorr[2];

  // RECEIVE FRAMING
  bit restart[2];
  int w[2];
  int nb[2];
  int idx[2];
  flit_t asm_f[2];
  bit asm_sent[2];  // every beat so far as the partner sent it, in the partner's framing
  bit arm_v[2];
  int fc[2];  // frames since framing restarted
  int arm_at[2];  // frame count of the switch flit
  longint arm_from[2];  // R4 + 1 of the carrier
  longint arm_until[2];  // R1 of the last frame before the switch flit
  bit armed_hist[2][HIST];
  int arm_code[2];
  bit arm_ep[2];
  bit done_v[2];
  bit done_ep[2];
  longint ann_eff[2][$];  // announcements received, by the cycle they take effect
  bit [21:0] ann_msg[2][$];
  int ann_at[2][$];  // frame count of their switch flit
  int out_of_step[2];  // flits framed differently from the sender's framing
  longint misframed_at[2] = '{-1, -1};  // last beat framed unlike the sender's

  // receive switches: R1 of the last flit at the old width, old and new lanes
  longint sw_r1[2][$];
  int sw_from[2][$];
  int sw_to[2][$];

  // PORT HISTORY
  phy_vec_t tx_beat[2][256];
  longint tx_cyc[2][256];
  bit tx_valid_hist[2][HIST];
  bit [TB_LANES-1:0] idle_hist[2][HIST];
  longint ready_falls[2][$];
  bit ready_prev[2];
  longint seen_upto = -1;  // last cycle in the history
  bit in_reset[2];

  function new();
    for (int i = 0; i < 2; i++) begin
      in_reset[i] = 1;
      w[i] = TB_LANES;
    end
  endfunction

  function void set_limit(int i, int v, longint cyc);
    if (run[i] != 0) run_unsure[i] = 1;
    limit[i] = v & 8'hff;
  endfunction

  // cycle n of instance i: rst_n, phy_ready, the beat on phy_rx, phy_retrain,
  // the beat on phy_tx, phy_lane_idle; sent_w and sent_b are the sender's
  // framing of the beat on phy_rx, delay the channel delay towards i, and
  // active the link state of i as seen on its phy_tx
  function void observe(int i, longint n, bit rst, bit ready, bit rx_valid,
                        const ref phy_vec_t rx_data, input bit retrain, input bit tx_valid,
                        const ref phy_vec_t tx_data, input bit [TB_LANES-1:0] idle,
                        input int sent_w, input int sent_b, input int delay, input bit active);
    tx_valid_hist[i][n%HIST] = rst && tx_valid;
    idle_hist[i][n%HIST] = idle;
    if (i == 1) seen_upto = n;
    if (rst && tx_valid) begin
      tx_beat[i][n%256] = tx_data;
      tx_cyc[i][n%256]  = n;
    end
    if (!rst) begin
      if (!in_reset[i]) begin
        in_reset[i] = 1;
        limit[i] = `RGL_DEF_BAD_LIMIT;
        run[i] = 0;
        run_unsure[i] = 0;
        framing_known[i] = 0;
        restart[i] = 1;
        arm_v[i] = 0;
        arm_until[i] = -1;
      end
      armed_hist[i][n%HIST] = 0;
      return;
    end
    in_reset[i] = 0;
    if (retrain) pulses[i].push_back(n);
    if (ready_prev[i] && !ready) ready_falls[i].push_back(n);
    ready_prev[i] = ready;
    if (!ready) begin
      // whether a request still on its way to R5 survives the fall is not
      // specified
      while (pred[i].size() != 0) begin
        pred_unsure[i].push_back(pred[i][0]);
        void'(pred_log[i].pop_back());
        void'(pred[i].pop_front());
      end
      run[i] = 0;
      run_unsure[i] = 0;
      framing_known[i] = 1;
      restart[i] = 1;
      arm_v[i] = 0;
      arm_until[i] = -1;
      ann_eff[i].delete();
      ann_msg[i].delete();
      ann_at[i].delete();
    end
    while (pred[i].size() != 0 && pred[i][0] <= n) begin
      if (pred[i][0] == n && !retrain) begin
        missed[i]++;
        rgl_report::error($sformatf(
                          "%s: no phy_retrain in cycle %0d, R5 of the flit that brought the run of bad flits to BAD_LIMIT %0d",
                          rgl_ref_model::inst(
                              i
                          ),
                          n,
                          limit[i]
                          ));
      end
      void'(pred[i].pop_front());
    end
    // announcements take effect in R4 while the receiver is active
    take_announcements(i, n, active);
    if (ready && rx_valid) rx_beat(i, n, rx_data, sent_w, sent_b, delay, active);
    armed_hist[i][n%HIST] = (arm_v[i] || arm_until[i] >= n) && arm_from[i] <= n;
  endfunction

  // the receiver of instance i was armed in cycle c
  function bit armed_at(int i, longint c);
    if (c < 0 || c > seen_upto || c <= seen_upto - HIST) return 0;
    return armed_hist[i][c%HIST];
  endfunction

  function void rx_beat(int i, longint n, const ref phy_vec_t p, input int sent_w, input int sent_b,
                        input int delay, input bit active);
    longint s;
    bit same;
    if (restart[i]) begin
      restart[i] = 0;
      w[i] = TB_LANES;
      nb[i] = 0;
      idx[i] = 0;
      fc[i] = 0;
      arm_v[i] = 0;
      arm_until[i] = -1;
      done_v[i] = 0;
      ann_eff[i].delete();
      ann_msg[i].delete();
      ann_at[i].delete();
    end
    s = n - delay;
    same = s >= 0 && tx_cyc[1-i][s%256] == s && tx_beat[1-i][s%256] == p && sent_w == w[i] &&
        sent_b == nb[i];
    if (nb[i] == 0) begin
      asm_f[i] = '0;
      asm_sent[i] = 1;
    end
    asm_sent[i] &= same;
    if (sent_w != w[i] || sent_b != nb[i]) misframed_at[i] = n;
    rgl_flit_codec::beat_to_flit(asm_f[i], p, w[i], nb[i]);
    nb[i]++;
    if (nb[i] < 16 / w[i]) return;
    nb[i] = 0;
    rx_flit(i, n, active);
  endfunction

  // a flit whose last beat is on phy_rx in cycle n (R0)
  function void rx_flit(int i, longint n, bit active);
    int ncorr;
    bit ok;
    rgl_lp_t lp;
    // a flit that arrived as it was sent is good without decoding
    ncorr = 0;
    if (asm_sent[i]) ok = 1;
    else begin
      ok = rgl_flit_codec::decode(asm_f[i], ncorr);
      out_of_step[i]++;
    end
    flit_done[i] = 1;
    flit_f[i] = asm_f[i];
    flit_good[i] = ok;
    flit_ncorr[i] = ncorr;
    lp = rgl_flit_codec::lp(asm_f[i]);
    // a reserved used-word count is treated as a bad flit
    if (ok && lp.count > TB_PAY_WORDS && lp.count != `RGL_COUNT_INIT) ok = 0;
    if (!ok) begin
      bad[i]++;
      run[i]++;
      if (run[i] > max_run[i]) max_run[i] = run[i];
      if (predict && limit[i] != 0 && run[i] >= limit[i]) begin
        if (run_unsure[i] || !framing_known[i]) pred_unsure[i].push_back(n + 5);
        else begin
          pred[i].push_back(n + 5);
          pred_log[i].push_back(n + 5);
        end
        rgl_report::info($sformatf(
                         "%s: bad flit %0d in a row in cycle %0d reaches BAD_LIMIT, phy_retrain expected in %0d",
                         rgl_ref_model::inst(
                             i
                         ),
                         run[i],
                         n,
                         n + 5
                         ));
        run[i] = 0;
        run_unsure[i] = 0;
      end
    end else begin
      good[i]++;
      run[i] = 0;
      run_unsure[i] = 0;
      // the carrier's switch flit is 256/B frames on, B from the width now
      if (lp.count <= TB_PAY_WORDS && lp.msg[`RGL_MSG_KIND] == `RGL_KIND_CTRL &&
          lp.msg[`RGL_MSG_SUB] == `RGL_SUB_L0P && lp.msg[`RGL_L0P_OP] == `RGL_L0P_OP_ANNOUNCE) begin
        ann_eff[i].push_back(n + 4);
        ann_msg[i].push_back(lp.msg);
        ann_at[i].push_back(fc[i] + 16 * w[i]);
      end
    end
    idx[i] = (idx[i] + 1) % TB_FIDX_MOD;
    fc[i]++;
    if (arm_v[i] && fc[i] == arm_at[i]) begin
      arm_v[i]   = 0;
      arm_until[i] = n + 1;
      done_v[i]  = 1;
      done_ep[i] = arm_ep[i];
      if ((TB_LANES >> arm_code[i]) != w[i]) begin
        rgl_report::debug($sformatf(
                          "receive watch %s: flit index %0d at x%0d from the flit after cycle %0d",
                          rgl_ref_model::inst(
                              i
                          ),
                          idx[i],
                          TB_LANES >> arm_code[i],
                          n
                          ));
        sw_r1[i].push_back(n + 1);
        sw_from[i].push_back(w[i]);
        sw_to[i].push_back(TB_LANES >> arm_code[i]);
        w[i] = TB_LANES >> arm_code[i];
      end
    end
  endfunction

  // announcements in effect in cycle n, unless the receiver is not active
  // or their epoch is that of the last change carried out
  function void take_announcements(int i, longint n, bit active);
    bit [21:0] m;
    int at;
    while (ann_eff[i].size() != 0 && ann_eff[i][0] <= n) begin
      m  = ann_msg[i][0];
      at = ann_at[i][0];
      void'(ann_eff[i].pop_front());
      void'(ann_msg[i].pop_front());
      void'(ann_at[i].pop_front());
      if (!active) continue;
      if (done_v[i] && done_ep[i] == m[`RGL_L0P_EPOCH]) continue;
      rgl_report::debug($sformatf(
                        "receive watch %s: announcement of index %0d, x%0d, epoch %0d armed in cycle %0d for frame %0d (now %0d)",
                        rgl_ref_model::inst(
                            i
                        ),
                        m[`RGL_L0P_INDEX],
                        TB_LANES >> m[`RGL_L0P_WIDTH],
                        m[`RGL_L0P_EPOCH],
                        n,
                        at,
                        fc[i]
                        ));
      if (!arm_v[i]) arm_from[i] = n + 1;
      arm_v[i]  = 1;
      arm_at[i] = at;
      arm_code[i] = m[`RGL_L0P_WIDTH];
      arm_ep[i] = m[`RGL_L0P_EPOCH];
    end
  endfunction

  // predicted bad-flit retrains of instance i in cycles [from, to]
  function int predicted(int i, longint from, longint to, bit sure = 1);
    int k;
    k = 0;
    for (int j = 0; j < pred_log[i].size(); j++)
    if (pred_log[i][j] >= from && pred_log[i][j] <= to) k++;
    if (!sure)
      for (int j = 0; j < pred_unsure[i].size(); j++)
      if (pred_unsure[i][j] >= from && pred_unsure[i][j] <= to) k++;
    return k;
  endfunction

  // last valid beat on phy_tx of instance i before cycle c, -1 if none in
  // the history
  function longint tx_before(int i, longint c);
    for (longint t = c - 1; t >= 0 && t > c - HIST; t--) if (tx_valid_hist[i][t%HIST]) return t;
    return -1;
  endfunction

  function bit ready_fell(int i, longint from, longint to);
    for (int k = 0; k < ready_falls[i].size(); k++)
    if (ready_falls[i][k] > from && ready_falls[i][k] <= to) return 1;
    return 0;
  endfunction
endclass
