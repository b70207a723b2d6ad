// GO-BACK-N RUNS MEETING FREED RUNS
// Included into class rgl_tests. B's flits towards A are rewritten on the
// way, CRC and parity recomputed: the acknowledgement is held and then moved
// on in steps, and flits whose message is free carry go-back-N naks and held
// ranges. They name only flits before B's own acknowledgement, so only
// flits that B has received. The slot judge of the held-range tests judges
// every slot of both ends. Here it frames each flit at the width the
// reference model follows, so that it also judges the reduced widths.

localparam int GF_NONE = 0;
localparam int GF_HELD = 1;
localparam int GF_NAK = 2;

bit gf_on;
int gf_mode;  // 0 B's flits as sent, 1 acknowledgement held, 2 go-back-N run
int gf_ack;  // acknowledgement written into B's flits, in A's numbering
bit gf_ack_set;
int gf_nak_req = -1;  // go-back-N nak for B's next free message
longint gf_nak_r4;
int gf_back_left;  // naks left in this run that may move it back
int gf_ahead_left;  // naks left in this run for a later number

// FRAMING OF phy_tx BY THE MODEL
flit_t gf_tx_asm[2];
longint gf_tx_first[2];
bit gf_tx_framed[2];
bit gf_tx_low[2];
bit gf_tx_after[2];
flit_t gf_rx_asm[2];
int gf_rx_nb[2];
longint gf_last_t;  // first share cycle of A's last judged slot
int gf_last_len;  // its length in cycles
longint gf_base_r4 = -1;  // last R4 that moved A's acknowledgement point

// REWRITE OF B'S FLIT
bit gf_pend;
longint gf_pend_cyc;
flit_t gf_pend_flit;
int gf_pend_w;
int gf_pend_trainings;  // a retraining empties the channel

// rewritten messages not yet in effect at A, in R4 order
longint gf_ev_r4[$];
int gf_ev_ack[$];
int gf_ev_kind[$];
int gf_ev_low[$];  // held range: missing; nak: number
int gf_ev_high[$];

// STATISTICS, by A's width code
int gf_runs[4];
int gf_runs_met[4];
int gf_before[4];  // steps past a run freed since the previous slot's decision
int gf_before_tight[4];  // the first flit of it freed in the cycle before the decision
int gf_in[4];  // resends whose flit was freed in the slot's first share cycle
int gf_after[4];  // resends whose flit was freed within the slot's length after it
int gf_ack_pass[4];  // steps after an acknowledgement passed the go-back-N
int gf_back[4];  // naks that moved a running go-back-N back
bit [16:0] gf_phases[4];  // bit d: a message took effect d cycles before the first slot to see it
int gf_last_d;
longint gf_last_d_at;
int gf_held_sent;
int gf_acks_moved;
int gf_naks_sent;
longint gf_gbn_t[TB_SEQ_MOD];  // slot of the last go-back-N resend of the flit
int gf_resent[$];

