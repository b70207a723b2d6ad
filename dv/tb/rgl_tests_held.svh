// HELD-RANGE, GO-BACK-N AND IGNORED-NAK TESTS
// Included in class rgl_tests. The slot judge follows the replay state of
// each transmitter from the flits on the PHY ports alone, as the interface
// specification gives it (Replay and sequencing, Transmitter; Where requests
// meet; Timers), and judges every flit slot on phy_tx:
// * a message received in a good flit takes effect in R4 = R0 + 4, and a
//   slot sees every message whose R4 is before its first share cycle, the
//   acknowledgement of a flit first, then its held range, then its nak;
// * a resend must be one that something asked for: a queued selective
//   request (nak, or held range naming the oldest unacknowledged flit), the
//   next step of a running go-back-N, or the replay timer;
// * a running go-back-N resends every still unacknowledged flit in order,
//   passing freed ones without spending slots, so no slot carries new data
//   or a NOP while it has a flit left;
// * a queued selective request is served by one of the first 16 slots after
//   its R4 unless the flit is freed first.
// The judge knows the replay timer's start only as a lower bound (Timers),
// so it allows a go-back-N from the oldest unacknowledged flit once that
// bound has passed and never requires one. Two cases the specification
// leaves open are allowed both ways: a selective resend of the flit that a
// go-back-N is about to send may or may not count as its step, and a nak for
// a flit already queued may or may not queue a second resend. A selective
// request is required only while fewer than HD_STRICT_ROOM others are
// queued, because the block's queue may still hold entries that an acknowledgement
// made stale.

localparam int HD_BPF = 16 / TB_LANES;  // beats per flit at full width
localparam int HD_BOUND = 16;  // resend bound, in slots
localparam int HD_STRICT_ROOM = 8;

bit hd_on;
bit hd_trace;
longint hd_cyc;  // cycle of the last rising edge
bit hd_active[2];  // judging the transmitter of the instance

// TRANSMITTER STATE, by sending instance. Numbers count from the session's
// first flit without wrap; arrays are indexed modulo 1024.
int hd_next[2];  // next new number
int hd_base[2];  // cumulative acknowledgement point
longint hd_freed_at[2][TB_SEQ_MOD];  // R4 that freed the flit, -1 while unacknowledged
bit hd_sel_read[2][TB_SEQ_MOD];  // read for a selective resend since it was sent
int hd_side[2][2];  // the last two numbers read for a selective resend
int hd_resends[2][TB_SEQ_MOD];  // resends since it was sent
bit hd_gbn_run[2];
bit hd_gbn_must[2];  // the go-back-N is certain, not only allowed by the timer
bit hd_gbn_follow[2];  // after an error, followed without being required
int hd_gbn_pos[2];  // first number it may resend next
int hd_gbn_alt[2];  // or from here, after an ambiguous step; -1 if none
string hd_gbn_why[2];
int hd_q_num[2][$];  // selective queue
longint hd_q_r4[2][$];
int hd_q_slots[2][$];
bit hd_q_strict[2][$];
string hd_q_why[2][$];
int hd_rt[2];  // REPLAY_TIMER
bit hd_tmr_run[2];
longint hd_tmr_start[2];  // earliest start of the running count

// received link payloads not yet applied, by the instance they are for
longint hd_ev_r4[2][$];
bit [9:0] hd_ev_ack[2][$];
bit [21:0] hd_ev_msg[2][$];

// FRAMING OF phy_tx AND phy_rx
int hd_tx_b[2];
bit hd_tx_skip[2];
longint hd_tx_first[2];
bit hd_tx_low[2];  // phy_ready was low since the last flit started
bit hd_tx_after[2];  // the flit being assembled is the first after a fall of phy_ready
flit_t hd_tx_asm[2];
flit_t hd_rx_asm[2];
int hd_rx_nb[2];

// STATISTICS, by sending instance
int hd_slots[2];
int hd_gbn_steps[2];
int hd_jumps[2];  // go-back-N steps that passed a freed run
int hd_met[2];  // go-back-N runs that met a freed run before an unacknowledged flit
bit hd_met_run[2];
int hd_sel_resends[2];
int hd_timer_gbn[2];
int hd_retrain_gbn[2];
int hd_nak_gbn[2];
int hd_nak_ignored[2];  // naks naming a number that was not unacknowledged
int hd_held_queued[2];
int hd_ack_held[2];  // flits whose acknowledgement progressed and whose held range then queued
longint hd_ack_held_r4[2];
int hd_ack_held_num[2];
int hd_bound_served[2];  // required requests served within the bound
int hd_first_slot_max[2];  // latest slot, counted from R4, that served one

// LOSS AND REWRITE HOOK
// Loss: copies of A's flit hd_ls_num are made uncorrectable in the channel,
// until phy_ready falls (mode 1) or while the replay timer of A cannot have
// expired (mode 2). Rewrite, on B's flits: mode 1 corrupts every flit that
// carries acknowledgement hd_hk_num or its nak before the first held range
// that names it, lets that one through, then corrupts later held ranges and
// naks of it; mode 2 waits for a held range that names hd_hk_num as missing
// and frees hd_hk_num + 2, and gives B's next flit with a free message a
// selective nak of hd_hk_num + 2 (CRC and parity recomputed).
int hd_ls_mode;
int hd_ls_num;
int hd_ls_lost;
int hd_hk_mode;
int hd_hk_num;
int hd_hk_phase;
int hd_hk_corrupt;
bit hd_rw_pend;
longint hd_rw_cyc;
phy_vec_t hd_rw_data;
bit [1:0] hd_rw_state[TB_LANES];
int hd_rw_done;

function int hd_ix(int x);
  return ((x % TB_SEQ_MOD) + TB_SEQ_MOD) % TB_SEQ_MOD;
endfunction

function string hd_who(int i);
  return $sformatf("phy_tx of %s", rgl_ref_model::inst(i));
endfunction