// START
// The judge starts before the first payload flit of the session.
task gf_start();
  hd_on = 1;
  hd_trace = $test$plusargs("hd_trace");
  if ($test$plusargs("hd_all_errors")) rgl_report::max_errors = 1 << 30;
  for (int i = 0; i < 2; i++) begin
    if (model.tx_next_seq[i] != 0 || model.tx_state[i] != TXS_ACTIVE)
      finish($sformatf("slot judge started after %s's first payload flit", rgl_ref_model::inst(i)));
    hd_active[i] = 1;
    hd_next[i] = 0;
    hd_base[i] = 0;
    hd_gbn_alt[i] = -1;
    hd_rt[i] = `RGL_DEF_REPLAY_TIMER;
    for (int k = 0; k < TB_SEQ_MOD; k++) hd_freed_at[i][k] = -1;
  end
  for (int k = 0; k < TB_SEQ_MOD; k++) gf_gbn_t[k] = -1;
  gf_on = 1;
  fork
    gf_monitor();
  join_none
endtask

// PORT MONITOR
// phy_rx is taken at the rising edge. phy_tx is captured there and framed at
// the falling edge, once the model has placed the beat in its flit.
task gf_monitor();
  phy_vec_t data[2];
  bit valid[2], ready[2], live[2];
  longint c;
  forever begin
    @(posedge vif[0].clk);
    c = now;
    hd_cyc = now;
    for (int i = 0; i < 2; i++) begin
      live[i] = vif[i].rst_n === 1'b1 && hd_active[i];
      valid[i] = vif[i].phy_tx_valid === 1'b1;
      ready[i] = vif[i].phy_ready === 1'b1;
      data[i] = vif[i].phy_tx_data;
      if (live[i]) gf_rx_sample(i);
    end
    @(negedge vif[0].clk);
    for (int i = 0; i < 2; i++) if (live[i]) gf_tx_sample(i, c, valid[i], ready[i], data[i]);
    gf_rewrite(c);
  end
endtask

function void gf_rx_sample(int i);
  flit_t f;
  rgl_lp_t lp;
  int b, nc;
  if (vif[i].phy_rx_valid !== 1'b1) return;
  b = phy.rx_b[i];
  if (b != gf_rx_nb[i]) gf_rx_nb[i] = 0;
  if (b != gf_rx_nb[i]) return;
  if (b == 0) gf_rx_asm[i] = '0;
  rgl_flit_codec::beat_to_flit(gf_rx_asm[i], vif[i].phy_rx_data, phy.rx_w[i], b);
  gf_rx_nb[i] = b + 1;
  if (gf_rx_nb[i] < 16 / phy.rx_w[i]) return;
  gf_rx_nb[i] = 0;
  f = gf_rx_asm[i];
  if (!rgl_flit_codec::decode(f, nc)) return;
  lp = rgl_flit_codec::lp(f);
  if (lp.count > TB_PAY_WORDS) return;
  hd_ev_r4[i].push_back(now + 4);
  hd_ev_ack[i].push_back(lp.ack);
  hd_ev_msg[i].push_back(lp.msg);
endfunction

function void gf_tx_sample(int i, longint c, bit valid, bit ready, phy_vec_t data);
  int w, b, code, len, pos, steps, x;
  longint t, freed;
  bit run, passed;
  if (!ready) gf_tx_low[i] = 1;
  if (!valid) return;
  w = model.cur_w[i];
  b = model.cur_b[i];
  if (b == 0) begin
    gf_tx_framed[i] = 1;
    gf_tx_first[i] = c;
    gf_tx_asm[i] = '0;
    gf_tx_after[i] = ready && gf_tx_low[i];
    if (ready) gf_tx_low[i] = 0;
  end
  if (!gf_tx_framed[i]) return;
  rgl_flit_codec::beat_to_flit(gf_tx_asm[i], data, w, b);
  if (b != 16 / w - 1) return;
  if (i == 1) begin
    hd_slot(1, gf_tx_asm[1], gf_tx_first[1], gf_tx_after[1]);
    gf_tx_after[1] = 0;
    return;
  end

  // A: messages in effect first, then the slot
  t = gf_tx_first[0] - TB_SHARE_LAG;
  len = 16 / w;
  code = l0p_code_of(w);
  gf_apply(t, code);
  run = hd_gbn_run[0] && (hd_gbn_must[0] || hd_gbn_follow[0]);
  pos = hd_gbn_pos[0] > hd_base[0] ? hd_gbn_pos[0] : hd_base[0];
  passed = run && hd_gbn_pos[0] < hd_base[0] && gf_base_r4 >= t - len;
  steps = hd_gbn_steps[0];
  hd_slot(0, gf_tx_asm[0], gf_tx_first[0], gf_tx_after[0]);
  if (run && !gf_tx_after[0] && hd_gbn_steps[0] != steps) begin
    x = hd_gbn_pos[0] - 1;
    if (x > pos) begin
      freed = hd_freed_at[0][hd_ix(pos)];
      if (freed >= t - len && freed < t) gf_before[code]++;
      if (freed == t - 1) gf_before_tight[code]++;
    end
    if (passed) gf_ack_pass[code]++;
    gf_gbn_t[hd_ix(x)] = t;
    gf_resent.push_back(x);
  end
  gf_tx_after[0] = 0;
  gf_last_t = t;
  gf_last_len = len;
  gf_sweep(len, code);
  while (gf_ev_r4.size() > 0 && gf_ev_r4[0] < t) begin
    void'(gf_ev_r4.pop_front());
    void'(gf_ev_ack.pop_front());
    void'(gf_ev_kind.pop_front());
    void'(gf_ev_low.pop_front());
    void'(gf_ev_high.pop_front());
  end
endfunction

// the judge's own application of A's received messages, with the count of
// naks that move a running go-back-N back
function void gf_apply(longint t, int code);
  int old, base;
  bit run;
  bit [21:0] m;
  while (hd_ev_r4[0].size() > 0 && hd_ev_r4[0][0] < t) begin
    run = hd_gbn_run[0] && (hd_gbn_must[0] || hd_gbn_follow[0]);
    old = hd_gbn_pos[0] > hd_base[0] ? hd_gbn_pos[0] : hd_base[0];
    base = hd_base[0];
    m = hd_ev_msg[0][0];
    hd_apply_one(0, hd_ev_r4[0][0], hd_ev_ack[0][0], m);
    gf_last_d = int'(t - hd_ev_r4[0][0]);
    gf_last_d_at = t;
    if (gf_last_d <= 16) gf_phases[code][gf_last_d] = 1;
    if (hd_base[0] != base) gf_base_r4 = hd_ev_r4[0][0];
    if (run && m[`RGL_MSG_KIND] == `RGL_KIND_CTRL && m[`RGL_MSG_SUB] == `RGL_SUB_NAK &&
        m[`RGL_NAK_GBN] && hd_gbn_run[0] && hd_gbn_pos[0] < old)
      gf_back[code]++;
    void'(hd_ev_r4[0].pop_front());
    void'(hd_ev_ack[0].pop_front());
    void'(hd_ev_msg[0].pop_front());
  end
endfunction

// go-back-N resends whose flit has been freed since, by the cycle it was
function void gf_sweep(int len, int code);
  int x;
  longint sent, freed;
  for (int k = gf_resent.size() - 1; k >= 0; k--) begin
    x = gf_resent[k];
    if (hd_unacked(0, x)) continue;
    sent  = gf_gbn_t[hd_ix(x)];
    freed = hd_freed_at[0][hd_ix(x)];
    if (sent >= 0 && freed >= 0) begin
      if (freed == sent) gf_in[code]++;
      else if (freed > sent && freed <= sent + len) gf_after[code]++;
    end
    gf_gbn_t[hd_ix(x)] = -1;
    gf_resent.delete(k);
  end
endfunction

// PREDICTION
// The flit that A's first slot whose first share cycle is after r4 would
// resend, from the judge's state and the rewritten messages still on their
// way, or -1 when no go-back-N is left by then. Selective resends are left
// out, so the guess can be one flit off; it only aims the rewrites.
function int gf_predict(longint r4);
  int pos, x, ack, k, len;
  int held_low[$], held_high[$];
  longint ts;
  bit freed;
  len = gf_last_len;
  if (len == 0) return -1;
  pos = hd_gbn_run[0] ? hd_gbn_pos[0] : -1;
  ack = hd_base[0];
  k = 0;
  for (ts = gf_last_t + len; ts <= r4 + len; ts += len) begin
    while (k < gf_ev_r4.size() && gf_ev_r4[k] < ts) begin
      if (gf_ev_ack[k] > ack) ack = gf_ev_ack[k];
      if (gf_ev_kind[k] == GF_HELD) begin
        held_low.push_back(gf_ev_low[k]);
        held_high.push_back(gf_ev_high[k]);
      end
      if (gf_ev_kind[k] == GF_NAK && gf_ev_low[k] >= ack && (pos < 0 || gf_ev_low[k] < pos))
        pos = gf_ev_low[k];
      k++;
    end
    if (pos < 0) continue;
    if (pos < ack) pos = ack;
    for (x = pos; x < hd_next[0]; x++) begin
      freed = hd_freed_at[0][hd_ix(x)] >= 0;
      foreach (held_low[h]) if (x > held_low[h] && x <= held_high[h]) freed = 1;
      if (!freed) break;
    end
    if (x >= hd_next[0]) begin
      pos = -1;
      continue;
    end
    if (ts > r4) return x;
    pos = x + 1;
  end
  return -1;