// number of a flit already sent, from its 10-bit sequence number
function int hd_unwrap(int i, bit [9:0] s);
  return hd_next[i] - 1 - hd_ix(hd_next[i] - 1 - int'(s));
endfunction

function bit hd_unacked(int i, int x);
  return x >= hd_base[i] && x < hd_next[i] && hd_freed_at[i][hd_ix(x)] < 0;
endfunction

function int hd_first_unacked(int i, int from);
  for (int x = (from > hd_base[i] ? from : hd_base[i]); x < hd_next[i]; x++)
  if (hd_freed_at[i][hd_ix(x)] < 0) return x;
  return -1;
endfunction

function int hd_q_find(int i, int x);
  for (int k = 0; k < hd_q_num[i].size(); k++) if (hd_q_num[i][k] == x) return k;
  return -1;
endfunction

function void hd_q_add(int i, int x, longint r4, bit strict, string why);
  strict = strict && hd_q_find(i, x) < 0 && hd_q_num[i].size() < HD_STRICT_ROOM;
  hd_q_num[i].push_back(x);
  hd_q_r4[i].push_back(r4);
  hd_q_slots[i].push_back(0);
  hd_q_strict[i].push_back(strict);
  hd_q_why[i].push_back(why);
  if (hd_trace)
    rgl_report::info($sformatf(
                     "%s: %s queues a resend of %0d in R4 %0d (%s)",
                     hd_who(
                         i
                     ),
                     why,
                     hd_ix(
                         x
                     ),
                     r4,
                     strict ? "required" : "allowed"
                     ));
endfunction

function void hd_q_delete(int i, int k);
  hd_q_num[i].delete(k);
  hd_q_r4[i].delete(k);
  hd_q_slots[i].delete(k);
  hd_q_strict[i].delete(k);
  hd_q_why[i].delete(k);
endfunction

function void hd_free(int i, int x, longint r4);
  if (hd_freed_at[i][hd_ix(x)] < 0) hd_freed_at[i][hd_ix(x)] = r4;
endfunction

// the timer may have expired before slot t
function bit hd_timer_due(int i, longint t);
  return hd_rt[i] > 0 && hd_tmr_run[i] && t > hd_tmr_start[i] + hd_rt[i];
endfunction

// one received link payload for the transmitter of i, in effect in r4
function void hd_apply_one(int i, longint r4, bit [9:0] ack, bit [21:0] msg);
  int span, d, dm, dh, x, m, oldest;
  bit progress;
  // ACKNOWLEDGEMENT
  span = hd_next[i] - hd_base[i];
  d = hd_ix(int'(ack) - hd_base[i]);
  progress = 0;
  if (d <= span && d > 0) begin
    for (x = hd_base[i]; x < hd_base[i] + d; x++) hd_free(i, x, r4);
    hd_base[i] += d;
    progress = 1;
    hd_tmr_run[i] = hd_first_unacked(i, hd_base[i]) >= 0;
    hd_tmr_start[i] = r4;
  end
  span = hd_next[i] - hd_base[i];
  // HELD RANGE, after the acknowledgement
  if (msg[`RGL_MSG_KIND] == `RGL_KIND_HELD) begin
    dm = hd_ix(int'(msg[`RGL_HELD_MISSING]) - hd_base[i]);
    dh = hd_ix(int'(msg[`RGL_HELD_HIGH]) - hd_base[i]);
    if (dm < span && dh < span && dh > dm) begin
      m = hd_base[i] + dm;
      for (x = m + 1; x <= hd_base[i] + dh; x++) hd_free(i, x, r4);
      oldest = hd_first_unacked(i, hd_base[i]);
      // The last two flits read for a selective resend are in the side
      // store. An older one may be there too, so its resend is allowed.
      if (m == oldest && hd_q_find(i, m) < 0 && m != hd_side[i][0] && m != hd_side[i][1]) begin
        hd_held_queued[i]++;
        hd_q_add(i, m, r4, !hd_sel_read[i][hd_ix(m)], "held range");
        if (progress && !hd_sel_read[i][hd_ix(m)]) begin
          hd_ack_held[i]++;
          hd_ack_held_r4[i]  = r4;
          hd_ack_held_num[i] = m;
        end
      end
    end
  end
  // NAK
  if (msg[`RGL_MSG_KIND] == `RGL_KIND_CTRL && msg[`RGL_MSG_SUB] == `RGL_SUB_NAK) begin
    x = hd_base[i] + hd_ix(int'(msg[`RGL_NAK_SEQ]) - hd_base[i]);
    if (!hd_unacked(i, x)) begin
      hd_nak_ignored[i]++;
      if (hd_trace)
        rgl_report::info($sformatf(
                         "%s: %s nak of %0d in R4 %0d names no unacknowledged flit",
                         hd_who(
                             i
                         ),
                         msg[`RGL_NAK_GBN] ? "go-back-N" : "selective",
                         msg[`RGL_NAK_SEQ],
                         r4
                         ));
    end else if (msg[`RGL_NAK_GBN]) begin
      hd_nak_gbn[i]++;
      if (hd_gbn_run[i] && (hd_gbn_must[i] || hd_gbn_follow[i])) begin
        // the older of the running position and the named number
        if (x <= hd_gbn_pos[i]) begin
          hd_gbn_pos[i] = x;
          hd_gbn_alt[i] = -1;
        end else if (hd_gbn_alt[i] >= 0 && x < hd_gbn_alt[i]) hd_gbn_alt[i] = x;
      end else begin
        hd_gbn_run[i] = 1;
        hd_gbn_pos[i] = x;
        hd_gbn_alt[i] = -1;
      end
      hd_gbn_must[i] = 1;
      hd_gbn_follow[i] = 0;
      hd_gbn_why[i]  = $sformatf("go-back-N nak of %0d in R4 %0d", hd_ix(x), r4);
    end else hd_q_add(i, x, r4, 1, "selective nak");
  end
  // a queued resend whose flit is freed is skipped
  for (int k = hd_q_num[i].size() - 1; k >= 0; k--)
  if (!hd_unacked(i, hd_q_num[i][k])) hd_q_delete(i, k);
endfunction

// every message in effect before cycle t
function void hd_apply(int i, longint t);
  while (hd_ev_r4[i].size() > 0 && hd_ev_r4[i][0] < t) begin
    hd_apply_one(i, hd_ev_r4[i][0], hd_ev_ack[i][0], hd_ev_msg[i][0]);
    void'(hd_ev_r4[i].pop_front());
    void'(hd_ev_ack[i].pop_front());
    void'(hd_ev_msg[i].pop_front());
  end
endfunction

// a slot with first share cycle t that resends nothing
function void hd_no_resend(int i, longint t, string seen);
  int g, ga;
  if (!hd_gbn_run[i]) return;
  g  = hd_first_unacked(i, hd_gbn_pos[i]);
  ga = hd_gbn_alt[i] >= 0 ? hd_first_unacked(i, hd_gbn_alt[i]) : g;
  if (g >= 0 && ga >= 0 && hd_gbn_must[i])
    rgl_report::error($sformatf(
                      "%s: slot with first share cycle %0d: expected the go-back-N resend of %0d%s (%s; oldest unacknowledged %0d, next new %0d), seen %s",
                      hd_who(
                          i
                      ),
                      t,
                      hd_ix(
                          g
                      ),
                      ga != g ? $sformatf(" or %0d", hd_ix(ga)) : "",
                      hd_gbn_why[i],
                      hd_ix(
                          hd_first_unacked(i, hd_base[i])
                      ),
                      hd_ix(
                          hd_next[i]
                      ),
                      seen
                      ));
  // After an error the judge follows the block's go-back-N without
  // requiring it, so that one fault is reported once.
  if (g < 0 || ga < 0) begin
    hd_gbn_run[i] = 0;
    hd_gbn_follow[i] = 0;
  end else if (hd_gbn_must[i]) begin
    hd_gbn_must[i]   = 0;
    hd_gbn_follow[i] = 1;
  end else if (!hd_gbn_follow[i]) hd_gbn_run[i] = 0;
endfunction

// a slot with first share cycle t that resends number x
function void hd_resend(int i, longint t, int x);
  int k, g, ga, from, oldest;
  string exp;
  if (!hd_unacked(i, x)) begin
    rgl_report::error($sformatf(
                      "%s: slot with first share cycle %0d: expected no resend of %0d, acknowledged %s, seen its resend",
                      hd_who(
                          i
                      ),
                      t,
                      hd_ix(
                          x
                      ),
                      x >= hd_base[i] ? $sformatf(
                          "in cycle %0d", hd_freed_at[i][hd_ix(x)]
                      ) : $sformatf(
                          "below the acknowledgement point %0d", hd_ix(hd_base[i])
                      )
                      ));
    return;
  end
  hd_resends[i][hd_ix(x)]++;
  g  = hd_gbn_run[i] ? hd_first_unacked(i, hd_gbn_pos[i]) : -1;
  ga = hd_gbn_run[i] && hd_gbn_alt[i] >= 0 ? hd_first_unacked(i, hd_gbn_alt[i]) : -1;
  oldest = hd_first_unacked(i, hd_base[i]);
  // a required selective request first, then the go-back-N, the timer and
  // an allowed selective request
  k = hd_q_find(i, x);
  if (k >= 0 && !hd_q_strict[i][k] && (g == x || ga == x || x == oldest && hd_timer_due(i, t)))
    k = -1;
  if (k >= 0) begin
    // SELECTIVE RESEND
    if (hd_q_strict[i][k]) begin
      hd_bound_served[i]++;
      if (hd_q_slots[i][k] + 1 > hd_first_slot_max[i]) hd_first_slot_max[i] = hd_q_slots[i][k] + 1;
    end
    hd_q_delete(i, k);
    hd_sel_resends[i]++;
    hd_sel_read[i][hd_ix(x)] = 1;
    if (hd_side[i][0] != x) begin
      hd_side[i][1] = hd_side[i][0];
      hd_side[i][0] = x;
    end
    // the go-back-N may send this flit again or pass on
    if (g == x) hd_gbn_alt[i] = x + 1;
    else if (!hd_gbn_run[i] && x == oldest && hd_timer_due(i, t)) begin
      hd_gbn_run[i]  = 1;
      hd_gbn_must[i] = 0;
      hd_gbn_pos[i]  = x;
      hd_gbn_alt[i]  = x + 1;
      hd_gbn_why[i]  = "replay timer";
    end
    return;
  end
  if (g == x || ga == x) begin
    // GO-BACK-N STEP
    from = g == x ? hd_gbn_pos[i] : hd_gbn_alt[i];
    if (from < hd_base[i]) from = hd_base[i];
    if (x > from) begin
      hd_jumps[i]++;
      rgl_report::info($sformatf(
                       "%s: go-back-N passes freed flits %0d to %0d and resends %0d in the slot with first share cycle %0d",
                       hd_who(
                           i
                       ),
                       hd_ix(
                           from
                       ),
                       hd_ix(
                           x - 1
                       ),
                       hd_ix(
                           x
                       ),
                       t
                       ));
    end
    if (!hd_gbn_must[i] && !hd_gbn_follow[i]) hd_timer_gbn[i]++;
    hd_gbn_must[i] = !hd_gbn_follow[i];
    hd_gbn_pos[i]  = x + 1;
    hd_gbn_alt[i]  = -1;
    hd_gbn_steps[i]++;
    return;
  end
  if (x == oldest && hd_timer_due(i, t)) begin
    // REPLAY TIMER: go-back-N from the oldest unacknowledged flit
    hd_timer_gbn[i]++;
    hd_gbn_steps[i]++;
    hd_gbn_run[i] = 1;
    hd_gbn_must[i] = 1;
    hd_gbn_follow[i] = 0;
    hd_gbn_pos[i] = x + 1;
    hd_gbn_alt[i] = -1;
    hd_gbn_why[i] = $sformatf("replay timer, started no earlier than cycle %0d", hd_tmr_start[i]);
    hd_tmr_start[i] += hd_rt[i];
    return;
  end
  k = hd_q_find(i, x);
  if (k >= 0) begin
    // ALLOWED SELECTIVE RESEND
    hd_q_delete(i, k);
    hd_sel_resends[i]++;
    hd_sel_read[i][hd_ix(x)] = 1;
    if (hd_side[i][0] != x) begin
      hd_side[i][1] = hd_side[i][0];
      hd_side[i][0] = x;
    end
    return;
  end
  if (g >= 0) exp = $sformatf("the go-back-N resend of %0d (%s)", hd_ix(g), hd_gbn_why[i]);
  else if (hd_q_num[i].size() > 0) exp = $sformatf("a queued resend (first %0d)", hd_ix(hd_q_num[i][0]));
  else
    exp = $sformatf(
        "no resend (no go-back-N runs, no resend is queued, the replay timer can expire from cycle %0d)",
        hd_tmr_run[i] && hd_rt[i] > 0 ? hd_tmr_start[i] + hd_rt[i] : -1
    );
  rgl_report::error($sformatf(
                    "%s: slot with first share cycle %0d: expected %s, seen a resend of %0d, which nothing asked for (oldest unacknowledged %0d, next new %0d)",
                    hd_who(
                        i
                    ),
                    t,
                    exp,
                    hd_ix(
                        x
                    ),
                    hd_ix(
                        oldest
                    ),
                    hd_ix(
                        hd_next[i]
                    )
                    ));
  if (hd_gbn_run[i]) begin
    hd_gbn_must[i]   = 0;
    hd_gbn_follow[i] = 1;
  end
endfunction

// a whole flit of instance i on phy_tx, first beat in cycle first
function void hd_slot(int i, flit_t f, longint first, bit after_low);
  rgl_lp_t lp;
  longint t;
  int x;
  string seen;
  t  = first - TB_SHARE_LAG;
  lp = rgl_flit_codec::lp(f);
  hd_apply(i, t);
  if (lp.count == `RGL_COUNT_INIT) begin
    rgl_report::error($sformatf(
                      "%s: init flit in the slot with first share cycle %0d; the link was to stay active, and the slot judge stops",
                      hd_who(
                          i
                      ),
                      t
                      ));
    hd_active[i] = 0;
    return;
  end
  if (lp.count > TB_PAY_WORDS) return;
  hd_slots[i]++;
  // retraining: the transmitter resumes with a go-back-N from the oldest
  // unacknowledged flit
  if (after_low && hd_first_unacked(i, hd_base[i]) >= 0) begin
    hd_retrain_gbn[i]++;
    hd_gbn_run[i]  = 1;
    hd_gbn_must[i] = 1;
    hd_gbn_follow[i] = 0;
    hd_gbn_pos[i]  = hd_base[i];
    hd_gbn_alt[i]  = -1;
    hd_gbn_why[i]  = $sformatf("retraining, first slot after phy_ready rose in %0d", t);
  end
  if (hd_gbn_run[i] && hd_gbn_must[i] && !hd_met_run[i]) begin
    x = hd_first_unacked(i, hd_gbn_pos[i]);
    if (x > (hd_gbn_pos[i] > hd_base[i] ? hd_gbn_pos[i] : hd_base[i])) begin
      hd_met[i]++;
      hd_met_run[i] = 1;
    end
  end
  if (!hd_gbn_run[i]) hd_met_run[i] = 0;
  if (lp.count == 0) begin
    seen = "a NOP";
    hd_no_resend(i, t, seen);
  end else if (lp.seq == hd_ix(hd_next[i])) begin
    seen = $sformatf("new flit %0d", lp.seq);
    hd_no_resend(i, t, seen);
    if (hd_first_unacked(i, hd_base[i]) < 0) begin
      hd_tmr_run[i]   = 1;
      hd_tmr_start[i] = t;
    end
    hd_freed_at[i][lp.seq] = -1;
    hd_sel_read[i][lp.seq] = 0;
    hd_resends[i][lp.seq] = 0;
    hd_next[i]++;
  end else begin
    x = hd_unwrap(i, lp.seq);
    seen = $sformatf("resend of %0d", lp.seq);
    hd_resend(i, t, x);
  end
  if (hd_trace && (hd_gbn_run[i] || lp.count != 0 && lp.seq != hd_ix(hd_next[i] - 1) ||
                   hd_q_num[i].size() > 0))
    rgl_report::info($sformatf(
                     "%s: slot %0d: %s; oldest unacknowledged %0d, next %0d, go-back-N %s, %0d queued",
                     hd_who(
                         i
                     ),
                     t,
                     seen,
                     hd_ix(
                         hd_first_unacked(i, hd_base[i])
                     ),
                     hd_ix(
                         hd_next[i]
                     ),
                     hd_gbn_run[i] ? $sformatf("at %0d", hd_ix(hd_gbn_pos[i])) : "idle",
                     hd_q_num[i].size()
                     ));
  // RESEND BOUND
  for (int k = 0; k < hd_q_num[i].size(); k++) begin
    hd_q_slots[i][k]++;
    if (hd_q_strict[i][k] && hd_q_slots[i][k] >= HD_BOUND) begin
      rgl_report::error($sformatf(
                        "%s: slot with first share cycle %0d, the %0dth after R4 %0d of the %s for %0d: expected the resend of %0d by this slot, seen none",
                        hd_who(
                            i
                        ),
                        t,
                        HD_BOUND,
                        hd_q_r4[i][k],
                        hd_q_why[i][k],
                        hd_ix(
                            hd_q_num[i][k]
                        ),
                        hd_ix(
                            hd_q_num[i][k]
                        )
                        ));
      hd_q_strict[i][k] = 0;
    end
  end
endfunction

// PORT MONITOR, rising edge
function void hd_sample(int i);
  flit_t f;
  rgl_lp_t lp;
  int b, nc;
  // receive: a good non-init flit's link payload is for the transmitter of i
  if (vif[i].phy_rx_valid === 1'b1) begin
    b = phy.rx_b[i];
    if (b != hd_rx_nb[i]) hd_rx_nb[i] = 0;
    if (b == hd_rx_nb[i]) begin
      if (b == 0) hd_rx_asm[i] = '0;
      rgl_flit_codec::beat_to_flit(hd_rx_asm[i], vif[i].phy_rx_data, phy.rx_w[i], b);
      hd_rx_nb[i] = b + 1;
      if (hd_rx_nb[i] == 16 / phy.rx_w[i]) begin
        hd_rx_nb[i] = 0;
        f = hd_rx_asm[i];
        if (rgl_flit_codec::decode(f, nc)) begin
          lp = rgl_flit_codec::lp(f);
          if (lp.count <= TB_PAY_WORDS) begin
            hd_ev_r4[i].push_back(now + 4);
            hd_ev_ack[i].push_back(lp.ack);
            hd_ev_msg[i].push_back(lp.msg);
          end
        end
      end
    end
  end
  // transmit
  if (vif[i].phy_ready !== 1'b1) hd_tx_low[i] = 1;
  if (vif[i].phy_tx_valid !== 1'b1) return;
  if (vif[i].phy_ready === 1'b1 && hd_tx_low[i]) begin
    hd_tx_low[i] = 0;
    hd_tx_b[i] = 0;
    hd_tx_skip[i] = 0;
    hd_tx_after[i] = 1;
  end
  if (hd_tx_b[i] == 0) begin
    hd_tx_first[i] = now;
    hd_tx_asm[i]   = '0;
  end
  rgl_flit_codec::beat_to_flit(hd_tx_asm[i], vif[i].phy_tx_data, TB_LANES, hd_tx_b[i]);
  hd_tx_b[i]++;
  if (hd_tx_b[i] < HD_BPF) return;
  hd_tx_b[i] = 0;
  if (!hd_tx_skip[i] && hd_active[i]) hd_slot(i, hd_tx_asm[i], hd_tx_first[i], hd_tx_after[i]);
  hd_tx_skip[i]  = 0;
  hd_tx_after[i] = 0;
endfunction

task hd_monitor();
  // start at a flit boundary of each transmitter, as the model frames it
  @(negedge vif[0].clk);
  for (int i = 0; i < 2; i++) begin
    hd_tx_b[i] = model.tx_b[i];
    hd_tx_skip[i] = hd_tx_b[i] != 0;
  end
  forever begin
    @(posedge vif[0].clk);
    hd_cyc = now;
    for (int i = 0; i < 2; i++) if (vif[i].rst_n === 1'b1 && hd_active[i]) hd_sample(i);
  end
endtask

// LOSS AND REWRITE HOOK, falling edge: phy_tx holds the beat of the next
// rising edge, and a flit is judged at its last beat
task hd_hook();
  flit_t f;
  rgl_lp_t lp;
  bit [47:0] v;
  bit [21:0] m;
  int slot;
  bit held_m, nak_m;
  longint t;
  forever begin
    @(negedge vif[0].clk);
    // a rewritten beat replaces the one pushed at the last edge, and the
    // channel's precoding runs on from it
    if (hd_rw_pend) begin
      hd_rw_pend = 0;
      slot = int'(hd_rw_cyc % rgl_channel::DEPTH);
      if (hd_rw_cyc == hd_cyc && phy.ch[1].line_valid[slot] &&
          phy.ch[1].line_cycle[slot] == hd_rw_cyc) begin
        phy.ch[1].tx_prev = hd_rw_state;
        phy.ch[1].line[slot] = phy.ch[1].encode(hd_rw_data);
        hd_rw_done++;
        rgl_report::info($sformatf(
                         "rewrite hook: B's flit of cycle %0d now carries a selective nak of %0d",
                         hd_rw_cyc,
                         hd_ix(
                             hd_hk_num + 2
                         )
                         ));
      end else hd_hk_phase = 1;  // not sent, the next flit is taken
    end
    // loss of A's flit
    if (hd_ls_mode != 0 && vif[0].rst_n === 1'b1 && vif[0].phy_tx_valid === 1'b1 && phy.ready &&
        peek_tx_flit(0, f)) begin
      lp = rgl_flit_codec::lp(f);
      t  = hd_cyc + 1 - (HD_BPF - 1) - TB_SHARE_LAG;
      hd_apply(0, t);
      if (lp.count != 0 && lp.count <= TB_PAY_WORDS && lp.seq == 10'(hd_ls_num) &&
          (hd_ls_mode == 1 || !hd_timer_due(0, t))) begin
        phy.ch[0].uncorrectable_flits(1);
        hd_ls_lost++;
        rgl_report::info($sformatf(
                         "loss hook: copy %0d of A's flit %0d made uncorrectable", hd_ls_lost, lp.seq));
      end
    end
    // B's flits
    if (hd_hk_mode == 0 || vif[1].rst_n !== 1'b1 || vif[1].phy_tx_valid !== 1'b1 || !phy.ready)
      continue;
    if (!peek_tx_flit(1, f)) continue;
    lp = rgl_flit_codec::lp(f);
    if (lp.count > TB_PAY_WORDS) continue;
    held_m = lp.msg[`RGL_MSG_KIND] == `RGL_KIND_HELD && lp.msg[`RGL_HELD_MISSING] == 10'(hd_hk_num);
    nak_m = lp.msg[`RGL_MSG_KIND] == `RGL_KIND_CTRL && lp.msg[`RGL_MSG_SUB] == `RGL_SUB_NAK &&
        lp.msg[`RGL_NAK_SEQ] == 10'(hd_hk_num);
    if (hd_hk_mode == 1) begin
      if (hd_hk_phase == 0 && held_m) begin
        hd_hk_phase = 1;
        rgl_report::info($sformatf(
                         "rewrite hook: B's held range (missing %0d, highest %0d) with acknowledgement %0d let through",
                         lp.msg[`RGL_HELD_MISSING],
                         lp.msg[`RGL_HELD_HIGH],
                         lp.ack
                         ));
      end else if (hd_hk_phase == 0 && (lp.ack == 10'(hd_hk_num) || nak_m) ||
                   hd_hk_phase == 1 && (held_m || nak_m)) begin
        phy.ch[1].uncorrectable_flits(1);
        hd_hk_corrupt++;
      end
    end else if (hd_hk_mode == 2) begin
      if (hd_hk_phase == 0 && held_m &&
          hd_ix(int'(lp.msg[`RGL_HELD_HIGH]) - hd_hk_num) >= 2 &&
          hd_ix(int'(lp.msg[`RGL_HELD_HIGH]) - hd_hk_num) < TB_SEQ_MOD / 2) begin
        hd_hk_phase = 1;
        rgl_report::info($sformatf(
                         "rewrite hook: B's held range (missing %0d, highest %0d) in cycle %0d",
                         lp.msg[`RGL_HELD_MISSING],
                         lp.msg[`RGL_HELD_HIGH],
                         hd_cyc + 1
                         ));
      end else if (hd_hk_phase == 1 && (lp.msg[`RGL_MSG_KIND] == `RGL_KIND_CREDIT ||
                                        lp.msg[`RGL_MSG_KIND] == `RGL_KIND_CTRL &&
                                        lp.msg[`RGL_MSG_SUB] == `RGL_SUB_NONE)) begin
        m = '0;
        m[`RGL_MSG_KIND] = `RGL_KIND_CTRL;
        m[`RGL_MSG_SUB] = `RGL_SUB_NAK;
        m[`RGL_NAK_SEQ] = 10'(hd_hk_num + 2);
        v = f[1888+:48];
        v[`RGL_LP_MSG] = m;
        f[1888+:48] = v;
        f = rgl_flit_codec::protect(f);
        hd_rw_data = rgl_flit_codec::flit_to_beat(f, model.tx_w[1], model.tx_b[1]);
        hd_rw_state = phy.ch[1].tx_prev;
        hd_rw_cyc = hd_cyc + 1;
        hd_rw_pend = 1;
        hd_hk_phase = 2;
      end
    end
  end
endtask

// START AND SETTINGS
// The judge starts before the first payload flit of the session.
task hd_start();
  if (hd_on) return;
  hd_on = 1;
  hd_trace = $test$plusargs("hd_trace");
  // +hd_all_errors runs on past the error limit, to see every deviation
  if ($test$plusargs("hd_all_errors")) rgl_report::max_errors = 1 << 30;
  for (int i = 0; i < 2; i++) begin
    if (model.tx_next_seq[i] != 0 || model.tx_state[i] != TXS_ACTIVE)
      finish($sformatf("slot judge started after %s's first payload flit", rgl_ref_model::inst(i)));
    hd_active[i] = 1;
    hd_next[i] = 0;
    hd_base[i] = 0;
    hd_gbn_alt[i] = -1;
    hd_side[i] = '{-1, -1};
    hd_rt[i] = `RGL_DEF_REPLAY_TIMER;
    for (int k = 0; k < TB_SEQ_MOD; k++) hd_freed_at[i][k] = -1;
  end
  fork
    hd_monitor();
    hd_hook();
  join_none
endtask

task hd_set_timer(int i, int v);
  write_reg(i, `RGL_REG_REPLAY_TIMER, v);
  hd_rt[i] = v;
endtask

task hd_wait(int limit, string what, ref int counter, input int target);
  longint deadline;
  deadline = now + limit;
  while (counter < target) begin
    if (now > deadline) begin
      rgl_report::error($sformatf("%s: expected within %0d cycles, not seen", what, limit));
      return;
    end
    wait_cycles(1);
  end
endtask

function void hd_report();
  for (int i = 0; i < 2; i++)
    $display(
        "RESULT slot judge %s: %0d slots, %0d go-back-N resends (%0d past a freed run, %0d runs that met one, %0d from the timer, %0d after retraining, %0d go-back-N naks), %0d selective resends, %0d held ranges queued (%0d with an acknowledgement in the same flit), %0d required resends served within %0d slots (latest in slot %0d), %0d naks naming no unacknowledged flit",
        hd_who(i), hd_slots[i], hd_gbn_steps[i], hd_jumps[i], hd_met[i], hd_timer_gbn[i], hd_retrain_gbn[i],
        hd_nak_gbn[i], hd_sel_resends[i], hd_held_queued[i], hd_ack_held[i], hd_bound_served[i],
        HD_BOUND, hd_first_slot_max[i], hd_nak_ignored[i]);
endfunction

// GO-BACK-N AFTER RETRAINING ACROSS A FREED RUN
// Flit s of A is lost with every copy sent before phy_ready falls. B holds
// the flits after it and frees them at A with held ranges. The test drops
// phy_ready while flits after the freed run are unacknowledged (those in the
// channel are lost), and after the rise A's go-back-N from s must resend s,
// then the unacknowledged flits after the freed run, in order, before any
// new flit or NOP. A's replay timer is off and B repeats no nak, so only the
// retraining starts the go-back-N.
task test_replay_held_gbn_retrain();
  int rounds, s, j0;
  rounds = ld_plusarg_int("rounds", 3);
  err_bring_up(ld_plusarg_int("delay", 30), 2501);
  hd_start();
  hd_set_timer(0, 0);
  write_reg(1, `RGL_REG_NAK_RETRY, 4000);
  err_saturate(8, 256);
  wait_cycles(300);
  for (int r = 0; r < rounds; r++) begin
    int x;
    s = (model.tx_next_seq[0] + 20) % TB_SEQ_MOD;
    j0 = hd_jumps[0];
    hd_ls_lost = 0;
    hd_ls_num = s;
    hd_ls_mode = 1;
    rgl_report::info($sformatf(
                     "round %0d: A's flit %0d lost until phy_ready falls", r, s));
    hd_wait(3000, $sformatf("round %0d: first copy and selective resend of %0d lost", r, s),
            hd_ls_lost, 2);
    // a few more held ranges of B take effect at A
    wait_cycles(50);
    x = hd_unwrap(0, 10'(s));
    rgl_report::info($sformatf(
                     "round %0d: phy_ready falls; at A %0d is %s, %0d freed after it, first unacknowledged after it %0d, next new %0d",
                     r,
                     s,
                     hd_unacked(
                         0, x
                     ) ? "unacknowledged" : "acknowledged",
                     hd_first_unacked(
                         0, x + 1
                     ) - x - 1,
                     hd_ix(
                         hd_first_unacked(0, x + 1)
                     ),
                     hd_ix(
                         hd_next[0]
                     )
                     ));
    phy.retrain_now();
    hd_ls_mode = 0;
    hd_wait(1500 * HD_BPF, $sformatf(
            "round %0d: after the retraining, a go-back-N resend of A past the freed flits after %0d",
            r,
            s
            ), hd_jumps[0], j0 + 1);
    err_pause(600 * HD_BPF);
  end
  err_finish_traffic(100, max_cycles);
  err_end_checks(0);
  hd_report();
endtask

// GO-BACK-N FROM THE REPLAY TIMER ACROSS A LONG FREED RUN
// Flit s of A is lost with every copy sent while A's replay timer (150
// cycles) cannot have expired, so its selective resend is lost too and the
// acknowledgement stops at s while B's held ranges free a long run after it.
// The timer's go-back-N must resend s and then the unacknowledged flits after
// the freed run, in order, before any new flit or NOP.
task test_replay_held_gbn_timer();
  int rounds, s, j0;
  rounds = ld_plusarg_int("rounds", 3);
  err_bring_up(ld_plusarg_int("delay", 30), 2601);
  hd_start();
  hd_set_timer(0, 150);
  write_reg(1, `RGL_REG_NAK_RETRY, 4000);
  err_saturate(8, 256);
  wait_cycles(300);
  for (int r = 0; r < rounds; r++) begin
    s = (model.tx_next_seq[0] + 20) % TB_SEQ_MOD;
    j0 = hd_jumps[0];
    hd_ls_lost = 0;
    hd_ls_num = s;
    hd_ls_mode = 2;
    rgl_report::info($sformatf(
                     "round %0d: A's flit %0d lost while A's replay timer cannot expire", r, s));
    hd_wait(3000, $sformatf("round %0d: first copy and selective resend of %0d lost", r, s),
            hd_ls_lost, 2);
    hd_wait(1500 * HD_BPF, $sformatf(
            "round %0d: a go-back-N resend of A past the freed flits after %0d", r, s),
            hd_jumps[0], j0 + 1);
    hd_ls_mode = 0;
    err_pause(600 * HD_BPF);
  end
  if (hd_timer_gbn[0] < rounds)
    rgl_report::error($sformatf(
                      "expected at least %0d go-back-N runs of A from its replay timer, seen %0d",
                      rounds,
                      hd_timer_gbn[0]
                      ));
  err_finish_traffic(100, max_cycles);
  err_end_checks();
  hd_report();
endtask

// RANDOM ERRORS AND RETRAINS
// Uncorrectable flits both ways under saturating traffic, with short replay
// timers and nak retry intervals, a hold room of half the slots, and
// retrainings by the PHY and by software at random points. Every slot of
// both ends is judged.
task test_replay_held_random();
  int cycles, kind;
  longint t_end;
  cycles = ld_plusarg_int("cycles", TB_SMALL ? 12000 : 3500);
  err_bring_up(ld_plusarg_int("delay", 40), 2901);
  hd_start();
  // A's short timer expires now and then, and a hold room of half the slots
  // makes each receiver drop flits and send go-back-N naks
  hd_set_timer(0, ld_plusarg_int("timer_a", 150));
  hd_set_timer(1, ld_plusarg_int("timer_b", 300));
  for (int i = 0; i < 2; i++) begin
    write_reg(i, `RGL_REG_NAK_RETRY, 150);
    write_reg(i, `RGL_REG_HOLD_ROOM, ld_plusarg_int("hold_room", TB_ROWS / 2));
  end
  err_saturate(8, 256);
  for (int d = 0; d < 2; d++) phy.ch[d].uncorr_rate = 5.0e-3 / HD_BPF;
  t_end = now + cycles;
  while (now < t_end) begin
    wait_cycles($urandom_range(200, 600) * (TB_SMALL ? 2 : 1));
    kind = $urandom_range(0, 3);
    case (kind)
      0: begin
        rgl_report::info("phy_ready falls (retraining by the PHY)");
        phy.retrain_now();
      end
      1: ld_retrain($urandom_range(0, 1));
      2: err_pause(100 * HD_BPF);
      default: ;
    endcase
  end
  err_stop_errors();
  err_finish_traffic(100, max_cycles);
  err_end_checks(0);
  hd_report();
  for (int i = 0; i < 2; i++) begin
    if (hd_retrain_gbn[i] < 2)
      rgl_report::error($sformatf(
                        "%s: case not reached, expected at least 2 go-back-N runs after retraining, seen %0d",
                        hd_who(
                            i
                        ),
                        hd_retrain_gbn[i]
                        ));
    if (hd_sel_resends[i] < 5)
      rgl_report::error($sformatf(
                        "%s: case not reached, expected at least 5 selective resends, seen %0d",
                        hd_who(
                            i
                        ),
                        hd_sel_resends[i]
                        ));
  end
  if (hd_met[0] + hd_met[1] < 1)
    rgl_report::error("case not reached: expected a go-back-N to meet a freed run, seen none");
endtask

// ACKNOWLEDGEMENT AND HELD RANGE IN ONE FLIT
// Flit s of A is lost. Every flit of B that carries acknowledgement s, or a
// nak of s, before B's first held range naming s is corrupted, so that held
// range arrives in the flit whose acknowledgement first reaches s: A applies
// the acknowledgement, s becomes the oldest unacknowledged flit, and the
// held range must queue its resend. Later held ranges and naks of s are
// corrupted until the resend, so only that held range asks for it: s must
// be resent by one of the first 16 slots after its R4.
task test_replay_ack_held_resend();
  int rounds, s, c0;
  rounds = ld_plusarg_int("rounds", 4);
  err_bring_up(ld_plusarg_int("delay", 30), 2701);
  hd_start();
  err_saturate(8, 256);
  wait_cycles(300);
  for (int r = 0; r < rounds; r++) begin
    int x;
    longint deadline;
    s = (model.tx_next_seq[0] + 20) % TB_SEQ_MOD;
    c0 = hd_ack_held[0];
    hd_ls_lost = 0;
    hd_ls_num = s;
    hd_ls_mode = 1;  // one copy: the hook is turned off once it is lost
    hd_hk_num = s;
    hd_hk_phase = 0;
    hd_hk_mode = 1;
    rgl_report::info($sformatf("round %0d: A's flit %0d lost", r, s));
    hd_wait(3000, $sformatf("round %0d: loss of %0d", r, s), hd_ls_lost, 1);
    hd_ls_mode = 0;
    hd_wait(3000, $sformatf(
            "round %0d: acknowledgement reaching %0d and held range naming it, in one flit", r, s),
            hd_ack_held[0], c0 + 1);
    if (hd_ack_held[0] > c0) begin
      x = hd_ack_held_num[0];
      rgl_report::info($sformatf(
                       "round %0d: acknowledgement %0d and held range (missing %0d) in effect at A in R4 %0d",
                       r,
                       hd_ix(
                           x
                       ),
                       hd_ix(
                           x
                       ),
                       hd_ack_held_r4[0]
                       ));
      // the bound is checked slot by slot; wait for it to pass
      deadline = hd_ack_held_r4[0] + (HD_BOUND + 4) * HD_BPF + TB_SHARE_LAG + 8;
      while (now < deadline && hd_resends[0][hd_ix(x)] == 0) wait_cycles(1);
      if (hd_resends[0][hd_ix(x)] == 0)
        rgl_report::error($sformatf(
                          "round %0d: expected A to resend %0d by the 16th slot after R4 %0d, seen no resend by cycle %0d",
                          r,
                          hd_ix(
                              x
                          ),
                          hd_ack_held_r4[0],
                          now
                          ));
    end
    hd_hk_mode = 0;
    err_pause(500 * HD_BPF);
  end
  err_finish_traffic(100, max_cycles);
  err_end_checks(0);
  hd_report();
  rgl_report::info($sformatf("%0d flits of B corrupted by the hook", hd_hk_corrupt));
endtask

// SELECTIVE NAK OF A FLIT FREED BY A HELD RANGE
// Flit s of A is lost, B holds the flits after it and sends a held range
// (missing s) that frees s + 1 to at least s + 2. The test rewrites B's next
// flit with a free message field to carry a selective nak of s + 2. A must
// count it in NAK_IGNORED and resend nothing for it. Six rounds; NAK_IGNORED
// must read the judge's count of naks naming no unacknowledged flit, which
// must be the six rewritten ones.
task test_replay_nak_freed_ignored();
  int rounds, s;
  int unsigned v;
  bit [31:0] d;
  bit e;
  rounds = ld_plusarg_int("rounds", 6);
  err_bring_up(ld_plusarg_int("delay", 30), 2801);
  hd_start();
  err_saturate(8, 256);
  wait_cycles(300);
  apb_write(0, `RGL_REG_CNT_BASE + 4 * `RGL_CNT_NAK_IGNORED, 0, 4'hf, e);
  if (hd_nak_ignored[0] != 0)
    rgl_report::error($sformatf(
                      "before the rounds: expected no ignored nak at A, the judge counted %0d",
                      hd_nak_ignored[0]
                      ));
  for (int r = 0; r < rounds; r++) begin
    int n0, w0;
    s = (model.tx_next_seq[0] + 20) % TB_SEQ_MOD;
    n0 = hd_nak_ignored[0];
    w0 = hd_rw_done;
    hd_ls_lost = 0;
    hd_ls_num = s;
    hd_ls_mode = 1;
    hd_hk_num = s;
    hd_hk_phase = 0;
    hd_hk_mode = 2;
    rgl_report::info($sformatf("round %0d: A's flit %0d lost, then a nak of %0d", r, s,
                               (s + 2) % TB_SEQ_MOD));
    hd_wait(3000, $sformatf("round %0d: loss of %0d", r, s), hd_ls_lost, 1);
    hd_ls_mode = 0;
    hd_wait(3000, $sformatf("round %0d: B's flit rewritten with a nak of %0d", r,
                            (s + 2) % TB_SEQ_MOD), hd_rw_done, w0 + 1);
    hd_hk_mode = 0;
    hd_wait(400, $sformatf("round %0d: the nak of %0d in effect at A", r, (s + 2) % TB_SEQ_MOD),
            hd_nak_ignored[0], n0 + 1);
    wait_cycles(200);
    read_counter(0, `RGL_CNT_NAK_IGNORED, v);
    if (v != hd_nak_ignored[0] || v != r + 1)
      rgl_report::error($sformatf(
                        "round %0d: A's NAK_IGNORED expected %0d (naks naming no unacknowledged flit, %0d of them rewritten), seen %0d",
                        r,
                        hd_nak_ignored[0],
                        r + 1,
                        v
                        ));
    err_pause(400 * HD_BPF);
  end
  err_finish_traffic(100, max_cycles);
  err_end_checks(0);
  read_counter(0, `RGL_CNT_NAK_IGNORED, v);
  if (v != rounds || hd_nak_ignored[0] != rounds)
    rgl_report::error($sformatf(
                      "at the end: A's NAK_IGNORED expected %0d, seen %0d (the judge counted %0d)",
                      rounds,
                      v,
                      hd_nak_ignored[0]
                      ));
  hd_report();
endtask