endfunction

// an unacknowledged flit of A from lo to hi that no rewrite on its way
// frees, drawn at random; -1 if none
function int gf_pick_unacked(int lo, int hi);
  int cand[$];
  bit freed;
  foreach (gf_ev_r4[k]) if (gf_ev_ack[k] > lo) lo = gf_ev_ack[k];
  for (int x = lo; x <= hi && x < hd_next[0]; x++) begin
    freed = !hd_unacked(0, x);
    foreach (gf_ev_r4[k])
    if (gf_ev_kind[k] == GF_HELD && x > gf_ev_low[k] && x <= gf_ev_high[k]) freed = 1;
    if (!freed) cand.push_back(x);
  end
  if (cand.size() == 0) return -1;
  return cand[$urandom_range(0, cand.size() - 1)];
endfunction

// REWRITE HOOK, falling edge after the edge of cycle c: phy_tx of B holds
// the beat of c + 1. A flit is rewritten from the beat that carries byte 236
// (the last at every width but x1, where it is beat 14) to its last beat,
// and the channel's precoding runs on from the new beats.
function void gf_rewrite(longint c);
  flit_t f;
  rgl_lp_t lp;
  bit [47:0] v;
  bit [21:0] m;
  int first, last, real_ack, kind, low, high, p, j, draw;
  longint r4;
  bit free;

  // the rewrite planned at the last falling edge
  if (gf_pend) begin
    gf_pend = 0;
    last  = 16 / gf_pend_w - 1;
    first = `RGL_LP_BYTE / (16 * gf_pend_w);
    if (phy.ch[1].line_valid[phy.ch[1].flit_slot[last]] &&
        phy.ch[1].line_cycle[phy.ch[1].flit_slot[last]] == gf_pend_cyc &&
        phy.ch[1].line_cycle[phy.ch[1].flit_slot[first]] == gf_pend_cyc - (last - first)) begin
      phy.ch[1].tx_prev = phy.ch[1].flit_prev[first];
      for (int b = first; b <= last; b++)
      phy.ch[1].line[phy.ch[1].flit_slot[b]] =
          phy.ch[1].encode(rgl_flit_codec::flit_to_beat(gf_pend_flit, gf_pend_w, b));
    end else if (phy.trainings == gf_pend_trainings && phy.ready)
      rgl_report::error($sformatf(
                        "test sequencing: B's flit of cycle %0d left the channel before its rewrite",
                        gf_pend_cyc
                        ));
  end

  if (!gf_on || gf_mode == 0) return;
  if (vif[1].rst_n !== 1'b1 || vif[1].phy_tx_valid !== 1'b1 || !phy.ready) return;
  if (!peek_tx_flit(1, f)) return;
  lp = rgl_flit_codec::lp(f);
  if (lp.count > TB_PAY_WORDS) return;
  r4 = c + 1 + phy.ch[1].delay + 4;
  real_ack = hd_base[0] + hd_ix(int'(lp.ack) - hd_base[0]);
  if (!gf_ack_set) begin
    gf_ack = real_ack;
    gf_ack_set = 1;
  end
  free = lp.msg[`RGL_MSG_KIND] == `RGL_KIND_CREDIT ||
      lp.msg[`RGL_MSG_KIND] == `RGL_KIND_CTRL && lp.msg[`RGL_MSG_SUB] == `RGL_SUB_NONE;
  kind = GF_NONE;

  // CHOICE
  if (free && gf_nak_req >= 0) begin
    kind = GF_NAK;
    low = gf_nak_req;
    gf_nak_req = -1;
    gf_nak_r4 = r4;
    gf_mode = 2;
  end else if (gf_mode == 2) begin
    p = gf_predict(r4);
    draw = $urandom_range(0, 99);
    j = $urandom_range(0, 7);
    j = j < 2 ? j - 2 : (j < 5 ? 0 : j - 4);  // -2 to 3, mostly 0
    if (p >= 0 && draw < 10) begin
      // acknowledgement up to near the flit the go-back-N reaches
      if (p + j > gf_ack && p + j <= real_ack) begin
        gf_ack = p + j;
        gf_acks_moved++;
      end
    end else if (p >= 0 && free && draw < 45) begin
      // held range freeing a run from near that flit
      low = p + j - 1;
      if (low < gf_ack) low = gf_ack;
      case ($urandom_range(0, 9))
        0, 1, 2, 3, 4, 5: high = low + $urandom_range(1, 3);
        6, 7, 8: high = low + $urandom_range(4, 12);
        default: high = hd_next[0] - 1;
      endcase
      // B has every flit before its own acknowledgement, and the flits after
      // it may still be on their way
      if (high > real_ack - 1) high = real_ack - 1;
      if (high > low && low >= hd_base[0]) kind = GF_HELD;
    end else if (p >= 0 && free && draw < 57 && gf_back_left > 0) begin
      // a nak for an earlier flit moves the go-back-N back
      low = gf_pick_unacked(gf_ack, p - 3);
      if (low >= 0) begin
        kind = GF_NAK;
        gf_back_left--;
      end
    end else if (p >= 0 && free && draw < 60 && gf_ahead_left > 0) begin
      low = gf_pick_unacked(p + 3, hd_next[0] - 1);
      if (low >= 0) begin
        kind = GF_NAK;
        gf_ahead_left--;
      end
    end
  end

  // LINK PAYLOAD
  v = f[8*`RGL_LP_BYTE+:48];
  v[`RGL_LP_ACK] = 10'(gf_ack);
  if (kind == GF_HELD) begin
    m = '0;
    m[`RGL_MSG_KIND] = `RGL_KIND_HELD;
    m[`RGL_HELD_MISSING] = 10'(low);
    m[`RGL_HELD_HIGH] = 10'(high);
    v[`RGL_LP_MSG] = m;
    gf_held_sent++;
  end else if (kind == GF_NAK) begin
    m = '0;
    m[`RGL_MSG_KIND] = `RGL_KIND_CTRL;
    m[`RGL_MSG_SUB] = `RGL_SUB_NAK;
    m[`RGL_NAK_GBN] = 1'b1;
    m[`RGL_NAK_SEQ] = 10'(low);
    v[`RGL_LP_MSG] = m;
    gf_naks_sent++;
    if (hd_trace)
      rgl_report::info($sformatf("rewrite hook: B's flit of cycle %0d carries a go-back-N nak for %0d",
                                 c + 1, hd_ix(low)));
  end
  gf_ev_r4.push_back(r4);
  gf_ev_ack.push_back(gf_ack);
  gf_ev_kind.push_back(kind);
  gf_ev_low.push_back(low);
  gf_ev_high.push_back(high);
  if (v == f[8*`RGL_LP_BYTE+:48]) return;
  f[8*`RGL_LP_BYTE+:48] = v;
  gf_pend_flit = rgl_flit_codec::protect(f);
  gf_pend_w = model.tx_w[1];
  gf_pend_cyc = c + 1;
  gf_pend_trainings = phy.trainings;
  gf_pend = 1;
endfunction

// ONE GO-BACK-N RUN
// A's flits pile up behind the held acknowledgement, then a go-back-N nak
// starts a run from one of the oldest, and the rewrites free flits around
// its slots until it ends.
task gf_run(string what, bit retrain);
  int code, met, target;
  longint deadline;
  code = l0p_code_of(model.tx_w[0]);
  target = TB_SMALL ? 48 : 160;
  gf_ack_set = 0;
  gf_mode = 1;
  deadline = now + 3000 * (16 / model.tx_w[0]);
  while (!gf_ack_set || hd_next[0] - hd_base[0] < target) begin
    if (now > deadline) begin
      rgl_report::error($sformatf(
                        "%s: case not reached, %0d flits of A unacknowledged, %0d wanted",
                        what,
                        hd_next[0] - hd_base[0],
                        target
                        ));
      gf_mode = 0;
      return;
    end
    wait_cycles(1);
  end
  met = hd_met[0];
  gf_back_left = 2;
  gf_ahead_left = 1;
  gf_nak_req = hd_base[0] + $urandom_range(0, 3);
  rgl_report::info($sformatf(
                   "%s: go-back-N nak for %0d with %0d flits of A unacknowledged, at x%0d, B's messages in effect %0d cycles before a slot of A",
                   what,
                   hd_ix(
                       gf_nak_req
                   ),
                   hd_next[0] - hd_base[0],
                   model.tx_w[0],
                   gf_last_d
                   ));
  deadline = now + 2000;
  while (gf_mode != 2) begin
    if (now > deadline) finish($sformatf("%s: no free message in B's flits for the nak", what));
    wait_cycles(1);
  end
  deadline = now + 2000;
  while (!hd_gbn_run[0]) begin
    if (now > deadline) finish($sformatf("%s: the go-back-N nak started no run of A", what));
    wait_cycles(1);
  end
  if (retrain) begin
    wait_cycles(20 * gf_last_len);
    rgl_report::info($sformatf("%s: phy_ready falls during the go-back-N", what));
    phy.retrain_now();
    gf_ev_r4.delete();
    gf_ev_ack.delete();
    gf_ev_kind.delete();
    gf_ev_low.delete();
    gf_ev_high.delete();
    wait_cycles(phy.train_cycles + 16);
  end
  deadline = now + 4000 * (16 / model.tx_w[0]);
  while (hd_gbn_run[0] || gf_nak_req >= 0) begin
    if (now > deadline) begin
      rgl_report::error($sformatf("%s: the go-back-N of A did not end", what));
      break;
    end
    wait_cycles(1);
  end
  gf_mode = 0;
  gf_runs[code]++;
  if (hd_met[0] > met) gf_runs_met[code]++;
  wait_cycles(2 * phy.ch[1].delay + 40 * (16 / model.tx_w[0]));
endtask

// SMALL BUILD
// A retraining brings both ends back to x4 with new channel delays, and an
// L0p change then takes them to the width wanted. A message of B takes
// effect d cycles before the first slot of A that sees it: d = 1 is the
// cycle before that slot's decision, and d = the slot length is the first
// share cycle of the slot before. At x4 d follows the delay from B to A
// alone. At x2 and x1 it keeps its value modulo 4, and the rest follows the
// switch flits of the change. These were seen to move with the delay from
// A to B only when the ends take turns to request the change, so a miss is
// mended by going round again with the other end requesting and, every
// second time, a longer delay from A to B.
task gf_reach(ref int delay, input int code, input int d, input string what);
  int seen, d4, extra;
  d4 = (d - 1) % 4 + 1;
  extra = 0;
  for (int k = 0; k < 20; k++) begin
    phy.ch[0].next_delay = delay + extra;
    phy.ch[1].next_delay = delay;
    rgl_report::info($sformatf(
                     "%s: phy_ready falls; the channel delays become %0d cycles from A and %0d from B",
                     what,
                     delay + extra,
                     delay
                     ));
    phy.retrain_now();
    wait_cycles(phy.train_cycles + 300);
    seen = now - gf_last_d_at > 16 || model.tx_w[0] != TB_LANES ? -1 : gf_last_d;
    if (seen != d4) begin
      if (seen > 0) delay += (seen - d4 + 4) % 4;
      else delay++;
      if (delay > 70) delay -= 8;
      continue;
    end
    if (code != 0) begin
      l0p_change(k % 2, code, what);
      wait_cycles(20 * tb_beats_of(code));
      seen = now - gf_last_d_at > 64 || model.tx_w[0] != tb_lanes_of(code) ? -1 : gf_last_d;
    end
    rgl_report::info($sformatf(
                     "%s: B's messages take effect %0d cycles before the first slot of A to see them at x%0d, %0d wanted",
                     what,
                     seen,
                     model.tx_w[0],
                     d
                     ));
    if (seen == d) return;
    if (k % 2) extra += 2;
    if (delay + extra > 100) extra -= 16;
  end
  rgl_report::error($sformatf(
                    "%s: case not reached, B's messages never took effect %0d cycles before a slot of A at x%0d",
                    what,
                    d,
                    tb_lanes_of(
                        code
                    )
                    ));
endtask

task test_gbn_freed_dense();
  int delay, rounds, runs, met, back;
  delay = ld_plusarg_int("delay", $urandom_range(12, 40));
  rounds = TB_SMALL ? 6 : ld_plusarg_int("rounds", 10);
  err_bring_up(delay, 3101);
  // A retraining started by the test can fall after the PHY model has taken
  // the beat of the same cycle, which then outlives the emptied channel. It
  // must still arrive while phy_ready is low, so training outlasts the delay.
  phy.train_cycles = 110;
  gf_start();
  hd_set_timer(0, 0);
  err_saturate(8, 256);
  wait_cycles(200);
  for (int r = 0; r < rounds; r++) begin
    if (!TB_SMALL) gf_run($sformatf("run %0d", r), r == rounds / 2);
    else begin
      int code;
      code = r / 2;
      gf_reach(delay, code, r % 2 ? tb_beats_of(code) : 1, $sformatf("round %0d", r));
      for (int k = 0; k < 2; k++)
      gf_run($sformatf("round %0d x%0d run %0d", r, model.tx_w[0], k), r == 0 && k == 1);
    end
  end
  if (TB_SMALL) l0p_change(0, 0, "back to x4");
  gf_mode = 0;
  err_finish_traffic(100, max_cycles);
  err_end_checks(0);
  hd_report();
  runs = 0;
  met = 0;
  back = 0;
  for (int c = 0; c < 4; c++) begin
    string phases;
    runs += gf_runs[c];
    met += gf_runs_met[c];
    back += gf_back[c];
    phases = "";
    for (int d = 1; d <= 16; d++) if (gf_phases[c][d]) phases = {phases, $sformatf(" %0d", d)};
    if (gf_runs[c] > 0)
      $display(
          "RESULT go-back-N at x%0d: %0d runs, %0d met a freed run; %0d steps past a run freed since the slot before (%0d of them in the cycle before the decision), %0d resends freed in the decision cycle, %0d freed within a slot after it, %0d steps after an acknowledgement passed, %0d naks moved a run back; messages in effect this many cycles before a slot:%s",
          TB_LANES >> c, gf_runs[c], gf_runs_met[c], gf_before[c], gf_before_tight[c], gf_in[c],
          gf_after[c], gf_ack_pass[c], gf_back[c], phases);
  end
  $display("RESULT rewrites of B's flits: %0d held ranges, %0d go-back-N naks, %0d acknowledgement steps",
           gf_held_sent, gf_naks_sent, gf_acks_moved);

  // FLOORS
  // Every run gets ranges aimed at its next slots, so all but one must meet
  // a freed run. Both edges of the decision must be met at every width, and
  // naks must move runs back.
  if (met < runs - 1)
    rgl_report::error($sformatf(
                      "case not reached: %0d of %0d go-back-N runs met a freed run, expected at least %0d",
                      met,
                      runs,
                      runs - 1
                      ));
  for (int c = 0; c <= (TB_SMALL ? 2 : 0); c++)
  if (gf_before_tight[c] < (TB_SMALL ? 1 : rounds) || gf_in[c] < (TB_SMALL ? 1 : rounds))
    rgl_report::error($sformatf(
                      "case not reached at x%0d: %0d steps past a flit freed in the cycle before the decision and %0d resends of a flit freed in the decision cycle, expected at least %0d each",
                      TB_LANES >> c,
                      gf_before_tight[c],
                      gf_in[c],
                      TB_SMALL ? 1 : rounds
                      ));
  if (back < rounds)
    rgl_report::error($sformatf(
                      "case not reached: %0d naks moved a running go-back-N back, expected at least %0d",
                      back,
                      rounds
                      ));
endtask
