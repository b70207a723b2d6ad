// TRANSACTION-LEVEL REFERENCE MODEL
// Written from the specification. Per direction d (0 is A to B, 1 is B to A)
// it keeps the packet stream the far client must receive, the transmit word
// queue with each word's accept cycle, and the receive sequence. From those it
// predicts the used-word count and words of every new flit on phy_tx (the
// placement rule), the Tx latency and the Rx latency.
// With errors it also follows replay: every resend must carry the payload
// region and count of the flit first sent with its number, and the receive
// sequencer of the specification (release pointer, hold slots, duplicates)
// decides which flits are delivered on arrival and so keep the fixed Rx
// latency. Packets are checked once each and in order at m_rx whatever the
// flits did.
class rgl_ref_model;
  // knobs
  bit strict    = 1;  // no errors: no resend, no gap, no bad flit
  bit check_fec = 1;  // CRC and parity of every transmitted flit
  localparam int CREDIT_LAG = 12;

  // TRANSMIT
  rgl_seg_parser txp[2];
  rgl_tx_state_e tx_state[2];
  int tx_next_seq[2];
  bit recovering[2];
  bit seen_init[2];
  bit [31:0] q_w[2][$];
  bit q_pfx[2][$];
  rgl_packet q_pkt[2][$];
  int q_off[2][$];
  longint q_acc[2][$];
  rgl_packet exp_q[2][$];
  int last_tx_id[2];

  // SESSIONS ACROSS A LINK DOWN
  // A session of a sender runs from its entering active to its leaving
  // active or reset. The packets of a session that reach the far m_rx are a
  // leading run of those accepted in it, so once one is lost no later one of
  // that session may arrive. Nothing accepted before the receiver left
  // active may leave its m_rx afterwards, except an abort.
  int tx_session[2];  // by sending instance
  int lost_session[2] = '{-1, -1};  // by direction: newest session with a loss
  longint left_active_at[2] = '{-1, -1};  // by instance: last leave or reset seen
  // EXIT FROM ACTIVE, by instance. A fall of phy_link_up gives the exit
  // cycle E exactly (the cycle after the first low cycle); for the other
  // causes it lies between the cycle after the last non-init link payload
  // was formed and the cycle the first init one was. Flits whose link
  // payload was formed before E still leave as non-init flits.
  bit exit_pend[2];  // exit seen, first init flit not yet on phy_tx
  longint exit_at[2] = '{-1, -1};  // E, or its latest bound
  longint last_formed[2] = '{-1, -1};  // link payload of the last non-init flit
  longint exit_lo[2][$];  // every exit: bounds of E and whether exact
  longint exit_hi[2][$];
  longint sw_retrain_at[2] = '{-1000, -1000};  // last software retrain request
  // L0p CHANGE PENDING AT THE TRANSMITTER, by instance: from the cycle the
  // first announcement's link payload is formed up to the first beat of
  // the switch flit, or up to a fall of phy_ready
  longint pend_from[2][$];
  longint pend_to[2][$];
  localparam longint NEVER = 64'h7fff_ffff_ffff;
  // A fall of phy_link_up takes the receiver down at once. Flits of the
  // direction arriving after it are discarded, and those delivered in the
  // last LINK_CUT_MARGIN cycles before it may or may not have been counted.
  localparam int LINK_CUT_MARGIN = 8;
  bit rx_cut[2];  // by direction
  longint rx_recent[2][$];  // cycles of the last in-order deliveries
  int st_rx_payload_maybe[2];

  // flit contents by sequence number, for the receive side
  rgl_packet fi_pkt[2][TB_SEQ_MOD];
  int fi_off[2][TB_SEQ_MOD];
  bit fi_body[2][TB_SEQ_MOD];

  // RECEIVE
  int rx_exp_seq[2];
  bit rx_unsync[2];  // sequence lost track of until re-init
  // The model releases held flits at once, so its release pointer leads the
  // block's while a release may still run, and a flit the model holds can be
  // one that the block drops by distance. The block's pointer is taken to
  // trail the model's by at most twice the backlog the model estimates at
  // the full rate, plus REL_LAG_MARGIN flits. From an arrival that could be
  // past the hold slots by that bound, receiver messages are not judged
  // until the two agree again: nothing held, no release running and an
  // acknowledgement from the block equal to the model's commit point.
  localparam int REL_LAG_MARGIN = 16;
  bit rx_msg_lost[2];
  bit rx_loose[2];  // followed for the receiver's messages only, from a hold
                    // decision near HOLD_ROOM on, until re-init
  // The far receiver of direction d may frame its flits differently from
  // the transmitter (a lost L0p echo), so the acknowledgements they carry
  // may never reach the sender of direction 1 - d: its NOPs and resends are
  // not judged against them.
  bit lp_unseen[2];
  // the same for a while after the receiver was seen to frame a beat
  // unlike the sender, as around a link exit in an L0p change: the
  // acknowledgements catch up a round trip after both restart their framing
  longint lp_unseen_until[2] = '{-1, -1};
  localparam int UNSEEN_CYCLES = 2000;
  rgl_packet last_delivered[2];

  // REPLAY TRACKING, per direction
  localparam int HOLD_SLOTS = TB_ROWS;
  // Held flits leave from the arrival of the missing one at up to one per
  // cycle, and a flit that arrives while they leave queues behind them. The
  // backlog is taken to end at the flit rate of full width (one flit per
  // cycle on the large build), and a flit that arrives by then, or within
  // this many cycles after, is not taken as delivered on arrival. The block
  // may release more slowly, so this end can be early, and a later arrival
  // is checked only when the ports show that the release before it was over
  // (rx_latency).
  localparam int RELEASE_MARGIN = 6;
  localparam int RELEASE_CYCLES = 16 / TB_LANES;  // per flit at the slower rate
  // A release the model knows of is over, at any rate the block may keep,
  // this many cycles after its end at the full rate. The free-slot count is
  // then the model's, and hold decisions near HOLD_ROOM are followed.
  localparam int RELEASE_SLACK = HOLD_SLOTS * RELEASE_CYCLES + 64;
  bit [1887:0] fi_pay[2][TB_SEQ_MOD];
  bit [5:0] fi_count[2][TB_SEQ_MOD];
  bit fi_sent[2][TB_SEQ_MOD];
  int last_resend_seq[2];
  int resend_cnt[2][TB_SEQ_MOD];  // resends of the current flit with each number
  int resend_total[2][TB_SEQ_MOD];  // resends with each number, never cleared
  bit last_tx_new[2];  // by instance: the flit on phy_tx this cycle
  bit last_tx_mid[2];
  int last_tx_pfx[2];  // word of the first prefix in the new flit, -1 if none
  bit rx_held[2][TB_SEQ_MOD];
  int rx_held_n[2];
  int rx_hi[2];  // highest held number
  longint rx_release_until[2];
  bit rx_corr[2][TB_SEQ_MOD];  // delivered on arrival after correction
  bit rx_maybe_released[2][TB_SEQ_MOD];  // not shown to be delivered on arrival
  int hold_room[2] = '{`RGL_DEF_HOLD_ROOM, `RGL_DEF_HOLD_ROOM};  // by receiving instance

  // SENDER'S ACKNOWLEDGEMENT STATE, by sending instance: the cycle in which
  // an acknowledgement of each flit takes effect (R4 of the good flit that
  // carries it), -1 while unacknowledged. A new flit needs its row free in
  // its share cycle, a resend must not follow its acknowledgement, and a NOP
  // must not go out while words wait and the window is open. ACK_MARGIN
  // cycles of slack are allowed on the last two.
  localparam int ACK_MARGIN = 2;
  longint tx_acked_at[2][TB_SEQ_MOD];
  int tx_oldest[2];
  int st_nop_window_full[2];

  // rate window
  longint win_lo = -1;
  longint win_hi = -1;

  bit nop_hist[2][4096];  // NOP on phy_tx per instance and cycle

  // TRANSMIT FRAMING AND L0P, by instance: width in force on phy_tx, next
  // beat, flit index since framing restart, the flit being assembled, and
  // the announcement and echo that decide the next switch
  int tx_w[2] = '{TB_LANES, TB_LANES};
  int tx_b[2];
  int tx_idx[2];
  longint tx_first[2];
  flit_t tx_asm[2];
  bit tx_restart[2];
  bit tx_open[2];  // a packet is open after the last word placed
  int cur_w[2];  // framing of the last beat seen
  int cur_b[2];
  bit ann_v[2];
  int ann_idx[2];
  int ann_code[2];
  bit ann_ep[2];
  bit echo_v[2];  // last echo received by the instance
  int echo_idx[2];
  bit echo_ep[2];
  longint echo_eff[2];
  int st_switches[2];
  longint last_sw[2];  // last width change or framing restart on phy_tx
  longint wake_sent_at[2] = '{-1, -1};  // last wake-ready sent, and received (R4)
  longint wake_rcvd_at[2] = '{-1, -1};
  int st_announces[2];
  longint sw_cycle[2][$];  // first beat at each new width
  int sw_lanes[2][$];
  bit [21:0] l0p_sent[2][$];  // L0p messages sent, with cycle and flit index
  longint l0p_sent_cycle[2][$];
  int l0p_sent_index[2][$];
  bit [21:0] l0p_rcvd[2][$];  // L0p messages in good flits received
  longint l0p_rcvd_cycle[2][$];  // in effect (R4)
  // by width, index log2(beats per flit): new flits, prefixes placed at the
  // exact Tx latency and flits delivered at the exact Rx latency
  int st_tx_new_width[2][5];
  int st_on_accept_w[2][5];
  int st_rx_checked_w[2][5];
  int fi_wi[2][TB_SEQ_MOD];
  real st_missing_slots[2];  // beats missing on phy_tx while active, in slots

  // FRAMING AFTER phy_ready RISES, by instance. The first beat after a
  // rise starts a flit, so the first flit framed from it must pass its CRC.
  // The beats of a flit left unfinished at the rise are fed on with the
  // later ones to name a continuation. No beat is sent after the rise from
  // a slot that began before it, so the slots from the unfinished one (or
  // the one after the last flit) to the rise are kept. Each of the next new
  // flits uses one of them up, and one that does not fit its own slot is
  // placed in the first of them that it fits.
  longint ready_low_at[2] = '{-1, -1};  // last cycle with phy_ready low
  bit rise_v[2];  // the flit being framed is the first after a rise
  longint rise_at[2];  // the rise, and the first beat after it
  longint rise_beat[2];
  bit rise_told[2];  // a continuation was reported for this rise
  int st_rise_cut[2][5];  // rises with a flit unfinished, by its width
  int st_rise_checked[2];
  bit cont_v[2];
  flit_t cont_f[2];
  int cont_w[2];
  int cont_b[2];
  int cont_nb[2];
  longint cont_first[2];
  longint unsent_t1[2][$];  // first share cycle of each slot unsent at a rise
  int unsent_w[2][$];
  int unsent_nb[2][$];  // beats sent, and the flit they hold
  flit_t unsent_f[2][$];

  // RECEIVE FRAMING, by direction: beats as the PHY delivers them
  flit_t rx_asm[2];
  int rx_nb[2];
  longint rx_first[2];

  // CREDITS OF EACH SENDER: consumed counts and limit history per select
  bit [15:0] cr_used[2][8];
  longint cr_eff[2][8][$];  // cycle an update takes effect (R4)
  bit [15:0] cr_lim[2][8][$];
  int st_credit_updates[2];
  longint cb_r0[2][$];  // updates that arrived while not yet seen active
  int cb_sel[2][$];
  bit [15:0] cb_lim[2][$];
  int st_credit_checks[2];

  // CREDITS RETURNED BY EACH RECEIVER, by receiving instance. Every credit
  // update on phy_tx must carry the pool size plus the credits returned in
  // the session before the cycle its link payload was formed (a return in
  // that cycle may wait for the next update). A beat taken after the
  // session that loaded it onto m_rx returns nothing.
  bit check_returns = 1;
  longint ret_cyc[2][8][$];  // cycle and running total of each return
  bit [15:0] ret_sum[2][8][$];
  int st_return_checks[2];
  int st_held_no_return[2];  // packets of a held beat that returned nothing

  // STATISTICS (per direction)
  int st_accepted_pkts[2];
  int st_tx_new[2];
  int st_tx_new_since_reset[2];
  int st_tx_nop[2];
  int st_tx_init[2];
  int st_tx_resend[2];
  int st_tx_resend_since_reset[2];
  int st_on_accept[2];
  int st_queued[2];
  int st_rx_arrivals[2];
  int st_rx_good[2];
  int st_rx_bad[2];
  int st_rx_corrected[2];
  int st_rx_payload[2];
  int st_rx_payload_since_reset[2];
  int st_rx_good_active_since_reset[2];  // good non-init flits while active
  int st_rx_checked[2];
  int st_rx_skipped[2];
  // flits by the cycle, from R0 - 8 to R8, in which the last body word
  // before them was taken from m_rx; from R6 on they queue behind it
  localparam int DRAIN_SPAN = 8;
  int st_rx_drain_at[2][2*DRAIN_SPAN+1];
  int st_delivered[2];
  int st_dropped[2];
  int st_after_recovery[2];
  int st_link_downs[2];
  int st_aborts[2];
  int st_held_delivered[2];  // packets ending in the beat held across an exit
  int st_win_arrivals[2];
  int st_win_checked[2];
  longint st_win_words[2];
  // replay statistics; st_tx_naks and st_rx_naks are by instance
  int st_wrap_resends[2];
  int st_tx_naks[2];
  int st_tx_gbn_naks[2];
  int st_tx_held_msgs[2];
  int st_rx_naks[2];
  int st_rx_held[2];
  int st_rx_slot_sure[2];  // expected flits written to a slot behind held ones
  int st_rx_slot_maybe[2];  // expected flits near the end of a release backlog
  int st_rx_dup[2];
  int st_rx_drop_new[2];
  int st_rx_released[2];
  int st_rx_on_arrival[2];
  // latency checks left out because the flit before was released and its
  // last body word left m_rx in R3 or later, and those of them whose first
  // body word was not in R6
  int st_rx_after_release[2];
  int st_rx_after_release_late[2];
  int st_rx_corr_eligible[2];
  int st_rx_corr_checked[2];
  int st_rx_bad_active[2];
  int st_rx_corrected_active[2];
  // acknowledgement sent by the receiving instance of a direction, behind
  // the newest payload flit that arrived
  int rx_last_seq[2];
  longint st_ack_lag_sum[2];
  int st_ack_lag_n[2];
  int st_ack_lag_max[2];

  // RECEIVER MESSAGE RULES, judged on the flits each instance sends for the
  // direction it receives (Replay and sequencing, Receiver; Timers):
  // * while c is missing and c + 1 is held, the first flit sent at or after
  //   the last held range's send cycle plus HELD_REPEAT that carries no nak
  //   (nor the link-init message, which goes first) carries a held range;
  // * no go-back-N nak is formed while an earlier one is outstanding (its
  //   number neither held nor delivered) and the nak retry cannot have
  //   expired since it was formed.
  // The model takes an arrival in its R0 and the block later, so a state is
  // judged only once it has lasted MSG_SETTLE cycles before the link payload
  // in question was formed. A retry expiry is taken as possible after any
  // stretch of NAK_RETRY - MSG_SETTLE cycles in which the model delivered
  // nothing, as the block moves its release pointer later than the model.
  // Pairs across a reset, a link exit or entry, a fall of phy_ready (held
  // ranges only), a write of the register concerned, or a stretch the model
  // does not follow (lost framing, hold decisions near HOLD_ROOM) are not
  // judged.
  localparam int MSG_SETTLE = 12;
  int held_repeat[2] = '{`RGL_DEF_HELD_REPEAT, `RGL_DEF_HELD_REPEAT};  // by instance
  longint hr_write_at[2] = '{-1, -1};
  int nak_retry[2] = '{`RGL_DEF_NAK_RETRY, `RGL_DEF_NAK_RETRY};
  int nak_retry_prev[2] = '{`RGL_DEF_NAK_RETRY, `RGL_DEF_NAK_RETRY};
  longint nr_write_at[2] = '{-1, -1};
  longint ready_low_any = -1;  // last cycle with phy_ready low, either end out of reset
  int msg_epoch;  // moves at every reset, link exit and entry
  longint hr_since[2] = '{-1, -1};  // by direction: c missing and c + 1 held since
  longint hr_jump_at[2] = '{-1, -1};  // by direction: last move of c onto a second gap
  longint held_sent[2] = '{-1, -1};  // by instance: last held range sent
  int held_epoch[2];
  longint hr_reported[2] = '{-1, -1};
  longint got_at[2][TB_SEQ_MOD];  // by direction: R0 that held or delivered the number
  longint del_cyc[2][$];  // by direction: cycles with a delivery in the model
  bit gbn_v[2];  // by instance: last go-back-N nak sent
  int gbn_num[2];
  longint gbn_formed[2];
  int gbn_epoch[2];
  int st_hr_judged[2];  // by instance: due flits judged
  int st_hr_jump_judged[2];  // of them within 64 cycles after a move onto a second gap
  int st_hr_missed[2];
  int st_gbn_judged[2];  // go-back-N naks judged against an outstanding one
  int st_gbn_early[2];
  int st_rx_jumps[2];  // by direction: moves of c onto a second gap
  int st_gbn_drops[2];  // by direction: drops while a go-back-N nak is outstanding
  bit msg_trace;  // +msg_trace: every receiver message and move of c onto a second gap

  function new();
    rgl_flit_codec::setup();
    msg_trace = $test$plusargs("msg_trace");
    for (int d = 0; d < 2; d++) begin
      txp[d] = new($sformatf("s_tx of %s", d ? "B" : "A"), d, 0);
      tx_state[d] = TXS_RESET;
      last_tx_id[d] = -1;
    end
  endfunction

  // pool sizes by select (2 x pool + data), from the credit table
  static function int pool_size(int sel);
    int sizes_large[8] = '{512, 2048, 256, 2048, 512, 2048, 2560, 22784};
    int sizes_small[8] = '{128, 512, 64, 1152, 128, 512, 640, 5056};
    return TB_SMALL ? sizes_small[sel] : sizes_large[sel];
  endfunction

  // a return of k credits to select sel by the receiver of instance r
  function void credit_return(int r, int sel, int k, longint cyc);
    bit [15:0] t;
    int n;
    n = ret_sum[r][sel].size();
    t = (n ? ret_sum[r][sel][n-1] : 16'd0) + 16'(k);
    ret_cyc[r][sel].push_back(cyc);
    ret_sum[r][sel].push_back(t);
  endfunction

  // returns of instance r to select sel made before cycle c
  function bit [15:0] returned_before(int r, int sel, longint c);
    for (int k = ret_cyc[r][sel].size() - 1; k >= 0; k--)
    if (ret_cyc[r][sel][k] < c) return ret_sum[r][sel][k];
    return 0;
  endfunction

  // A credit update in a non-init flit of instance i, link payload formed
  // in f, holds every return made before f and may leave out only those
  // made in f. A limit that falls short is reported with the cycle whose
  // returns it does hold, if one of the last LAG_SEARCH cycles matches.
  localparam int LAG_SEARCH = 64;
  int st_return_lag_max[2];
  int st_return_late[2];

  function void check_update(int i, bit [21:0] msg, longint f, string who);
    int sel, lag;
    bit [15:0] got, want, hi;
    if (!check_returns || msg[`RGL_MSG_KIND] != `RGL_KIND_CREDIT) return;
    sel  = msg[`RGL_CREDIT_SEL];
    got  = msg[`RGL_CREDIT_LIMIT];
    want = 16'(pool_size(sel)) + returned_before(i, sel, f);
    hi   = 16'(pool_size(sel)) + returned_before(i, sel, f + 1);
    st_return_checks[i]++;
    if (got == want || got == hi) return;
    lag = -1;
    for (int k = 1; k <= LAG_SEARCH && lag < 0; k++)
    if (got == 16'(pool_size(sel)) + returned_before(i, sel, f - k)) lag = k;
    if (lag > 0) begin
      st_return_late[i]++;
      if (lag > st_return_lag_max[i]) st_return_lag_max[i] = lag;
    end
    rgl_report::error($sformatf(
                      "%s: credit update of select %0d carries limit %0d, expected %0d%s (pool size %0d plus the credits returned in the session before cycle %0d, when its link payload was formed)%s",
                      who,
                      sel,
                      got,
                      want,
                      hi != want ? $sformatf(" or %0d", hi) : "",
                      pool_size(
                          sel
                      ),
                      f,
                      lag > 0 ? $sformatf("; it holds the returns made before cycle %0d", f - lag) : ""
                      ));
  endfunction

  // index of a width by its beats per flit: x16 0, x8 1, x4 2, x2 3, x1 4
  static function int widx(int w);
    return w == 16 ? 0 : w == 8 ? 1 : w == 4 ? 2 : w == 2 ? 3 : 4;
  endfunction

  static function string inst(int i);
    return i ? "B" : "A";
  endfunction

  // PENDING PACKETS
  function int pending(int d, bit must_only);
    int n;
    n = 0;
    for (int k = 0; k < exp_q[d].size(); k++) if (!must_only || !exp_q[d][k].droppable) n++;
    return n;
  endfunction

  function void mark_droppable(int d);
    for (int k = 0; k < exp_q[d].size(); k++) exp_q[d][k].droppable = 1;
  endfunction

  function void clear_queue(int d);
    tx_open[d] = 0;
    q_w[d].delete();
    q_pfx[d].delete();
    q_pkt[d].delete();
    q_off[d].delete();
    q_acc[d].delete();
  endfunction

  // instance i enters reset
  function void instance_reset(int i);
    tx_session[i]++;
    left_active_at[i] = rgl_report::now;
    exit_pend[i] = 0;
    clear_queue(i);
    framing_restart(i, "reset");
    pend_cancel(i, rgl_report::now);
    echo_v[i] = 0;
    txp[i].reset();
    tx_state[i] = TXS_RESET;
    msg_epoch++;
    msg_regs_reset(i);
    gbn_v[i] = 0;
    held_sent[i] = -1;
    st_tx_new_since_reset[i] = 0;
    st_tx_resend_since_reset[i] = 0;
    st_rx_payload_since_reset[1-i] = 0;
    st_rx_good_active_since_reset[1-i] = 0;
    for (int d = 0; d < 2; d++) begin
      recovering[d] = 1;
      seen_init[d]  = 0;
      mark_droppable(d);
    end
  endfunction

  // instance d leaves active in cycle e (exact) or between lo and e
  function void begin_exit(int d, longint lo, longint e, string why);
    st_link_downs[d]++;
    tx_session[d]++;
    msg_epoch++;
    left_active_at[d] = e;
    exit_pend[d] = 1;
    exit_at[d] = e;
    exit_lo[d].push_back(lo);
    exit_hi[d].push_back(e);
    for (int k = 0; k < 2; k++) mark_droppable(k);
    if (lo == e)
      rgl_report::info($sformatf("%s leaves the active state in cycle %0d (%s)", inst(d), e, why));
    else
      rgl_report::info($sformatf(
                       "%s left the active state between cycles %0d and %0d (%s)", inst(d), lo, e, why));
  endfunction

  // the first init flit after an exit: the words of the old session go
  function void end_exit(int d);
    exit_pend[d] = 0;
    clear_queue(d);
    tx_state[d] = TXS_INIT;
  endfunction

  // active in cycle c, as far as the model can tell
  function bit is_active(int i, longint c);
    if (tx_state[i] != TXS_ACTIVE) return 0;
    return !exit_pend[i] || c < exit_at[i];
  endfunction

  // phy_link_up of instance i was first low in cycle cyc, while it may be
  // active: it leaves active in cyc + 1
  function void phy_link_lost(int i, longint cyc);
    int d, n;
    d = 1 - i;
    if (tx_state[i] != TXS_ACTIVE || exit_pend[i]) return;
    begin_exit(i, cyc + 1, cyc + 1, "phy_link_up fell");
    if (rx_cut[d]) return;
    rx_cut[d] = 1;
    n = 0;
    foreach (rx_recent[d][k]) if (rx_recent[d][k] >= cyc - LINK_CUT_MARGIN) n++;
    st_rx_payload[d] -= n;
    st_rx_payload_maybe[d] += n;
    rgl_report::info($sformatf(
                     "phy_link_up of %s fell, %0d flits delivered just before are uncertain",
                     inst(
                         i
                     ),
                     n
                     ));
  endfunction

  // L0p change pending at the transmitter of i in cycle c
  function bit pending_at(int i, longint c);
    for (int k = 0; k < pend_from[i].size(); k++)
    if (pend_from[i][k] <= c && c <= pend_to[i][k]) return 1;
    return 0;
  endfunction

  // phy_ready of instance i low in cycle c: a pending change is cancelled
  function void pend_cancel(int i, longint c);
    int k;
    k = pend_to[i].size() - 1;
    if (k >= 0 && pend_to[i][k] == NEVER) pend_to[i][k] = c - 1;
  endfunction

  function void enter_active(int d, longint cyc);
    tx_state[d] = TXS_ACTIVE;
    exit_pend[d] = 0;
    for (int k = 0; k < 8; k++) begin
      ret_cyc[d][k].delete();
      ret_sum[d][k].delete();
    end
    for (int k = 0; k < 8; k++) begin
      cr_used[d][k] = 0;
      cr_eff[d][k].delete();
      cr_lim[d][k].delete();
    end
    // The block became active a few cycles before its first non-init flit
    // shows; updates that arrived just before are kept, which can only make
    // the modelled limit higher.
    foreach (cb_r0[d][k])
    if (cb_r0[d][k] >= cyc - CREDIT_LAG) begin
      cr_eff[d][cb_sel[d][k]].push_back(cb_r0[d][k] + 4);
      cr_lim[d][cb_sel[d][k]].push_back(cb_lim[d][k]);
    end
    cb_r0[d].delete();
    cb_sel[d].delete();
    cb_lim[d].delete();
    tx_next_seq[d] = 0;
    unsent_clear(d);
    rx_exp_seq[1-d] = 0;
    rx_cut[1-d] = 0;
    rx_unsync[1-d] = 0;
    rx_loose[1-d] = 0;
    rx_msg_lost[1-d] = 0;
    last_delivered[1-d] = null;
    last_resend_seq[d] = -1;
    for (int k = 0; k < TB_SEQ_MOD; k++) begin
      fi_sent[d][k] = 0;
      rx_held[d][k] = 0;
    end
    rx_held_n[d] = 0;
    rx_release_until[d] = -1;
    hr_since[0] = -1;
    hr_since[1] = -1;
    msg_epoch++;
    tx_oldest[d] = 0;
    for (int k = 0; k < TB_SEQ_MOD; k++) tx_acked_at[d][k] = -1;
    if (seen_init[d]) recovering[d] = 0;
    rgl_report::info($sformatf("%s is active (first non-init flit on phy_tx)", inst(d)));
  endfunction

  // ACCEPTED CLIENT BEAT, direction d, cycle T0
  function void tx_beat(int d, const ref rgl_beat_t b, input longint cyc);
    txp[d].parse(b, cyc, cyc);
    foreach (txp[d].started_q[k]) begin
      rgl_packet p;
      p = txp[d].started_q[k];
      p.droppable = recovering[d] || !is_active(d, cyc);
      p.prev_id = last_tx_id[d];
      // a packet started while not active belongs to no session
      p.epoch = is_active(d, cyc) ? tx_session[d] : -1;
      last_tx_id[d] = p.id;
      exp_q[d].push_back(p);
      st_accepted_pkts[d]++;
    end
    if (!is_active(d, cyc)) return;
    foreach (txp[d].it_word[k]) begin
      q_w[d].push_back(txp[d].it_word[k]);
      q_pfx[d].push_back(txp[d].it_pfx[k]);
      q_pkt[d].push_back(txp[d].it_pkt[k]);
      q_off[d].push_back(txp[d].it_off[k]);
      q_acc[d].push_back(cyc);
    end
  endfunction

  // words available to a share cycle t
  function int available(int d, longint t, int from, int size);
    int a;
    a = 0;
    while (from + a < q_w[d].size() && a < size && q_acc[d][from+a] <= t - 1) a++;
    return a;
  endfunction

  // a packet is still open after queue word k
  function bit open_after(int d, int k);
    if (q_pfx[d][k]) return 1;
    return q_off[d][k] < int'(q_pkt[d][k].len) - 1;
  endfunction

  // PLACEMENT RULE of a new-data slot at w lanes whose share 0 is in cycle
  // t0: the flit word of each queue word taken, in pos; returns the count.
  function int plan(int d, longint t0, int w, ref int pos[$]);
    int base, size, a, qi, count;
    bit open;
    pos.delete();
    qi = 0;
    count = 0;
    open = tx_open[d];
    for (int k = 0; k < 16 / w; k++) begin
      base = 4 * w * k;
      size = (4 * w * (k + 1) < TB_PAY_WORDS ? 4 * w * (k + 1) : TB_PAY_WORDS) - base;
      if (size <= 0) break;
      a = available(d, t0 + k, qi, size);
      for (int j = 0; j < a; j++) pos.push_back(base + j);
      qi += a;
      if (a > 0) begin
        open  = open_after(d, qi - 1);
        count = base + a;
      end
      // a short share closes the flit inside a packet, else it is padded
      if (a < size && open) break;
    end
    return count;
  endfunction

  // TRANSMIT FRAMING, instance i: beats on phy_tx assembled into flits at
  // the width in force. The width changes at an announced flit index whose
  // echo has arrived, and returns to full when framing restarts.
  function void framing_restart(int i, string why);
    if (tx_w[i] != TB_LANES || tx_b[i] != 0)
      rgl_report::info($sformatf(
                       "phy_tx of %s: framing restarts at x%0d (%s)", inst(i), TB_LANES, why));
    tx_w[i] = TB_LANES;
    tx_b[i] = 0;
    tx_idx[i] = 0;
    last_sw[i] = tx_first[i];
    ann_v[i] = 0;
    tx_restart[i] = 0;
  endfunction

  // Width of the flit that starts with beat p in cycle cyc. The switch is
  // made if the echo took effect while the block was active, no later than
  // two cycles before the flit's first share cycle, and no exit from active
  // came before that share cycle.
  function void switch_point(int i, const ref phy_vec_t p, input longint cyc);
    int nw;
    longint share;
    bit match, in_time, exited;
    string how;
    if (!ann_v[i] || ann_idx[i] != tx_idx[i]) return;
    ann_v[i] = 0;
    nw = tb_lanes_of(ann_code[i]);
    share = cyc - TB_SHARE_LAG;
    match = echo_v[i] && echo_idx[i] == ann_idx[i] && echo_ep[i] == ann_ep[i];
    in_time = match && echo_eff[i] <= share - 2;
    exited = exit_pend[i] && exit_at[i] < share;
    if (exited) how = $sformatf("the block left active in cycle %0d", exit_at[i]);
    else if (in_time) how = "echo in effect in time";
    else if (match) how = $sformatf("echo in effect in cycle %0d, after %0d", echo_eff[i], share - 2);
    else how = "no echo in effect";
    if (in_time && !exited && nw != tx_w[i]) begin
      st_switches[i]++;
      sw_cycle[i].push_back(cyc);
      sw_lanes[i].push_back(nw);
      if (pend_to[i].size() != 0 && pend_to[i][pend_to[i].size()-1] == NEVER)
        pend_to[i][pend_to[i].size()-1] = cyc;
      rgl_report::info($sformatf(
                       "phy_tx of %s: flit index %0d starts at x%0d in cycle %0d (was x%0d, %s)",
                       inst(
                           i
                       ),
                       tx_idx[i],
                       nw,
                       cyc,
                       tx_w[i],
                       how
                       ));
      tx_w[i] = nw;
      last_sw[i] = cyc;
    end else
      rgl_report::info($sformatf(
                       "phy_tx of %s: no switch to x%0d at flit index %0d in cycle %0d (%s)",
                       inst(
                           i
                       ),
                       nw,
                       tx_idx[i],
                       cyc,
                       how
                       ));
  endfunction

  // BEAT ON phy_tx OF INSTANCE i IN CYCLE cyc; ready is phy_ready then.
  // Returns 1 when the beat completes a flit (then in tx_flit_asm).
  function bit tx_beat_in(int i, const ref phy_vec_t p, input longint cyc, input bit ready);
    if (tx_restart[i] && ready) rise_begin(i, cyc);
    if (tx_b[i] == 0) begin
      switch_point(i, p, cyc);
      tx_first[i] = cyc;
      tx_asm[i]   = '0;
    end
    cur_w[i] = tx_w[i];
    cur_b[i] = tx_b[i];
    for (int l = tx_w[i]; l < TB_LANES; l++)
    if (p[128*l+:128] != 0) begin
      rgl_report::error($sformatf(
                        "phy_tx of %s: lane %0d carries data at x%0d (inactive lanes are zero)",
                        inst(
                            i
                        ),
                        l,
                        tx_w[i]
                        ));
      break;
    end
    if (cont_v[i]) rise_continue(i, p, cyc);
    rgl_flit_codec::beat_to_flit(tx_asm[i], p, tx_w[i], tx_b[i]);
    tx_b[i]++;
    if (tx_b[i] < 16 / tx_w[i]) return 0;
    tx_b[i] = 0;
    if (rise_v[i]) rise_judge(i, cyc);
    tx_flit(i, tx_asm[i], cyc, tx_first[i], tx_w[i]);
    tx_idx[i] = (tx_idx[i] + 1) % TB_FIDX_MOD;
    return 1;
  endfunction

  // FIRST BEAT AFTER phy_ready ROSE, instance i, cycle cyc
  function void rise_begin(int i, longint cyc);
    longint next;
    rise_v[i] = 1;
    rise_at[i] = ready_low_at[i] + 1;
    rise_beat[i] = cyc;
    rise_told[i] = 0;
    cont_v[i] = 0;
    unsent_clear(i);
    if (tx_b[i] != 0) begin
      st_rise_cut[i][widx(tx_w[i])]++;
      rgl_report::info($sformatf(
                       "phy_tx of %s: phy_ready rose in cycle %0d with %0d of %0d beats of the x%0d flit begun in cycle %0d sent",
                       inst(
                           i
                       ),
                       rise_at[i],
                       tx_b[i],
                       16 / tx_w[i],
                       tx_w[i],
                       tx_first[i]
                       ));
      cont_v[i] = 1;
      cont_f[i] = tx_asm[i];
      cont_w[i] = tx_w[i];
      cont_b[i] = tx_b[i];
      cont_nb[i] = tx_b[i];
      cont_first[i] = tx_first[i];
      unsent_t1[i].push_back(tx_first[i] - TB_SHARE_LAG);
      unsent_w[i].push_back(tx_w[i]);
      unsent_nb[i].push_back(tx_b[i]);
      unsent_f[i].push_back(tx_asm[i]);
    end
    for (next = tx_first[i] + 16 / tx_w[i]; next - TB_SHARE_LAG < rise_at[i]; next += 16 / tx_w[i])
    begin
      unsent_t1[i].push_back(next - TB_SHARE_LAG);
      unsent_w[i].push_back(tx_w[i]);
      unsent_nb[i].push_back(0);
      unsent_f[i].push_back('0);
    end
    framing_restart(i, "phy_ready rose");
  endfunction

  // the beats after the rise taken as the rest of the unfinished flit; a
  // good CRC then shows that they were
  function void rise_continue(int i, const ref phy_vec_t p, input longint cyc);
    flit_t g;
    rgl_flit_codec::beat_to_flit(cont_f[i], p, cont_w[i], cont_b[i]);
    cont_b[i]++;
    if (cont_b[i] < 16 / cont_w[i]) return;
    cont_v[i] = 0;
    g = rgl_flit_codec::protect(cont_f[i]);
    if (g[2047:1936] != cont_f[i][2047:1936]) return;
    rise_told[i] = 1;
    rgl_report::error($sformatf(
                      "phy_tx of %s: beats %0d to %0d of the x%0d flit begun in cycle %0d are sent in cycles %0d to %0d, after phy_ready rose in cycle %0d; the first beat after the rise must be beat 0 of a fresh flit",
                      inst(
                          i
                      ),
                      cont_nb[i],
                      16 / cont_w[i] - 1,
                      cont_w[i],
                      cont_first[i],
                      rise_beat[i],
                      cyc,
                      rise_at[i]
                      ));
  endfunction

  // the first flit framed after the rise, last beat in cycle cyc
  function void rise_judge(int i, longint cyc);
    flit_t g;
    rise_v[i] = 0;
    st_rise_checked[i]++;
    g = rgl_flit_codec::protect(tx_asm[i]);
    if (g[2047:1936] == tx_asm[i][2047:1936] || rise_told[i]) return;
    rgl_report::error($sformatf(
                      "phy_tx of %s: the beat in cycle %0d, the first after phy_ready rose in cycle %0d, is not beat 0 of a flit: the x%0d flit framed from it (last beat in cycle %0d) fails its CRC and parity%s",
                      inst(
                          i
                      ),
                      rise_beat[i],
                      rise_at[i],
                      tx_w[i],
                      cyc,
                      cont_v[i] ? $sformatf(
                          "; beats 0 to %0d of the x%0d flit begun in cycle %0d were sent before the rise",
                          cont_nb[i] - 1,
                          cont_w[i],
                          cont_first[i]
                      ) : ""
                      ));
  endfunction

  // The first slot unsent at a rise whose placement the new flit f fits,
  // the payload bytes of any beats sent included; -1 if none.
  function int unsent_find(int d, const ref flit_t f);
    int n;
    for (int k = 0; k < unsent_t1[d].size(); k++) begin
      n = 16 * unsent_w[d][k] * unsent_nb[d][k];
      if (n > `RGL_LP_BYTE) n = `RGL_LP_BYTE;
      n = 8 * n;
      if (((f ^ unsent_f[d][k]) & ((flit_t'(1) << n) - 1)) == 0 &&
          plan_fits(d, f, unsent_t1[d][k], unsent_w[d][k]))
        return k;
    end
    return -1;
  endfunction

  function void unsent_clear(int d);
    unsent_t1[d].delete();
    unsent_w[d].delete();
    unsent_nb[d].delete();
    unsent_f[d].delete();
  endfunction

  // the new flit f holds exactly what the placement rule puts in the slot
  // whose first share cycle is t1 at w lanes
  function bit plan_fits(int d, const ref flit_t f, input longint t1, input int w);
    int pos[$];
    bit used[TB_PAY_WORDS];
    bit [31:0] mask;
    rgl_lp_t lp;
    lp = rgl_flit_codec::lp(f);
    if (lp.count != plan(d, t1, w, pos)) return 0;
    foreach (used[k]) used[k] = 0;
    for (int k = 0; k < pos.size(); k++) begin
      mask = q_pfx[d][k] ? ~(32'h1 << `RGL_PFX_POOL) : 32'hffff_ffff;
      if ((f[32*pos[k]+:32] & mask) != (q_w[d][k] & mask)) return 0;
      used[pos[k]] = 1;
    end
    for (int fw = 0; fw < TB_PAY_WORDS; fw++) if (!used[fw] && f[32*fw+:32] != 0) return 0;
    return 1;
  endfunction

  // L0p messages sent by instance i in a flit with index idx at w lanes
  function void tx_l0p(int i, const ref rgl_lp_t lp, input longint cyc, input int w);
    bit [21:0] m;
    int want;
    m = lp.msg;
    if (m[`RGL_MSG_KIND] != `RGL_KIND_CTRL || m[`RGL_MSG_SUB] != `RGL_SUB_L0P) return;
    l0p_sent[i].push_back(m);
    l0p_sent_cycle[i].push_back(cyc);
    l0p_sent_index[i].push_back(tx_idx[i]);
    if (m[`RGL_L0P_OP] == `RGL_L0P_OP_WAKE) wake_sent_at[i] = cyc;
    if (m[`RGL_L0P_OP] != `RGL_L0P_OP_ANNOUNCE) return;
    // a growth is announced only after wake-ready was both sent and received
    if (tb_lanes_of(
            m[`RGL_L0P_WIDTH]
        ) > tx_w[i] &&
            (wake_sent_at[i] < last_sw[i] || wake_rcvd_at[i] < last_sw[i] || wake_rcvd_at[i] > cyc))
      rgl_report::error($sformatf(
                        "phy_tx of %s: growth to x%0d announced in cycle %0d, wake-ready sent in %0d and received in %0d (both needed since %0d)",
                        inst(
                            i
                        ),
                        tb_lanes_of(
                            m[`RGL_L0P_WIDTH]
                        ),
                        cyc,
                        wake_sent_at[i],
                        wake_rcvd_at[i],
                        last_sw[i]
                        ));
    want = (tx_idx[i] + 256 / (16 / w)) % TB_FIDX_MOD;
    if (m[`RGL_L0P_INDEX] != want)
      rgl_report::error($sformatf(
                        "phy_tx of %s: announcement in flit index %0d at x%0d names index %0d, expected %0d (lead 256/B)",
                        inst(
                            i
                        ),
                        tx_idx[i],
                        w,
                        m[`RGL_L0P_INDEX],
                        want
                        ));
    // the change is pending from the first announcement's link payload on
    if (pend_to[i].size() == 0 || pend_to[i][pend_to[i].size()-1] != NEVER) begin
      pend_from[i].push_back((w == 1 ? cyc - 1 : cyc) - TB_SHARE_LAG + 2);
      pend_to[i].push_back(NEVER);
    end
    ann_v[i] = 1;
    ann_idx[i] = m[`RGL_L0P_INDEX];
    ann_code[i] = m[`RGL_L0P_WIDTH];
    ann_ep[i] = m[`RGL_L0P_EPOCH];
    st_announces[i]++;
  endfunction

  // FLIT ON phy_tx OF INSTANCE d, first beat in cycle first, last in cyc
  function bit nop_run(int i, longint from, longint to);
    for (longint c = from; c <= to; c++) if (!nop_hist[i][c%4096]) return 0;
    return 1;
  endfunction

  function void tx_flit(int d, const ref flit_t f, input longint cyc, input longint first,
                        input int w);
    flit_t   g;
    rgl_lp_t lp;
    int exp_n, n, bad_words, sh;
    int pos[$];
    bit used[TB_PAY_WORDS];
    longint t1, formed;
    string who;
    lp = rgl_flit_codec::lp(f);
    // the link payload is formed two cycles after the share cycle of the
    // beat carrying byte 236 (beat 14 at x1, else the last)
    formed = (w == 1 ? cyc - 1 : cyc) - TB_SHARE_LAG + 2;
    last_tx_new[d] = 0;
    last_tx_mid[d] = 0;
    last_tx_pfx[d] = -1;
    who = $sformatf("phy_tx of %s", inst(d));
    t1 = first - TB_SHARE_LAG;  // first share cycle of the slot

    if (check_fec) begin
      g = rgl_flit_codec::protect(f);
      if (g[2047:1936] != f[2047:1936])
        rgl_report::error($sformatf(
                          "%s: CRC/FEC bytes 242..255 of flit (count %0d seq %0d) are %h, expected %h",
                          who,
                          lp.count,
                          lp.seq,
                          f[2047:1936],
                          g[2047:1936]
                          ));
    end

    if (lp.count == `RGL_COUNT_INIT) begin
      st_tx_init[d]++;
      if (lp.seq != 0 || lp.ack != 0)
        rgl_report::error(
            $sformatf("%s: init flit with sequence %0d and ack %0d (must be 0)", who, lp.seq, lp.ack
            ));
      if (lp.msg[`RGL_MSG_KIND] != `RGL_KIND_CTRL || lp.msg[`RGL_MSG_SUB] != `RGL_SUB_INIT)
        rgl_report::error($sformatf(
                          "%s: init flit carries message %h, not an init message", who, lp.msg));
      // the payload region of an init flit is not specified
      if (tx_state[d] == TXS_ACTIVE) begin
        if (!exit_pend[d]) begin_exit(d, last_formed[d] + 1, formed, "init flit on phy_tx");
        else if (formed < exit_at[d])
          rgl_report::error($sformatf(
                            "%s: init flit whose link payload was formed in cycle %0d, before the exit from active in cycle %0d",
                            who,
                            formed,
                            exit_at[d]
                            ));
        end_exit(d);
      end
      tx_state[d]  = TXS_INIT;
      seen_init[d] = 1;
      return;
    end
    if (lp.count > TB_PAY_WORDS) begin
      rgl_report::error($sformatf("%s: reserved used-word count %0d", who, lp.count));
      return;
    end
    if (tx_state[d] == TXS_ACTIVE && exit_pend[d] && formed >= exit_at[d])
      rgl_report::error($sformatf(
                        "%s: non-init flit (count %0d, sequence %0d) whose link payload was formed in cycle %0d, at or after the exit from active in cycle %0d",
                        who,
                        lp.count,
                        lp.seq,
                        formed,
                        exit_at[d]
                        ));
    if (tx_state[d] != TXS_ACTIVE) enter_active(d, cyc);
    last_formed[d] = formed;
    if (!exit_pend[d]) check_update(d, lp.msg, formed, who);
    tx_l0p(d, lp, cyc, w);
    msg_rules(d, lp, formed, cyc, who);
    if (lp.msg[`RGL_MSG_KIND] == `RGL_KIND_CTRL && lp.msg[`RGL_MSG_SUB] == `RGL_SUB_NAK) begin
      st_tx_naks[d]++;
      if (lp.msg[`RGL_NAK_GBN]) st_tx_gbn_naks[d]++;
    end
    if (lp.msg[`RGL_MSG_KIND] == `RGL_KIND_HELD) st_tx_held_msgs[d]++;
    begin
      int lag;
      lag = (rx_last_seq[1-d] + 1 - lp.ack + TB_SEQ_MOD) % TB_SEQ_MOD;
      if (lag < `RGL_SEQ_HALF) begin
        st_ack_lag_sum[1-d] += lag;
        st_ack_lag_n[1-d]++;
        if (lag > st_ack_lag_max[1-d]) st_ack_lag_max[1-d] = lag;
      end
    end

    exp_n = plan(d, t1, w, pos);

    // NOP
    if (lp.count == 0) begin
      st_tx_nop[d]++;
      for (longint c = first; c <= cyc; c++) nop_hist[d][c%4096] = 1;
      if (lp.seq != 0) rgl_report::error($sformatf("%s: NOP flit with sequence %0d", who, lp.seq));
      for (int fw = 0; fw < TB_PAY_WORDS; fw++)
      if (f[32*fw+:32] != 0) begin
        rgl_report::error($sformatf("%s: NOP flit with non-zero word %0d", who, fw));
        break;
      end
      if (!strict && exp_n > 0) nop_window_check(d, t1, pos.size(), who);
      if (strict && exp_n > 0) begin
        rgl_report::error($sformatf(
                          "%s: NOP sent while %0d words were queued for its slot (share cycle %0d)%s",
                          who,
                          pos.size(),
                          t1,
                          late_note(
                              d, 0, t1
                          )
                          ));
      end
      return;
    end

    // RESEND
    if (lp.seq != tx_next_seq[d]) begin
      st_tx_resend[d]++;
      st_tx_resend_since_reset[d]++;
      if (strict)
        rgl_report::error($sformatf(
                          "%s: payload flit with sequence %0d, the next new one is %0d",
                          who,
                          lp.seq,
                          tx_next_seq[d]
                          ));
      check_resend(d, f, lp, who, t1);
      return;
    end

    // NEW FLIT: placement rule. A new flit of a slot left unsent at a rise
    // of phy_ready is resent with the placement of that slot.
    if (unsent_t1[d].size() != 0) begin
      int k;
      bit own;
      own = plan_fits(d, f, t1, w);
      k = own ? 0 : unsent_find(d, f);
      if (!own && k >= 0) begin
        rgl_report::info($sformatf(
                         "%s: flit seq %0d is the resend of a new x%0d flit of the slot from share cycle %0d, %0d of its beats sent before phy_ready rose",
                         who,
                         lp.seq,
                         unsent_w[d][k],
                         unsent_t1[d][k],
                         unsent_nb[d][k]
                         ));
        t1 = unsent_t1[d][k];
        w = unsent_w[d][k];
        exp_n = plan(d, t1, w, pos);
      end
      if (k < 0) unsent_clear(d);
      else for (int j = 0; j <= k; j++) begin
        void'(unsent_t1[d].pop_front());
        void'(unsent_w[d].pop_front());
        void'(unsent_nb[d].pop_front());
        void'(unsent_f[d].pop_front());
      end
    end
    st_tx_new[d]++;
    st_tx_new_since_reset[d]++;
    st_tx_new_width[d][widx(w)]++;
    fi_wi[d][lp.seq] = widx(w);
    last_tx_new[d]   = 1;
    last_tx_mid[d]   = 1;
    window_check(d, lp.seq, t1, who);
    tx_acked_at[d][lp.seq] = -1;
    fi_pay[d][lp.seq] = f[1887:0];
    fi_count[d][lp.seq] = lp.count;
    fi_sent[d][lp.seq] = 1;
    resend_cnt[d][lp.seq] = 0;
    if (lp.count != exp_n) begin
      if (lp.count < exp_n)
        rgl_report::error($sformatf(
                          "%s: flit seq %0d at x%0d holds %0d words, the placement rule gives %0d (share cycle %0d)%s",
                          who,
                          lp.seq,
                          w,
                          lp.count,
                          exp_n,
                          t1,
                          late_note(
                              d, pos.size(), t1
                          )
                          ));
      else
        rgl_report::error($sformatf(
                          "%s: flit seq %0d at x%0d holds %0d words but the placement rule gives %0d from the words accepted by cycle %0d (Tx latency below %0d)",
                          who,
                          lp.seq,
                          w,
                          lp.count,
                          exp_n,
                          t1 - 1,
                          TB_TX_LATENCY
                          ));
    end
    n = pos.size();
    bad_words = 0;
    fi_body[d][lp.seq] = 0;
    foreach (used[k]) used[k] = 0;
    for (int k = 0; k < n; k++) begin
      bit [31:0] got, want, mask;
      int fw;
      fw = pos[k];
      used[fw] = 1;
      got = f[32*fw+:32];
      want = q_w[d][k];
      mask = q_pfx[d][k] ? ~(32'h1 << `RGL_PFX_POOL) : 32'hffff_ffff;
      if ((got & mask) != (want & mask)) begin
        if (bad_words < 3)
          rgl_report::error($sformatf(
                            "%s: flit seq %0d word %0d is %h, expected %h (%s of %s)",
                            who,
                            lp.seq,
                            fw,
                            got,
                            want,
                            q_pfx[d][k] ? "prefix" : $sformatf(
                                "body word %0d", q_off[d][k]
                            ),
                            q_pkt[d][k].describe()
                            ));
        bad_words++;
      end
      if (q_pfx[d][k]) last_tx_mid[d] = 0;
      if (q_pfx[d][k] && last_tx_pfx[d] < 0) last_tx_pfx[d] = fw;
      if (q_pfx[d][k]) begin
        if (got[`RGL_PFX_POOL] && q_pkt[d][k].cls == `RGL_CLASS_NP)
          rgl_report::error($sformatf(
                            "%s: non-posted %s uses the shared pool", who, q_pkt[d][k].describe()));
        // placed in the share cycle after its acceptance: exact Tx latency
        sh = fw / (4 * w);
        if (q_acc[d][k] == t1 + sh - 1) begin
          st_on_accept[d]++;
          st_on_accept_w[d][widx(w)]++;
        end else st_queued[d]++;
        charge(d, got, q_pkt[d][k], q_acc[d][k], who);
      end else if (!fi_body[d][lp.seq]) begin
        fi_body[d][lp.seq] = 1;
        fi_pkt[d][lp.seq]  = q_pkt[d][k];
        fi_off[d][lp.seq]  = q_off[d][k];
      end
    end
    // padding inside the count and the unused words are zero
    for (int fw = 0; fw < TB_PAY_WORDS; fw++)
    if (!used[fw] && f[32*fw+:32] != 0) begin
      rgl_report::error($sformatf(
                        "%s: flit seq %0d has non-zero %s word %0d",
                        who,
                        lp.seq,
                        fw < lp.count ? "padding" : "unused",
                        fw
                        ));
      break;
    end
    if (n > 0) tx_open[d] = open_after(d, n - 1);
    for (int k = 0; k < n; k++) begin
      void'(q_w[d].pop_front());
      void'(q_pfx[d].pop_front());
      void'(q_pkt[d].pop_front());
      void'(q_off[d].pop_front());
      void'(q_acc[d].pop_front());
    end
    tx_next_seq[d] = (tx_next_seq[d] + 1) % TB_SEQ_MOD;
  endfunction

  // a resend carries the payload region and count first sent with its number
  function void check_resend(int d, const ref flit_t f, input rgl_lp_t lp, input string who,
                             input longint t1);
    int dst;
    if (tx_acked_at[d][lp.seq] >= 0 && tx_acked_at[d][lp.seq] <= t1 - ACK_MARGIN && !lp_blind(1-d))
      rgl_report::error($sformatf(
                        "%s: resend of sequence %0d in share cycle %0d, acknowledged in cycle %0d",
                        who,
                        lp.seq,
                        t1,
                        tx_acked_at[d][lp.seq]
                        ));
    dst = (tx_next_seq[d] - lp.seq + TB_SEQ_MOD) % TB_SEQ_MOD;
    if (!fi_sent[d][lp.seq] || dst == 0 || dst >= `RGL_SEQ_HALF) begin
      rgl_report::error($sformatf(
                        "%s: resend of sequence %0d, which is not in the window (next new %0d)",
                        who,
                        lp.seq,
                        tx_next_seq[d]
                        ));
      return;
    end
    if (lp.count != fi_count[d][lp.seq])
      rgl_report::error($sformatf(
                        "%s: resend of sequence %0d has count %0d, first sent with %0d",
                        who,
                        lp.seq,
                        lp.count,
                        fi_count[d][lp.seq]
                        ));
    else if (f[1887:0] != fi_pay[d][lp.seq])
      rgl_report::error($sformatf(
                        "%s: resend of sequence %0d has a payload region that differs from the first copy",
                        who,
                        lp.seq
                        ));
    if (last_resend_seq[d] == TB_SEQ_MOD - 1 && lp.seq == 0) begin
      st_wrap_resends[d]++;
      rgl_report::info($sformatf("%s: resends run from 1023 on to 0", who));
    end
    last_resend_seq[d] = lp.seq;
    resend_cnt[d][lp.seq]++;
    resend_total[d][lp.seq]++;
  endfunction

  // the row of a new flit is free in its share cycle: the flit one row
  // count earlier is acknowledged, or was read for a resend (side store)
  function void window_check(int d, int s, longint t1, string who);
    int prev;
    prev = (s - HOLD_SLOTS + TB_SEQ_MOD) % TB_SEQ_MOD;
    if (fi_sent[d][prev] && (tx_acked_at[d][prev] < 0 || tx_acked_at[d][prev] > t1) &&
        resend_cnt[d][prev] == 0)
      rgl_report::error($sformatf(
                        "%s: new flit %0d in share cycle %0d while the row of flit %0d is in use (acknowledged in cycle %0d)",
                        who,
                        s,
                        t1,
                        prev,
                        tx_acked_at[d][prev]
                        ));
    if ((s - tx_oldest[d] + TB_SEQ_MOD) % TB_SEQ_MOD >= `RGL_SEQ_HALF)
      rgl_report::error($sformatf(
                        "%s: new flit %0d with the oldest unacknowledged at %0d (span of 512 or more)",
                        who,
                        s,
                        tx_oldest[d]
                        ));
  endfunction

  // A NOP while words wait: only a full window explains it, because a
  // pending resend would have taken the slot.
  function void nop_window_check(int d, longint t1, int a, string who);
    int prev;
    bit row_free, span_ok;
    prev = (tx_next_seq[d] - HOLD_SLOTS + TB_SEQ_MOD) % TB_SEQ_MOD;
    // a resent flit that is not acknowledged may still hold its row, as the
    // side store has only two entries
    row_free = !fi_sent[d][prev] ||
        (tx_acked_at[d][prev] >= 0 && tx_acked_at[d][prev] <= t1 - ACK_MARGIN);
    span_ok = (tx_next_seq[d] - tx_oldest[d] + TB_SEQ_MOD) % TB_SEQ_MOD < `RGL_SEQ_HALF - 1;
    if (row_free && span_ok && !lp_blind(1-d))
      rgl_report::error($sformatf(
                        "%s: NOP in share cycle %0d while %0d words wait and the window is open (row of flit %0d acknowledged in cycle %0d, oldest unacknowledged %0d, next %0d)",
                        who,
                        t1,
                        a,
                        prev,
                        tx_acked_at[d][prev],
                        tx_oldest[d],
                        tx_next_seq[d]
                        ));
    else st_nop_window_full[d]++;
  endfunction

  // the receive sequence of direction d is not followed for the counters
  function bit rx_lost(int d);
    return rx_unsync[d] || rx_loose[d];
  endfunction

  function bit lp_blind(int x);
    return lp_unseen[x] || rgl_report::now <= lp_unseen_until[x];
  endfunction

  // cumulative acknowledgement a for the flits of sender s, in effect in e
  function void tx_ack(int s, int a, longint e);
    int span, k, q;
    span = (tx_next_seq[s] - tx_oldest[s] + TB_SEQ_MOD) % TB_SEQ_MOD;
    k = (a - tx_oldest[s] + TB_SEQ_MOD) % TB_SEQ_MOD;
    if (k > span) return;
    for (int j = 0; j < k; j++) begin
      q = (tx_oldest[s] + j) % TB_SEQ_MOD;
      if (tx_acked_at[s][q] < 0) tx_acked_at[s][q] = e;
    end
    tx_oldest[s] = a;
    while (tx_oldest[s] != tx_next_seq[s] && tx_acked_at[s][tx_oldest[s]] >= 0)
    tx_oldest[s] = (tx_oldest[s] + 1) % TB_SEQ_MOD;
  endfunction

  // held range (missing m, highest h) for the flits of sender s
  function void tx_held(int s, int m, int h, longint e);
    int span, km, kh, q;
    span = (tx_next_seq[s] - tx_oldest[s] + TB_SEQ_MOD) % TB_SEQ_MOD;
    km   = (m - tx_oldest[s] + TB_SEQ_MOD) % TB_SEQ_MOD;
    kh   = (h - tx_oldest[s] + TB_SEQ_MOD) % TB_SEQ_MOD;
    if (km > span || kh >= span || kh < km) return;
    for (int j = km + 1; j <= kh; j++) begin
      q = (tx_oldest[s] + j) % TB_SEQ_MOD;
      if (tx_acked_at[s][q] < 0) tx_acked_at[s][q] = e;
    end
  endfunction

  function bit [15:0] limit_at(int d, int sel, longint t);
    bit [15:0] l;
    l = 0;
    for (int k = 0; k < cr_eff[d][sel].size(); k++)
    if (cr_eff[d][sel][k] <= t) l = cr_lim[d][sel][k];
    return l;
  endfunction

  // charge of a placed prefix against the limit in force when it was accepted
  function void charge(int d, bit [31:0] pfx, rgl_packet p, longint t0, string who);
    int pool, sel;
    bit [15:0] l;
    pool = pfx[`RGL_PFX_POOL] ? 3 : int'(pfx[`RGL_PFX_CLASS]);
    p.pool = pool;
    for (int data = 0; data < 2; data++) begin
      sel = 2 * pool + data;
      cr_used[d][sel] = cr_used[d][sel] + (data ? 16'(p.len) : 16'd1);
      l = limit_at(d, sel, t0);
      st_credit_checks[d]++;
      if (16'(l - cr_used[d][sel]) >= 16'h8000)
        rgl_report::error($sformatf(
                          "%s: %s takes %s credit of pool %0d past its limit (consumed %0d, limit %0d when accepted)",
                          who,
                          p.describe(),
                          data ? "data" : "header",
                          pool,
                          cr_used[d][sel],
                          l
                          ));
    end
  endfunction

  // credit update carried by a good non-init flit into instance r
  function void credit_update(int r, bit [21:0] msg, longint r0);
    int sel;
    if (msg[`RGL_MSG_KIND] != `RGL_KIND_CREDIT) return;
    sel = msg[`RGL_CREDIT_SEL];
    if (tx_state[r] != TXS_ACTIVE) begin
      cb_r0[r].push_back(r0);
      cb_sel[r].push_back(sel);
      cb_lim[r].push_back(msg[`RGL_CREDIT_LIMIT]);
      if (cb_r0[r].size() > 32) begin
        void'(cb_r0[r].pop_front());
        void'(cb_sel[r].pop_front());
        void'(cb_lim[r].pop_front());
      end
      return;
    end
    while (cr_eff[r][sel].size() > 1 && cr_eff[r][sel][1] < r0 - 4000) begin
      void'(cr_eff[r][sel].pop_front());
      void'(cr_lim[r][sel].pop_front());
    end
    cr_eff[r][sel].push_back(r0 + 4);
    cr_lim[r][sel].push_back(msg[`RGL_CREDIT_LIMIT]);
    st_credit_updates[r]++;
    if (cr_eff[r][sel].size() <= 2)
      rgl_report::debug($sformatf(
                        "%s receives credit update select %0d limit %0d (arrived %0d)",
                        inst(
                            r
                        ),
                        sel,
                        msg[`RGL_CREDIT_LIMIT],
                        r0
                        ));
  endfunction

  // name the packets that the rule placed but the flit left out
  function string late_note(int d, int from, longint t1);
    string s;
    s = "";
    for (int w = from; w < q_w[d].size() && w <= TB_PAY_WORDS; w++) begin
      if (q_acc[d][w] > t1 - 1) break;
      if (q_pfx[d][w] && q_acc[d][w] == t1 - 1) begin
        s = $sformatf(
            "; %s was accepted in cycle %0d and must leave in cycle %0d",
            q_pkt[d][w].describe(),
            q_acc[d][w],
            q_acc[d][w] + TB_TX_LATENCY
        );
        break;
      end
    end
    return s;
  endfunction

  // REGISTER WRITES SEEN ON APB, instance i, cycle cyc
  function void reg_write(int i, bit [11:0] addr, bit [31:0] data, bit [3:0] strb, longint cyc);
    bit [15:0] v;
    if (addr[11:2] == `RGL_REG_HELD_REPEAT >> 2 && strb[0]) begin
      held_repeat[i] = data[7:0];
      hr_write_at[i] = cyc;
    end
    if (addr[11:2] == `RGL_REG_HOLD_ROOM >> 2 && strb[1:0] != 0) begin
      v = 16'(hold_room[i]);
      if (strb[0]) v[7:0] = data[7:0];
      if (strb[1]) v[8] = data[8];
      hold_room[i] = v[8:0];
    end
    if (addr[11:2] == `RGL_REG_NAK_RETRY >> 2 && strb[1:0] != 0) begin
      v = 16'(nak_retry[i]);
      if (strb[0]) v[7:0] = data[7:0];
      if (strb[1]) v[15:8] = data[15:8];
      nak_retry_prev[i] = nak_retry[i];
      nak_retry[i] = v;
      nr_write_at[i] = cyc;
    end
  endfunction

  function void msg_regs_reset(int i);
    hold_room[i] = `RGL_DEF_HOLD_ROOM;
    held_repeat[i] = `RGL_DEF_HELD_REPEAT;
    nak_retry[i] = `RGL_DEF_NAK_RETRY;
    nak_retry_prev[i] = `RGL_DEF_NAK_RETRY;
    hr_write_at[i] = rgl_report::now;
    nr_write_at[i] = rgl_report::now;
  endfunction

  // c missing and c + 1 held in direction d, after the arrivals up to cyc
  function void hr_track(int d, longint cyc);
    bit on;
    on = !rx_unsync[d] && !rx_cut[d] && rx_held[d][(rx_exp_seq[d]+1)%TB_SEQ_MOD];
    if (!on) hr_since[d] = -1;
    else if (hr_since[d] < 0) hr_since[d] = cyc;
  endfunction

  // both ends active and followed by the model for direction d
  function bit msg_followed(int i, int d, longint c);
    return is_active(i, c) && !exit_pend[i] && tx_state[d] == TXS_ACTIVE && !exit_pend[d] &&
        !recovering[0] && !recovering[1] && !lp_blind(d) && !rx_unsync[d] && !rx_cut[d] &&
        !rx_msg_lost[d];
  endfunction

  // a nak retry expiry of the receiver of d may fall in (from, to]: a stretch
  // of n - MSG_SETTLE cycles without a delivery in the model that ends after
  // from - MSG_SETTLE and starts by to - n + MSG_SETTLE
  function bit retry_possible(int d, longint from, longint to, int n, output longint last);
    longint b;
    last = -1;
    b = NEVER;
    for (int k = del_cyc[d].size() - 1; k >= 0; k--) begin
      longint a;
      a = del_cyc[d][k];
      if (a > to) begin
        b = a;
        continue;
      end
      if (last < 0) last = a;
      if (a + n - MSG_SETTLE <= to && b + MSG_SETTLE > from && b - a >= n - 2 * MSG_SETTLE)
        return 1;
      if (a + MSG_SETTLE <= from) return 0;
      b = a;
    end
    // no delivery recorded before: the count may have run from any earlier cycle
    return 1;
  endfunction

  // a drop in direction d while the receiver's go-back-N nak is outstanding
  // and a nak it formed for the drop would be judged early
  function void gbn_drop(int d, longint cyc);
    int i;
    longint last;
    i = 1 - d;
    if (gbn_v[i] && gbn_epoch[i] == msg_epoch && got_at[d][gbn_num[i]] < gbn_formed[i] - 64 &&
        nak_retry[i] > 2 * MSG_SETTLE &&
        !retry_possible(d, gbn_formed[i], cyc + 2 * MSG_SETTLE, nak_retry[i], last))
      st_gbn_drops[d]++;
  endfunction

  // a non-init flit of instance i for direction d = 1 - i, link payload
  // formed in f, last beat in cyc
  function void msg_rules(int i, const ref rgl_lp_t lp, input longint f, input longint cyc,
                          input string who);
    int d, hr, n;
    bit held, nak, first;
    longint t0, last;
    d = 1 - i;
    held = lp.msg[`RGL_MSG_KIND] == `RGL_KIND_HELD;
    nak = lp.msg[`RGL_MSG_KIND] == `RGL_KIND_CTRL && lp.msg[`RGL_MSG_SUB] == `RGL_SUB_NAK;
    first = lp.msg[`RGL_MSG_KIND] == `RGL_KIND_CTRL && lp.msg[`RGL_MSG_SUB] == `RGL_SUB_INIT;

    if (rx_msg_lost[d] && rx_held_n[d] == 0 &&
        f > rx_release_until[d] + RELEASE_MARGIN + REL_LAG_MARGIN * RELEASE_CYCLES &&
        lp.ack == 10'(rx_exp_seq[d])) begin
      rx_msg_lost[d] = 0;
      hr_since[d] = -1;
      gbn_epoch[i] = -1;
      held_epoch[i] = -1;
    end
    if (msg_trace)
      $display("TRACE %s sent %0d formed %0d ack %0d message %h, c %0d since %0d", who, cyc, f,
               lp.ack, lp.msg, rx_exp_seq[d], hr_since[d]);
    // HELD-RANGE REPEAT
    t0 = held_sent[i];
    hr = held_repeat[i];
    if (held) begin
      held_sent[i]  = cyc;
      held_epoch[i] = msg_epoch;
    end else if (!nak && !first && t0 >= 0 && hr > 0 && cyc >= t0 + hr && hr_reported[i] != t0 &&
                 held_epoch[i] == msg_epoch && hr_write_at[i] + 4 < t0 && ready_low_any < t0 &&
                 hr_since[d] >= 0 && hr_since[d] <= t0 && hr_since[d] + MSG_SETTLE <= f &&
                 msg_followed(i, d, f)) begin
      st_hr_judged[i]++;
      if (hr_jump_at[d] >= 0 && f - hr_jump_at[d] <= 64) st_hr_jump_judged[i]++;
      hr_reported[i] = t0;
      st_hr_missed[i]++;
      rgl_report::error($sformatf(
                        "%s: flit sent in cycle %0d (link payload formed in cycle %0d, message %h, acknowledgement %0d) carries no held range; expected one, as the last was sent in cycle %0d with HELD_REPEAT %0d and the receiver has had %0d missing and %0d held since cycle %0d%s",
                        who,
                        cyc,
                        f,
                        lp.msg,
                        lp.ack,
                        t0,
                        hr,
                        rx_exp_seq[d],
                        (rx_exp_seq[d] + 1) % TB_SEQ_MOD,
                        hr_since[d],
                        hr_jump_at[d] >= 0 && f - hr_jump_at[d] <= 64 ? $sformatf(
                            " (c moved onto this gap in cycle %0d)", hr_jump_at[d]) : ""
                        ));
    end
    // a held range in time counts as judged once its due flit is reached
    if (held && t0 >= 0 && hr > 0 && cyc >= t0 + hr && held_epoch[i] == msg_epoch &&
        hr_write_at[i] + 4 < t0 && ready_low_any < t0 && hr_since[d] >= 0 && hr_since[d] <= t0 &&
        hr_since[d] + MSG_SETTLE <= f && msg_followed(i, d, f)) begin
      st_hr_judged[i]++;
      if (hr_jump_at[d] >= 0 && f - hr_jump_at[d] <= 64) st_hr_jump_judged[i]++;
    end

    // GO-BACK-N NAK WHILE ONE IS OUTSTANDING
    if (!nak || !lp.msg[`RGL_NAK_GBN]) return;
    if (gbn_v[i] && gbn_epoch[i] == msg_epoch && msg_followed(i, d, f)) begin
      n = nak_retry[i];
      if (nr_write_at[i] >= gbn_formed[i] - 65536 - MSG_SETTLE && nak_retry_prev[i] < n)
        n = nak_retry_prev[i];
      if (n > 2 * MSG_SETTLE) begin
        bit outstanding, due;
        outstanding = got_at[d][gbn_num[i]] < gbn_formed[i] - 64;
        due = retry_possible(d, gbn_formed[i], f, n, last);
        st_gbn_judged[i]++;
        if (outstanding && !due) begin
          st_gbn_early[i]++;
          rgl_report::error($sformatf(
                            "%s: go-back-N nak of %0d sent in cycle %0d (link payload formed in cycle %0d) while the go-back-N nak of %0d, formed in cycle %0d, is outstanding; expected none, as %0d is neither held nor delivered and the nak retry cannot have expired (NAK_RETRY %0d, the model's last delivery in cycle %0d, commit point %0d)",
                            who,
                            lp.msg[`RGL_NAK_SEQ],
                            cyc,
                            f,
                            gbn_num[i],
                            gbn_formed[i],
                            gbn_num[i],
                            n,
                            last,
                            rx_exp_seq[d]
                            ));
        end
      end
    end
    gbn_v[i] = 1;
    gbn_num[i] = lp.msg[`RGL_NAK_SEQ];
    gbn_formed[i] = f;
    gbn_epoch[i] = msg_followed(i, d, f) ? msg_epoch : -1;
  endfunction

  // BEAT ARRIVING ON phy_rx, direction d, sent as beat b at w lanes
  function void rx_beat_in(int d, const ref phy_vec_t p, input int w, input int b,
                           input longint cyc);
    if (b != rx_nb[d]) begin
      rx_nb[d] = 0;
      if (b != 0) return;
    end
    if (b == 0) rx_first[d] = cyc;
    rgl_flit_codec::beat_to_flit(rx_asm[d], p, w, b);
    rx_nb[d] = b + 1;
    if (rx_nb[d] < 16 / w) return;
    rx_nb[d] = 0;
    rx_flit(d, rx_asm[d], cyc);
  endfunction

  // FLIT ARRIVING ON phy_rx, last beat in cycle cyc
  function void rx_flit(int d, flit_t f, input longint cyc);
    rgl_lp_t lp;
    int ncorr, r;
    bit good;
    r = 1 - d;
    st_rx_arrivals[d]++;
    good = rgl_flit_codec::decode(f, ncorr);
    if (!good) begin
      st_rx_bad[d]++;
      if (tx_state[r] == TXS_ACTIVE) st_rx_bad_active[d]++;
      if (strict)
        rgl_report::error($sformatf("phy_rx of %s: bad flit in a run without errors", inst(r)));
      return;
    end
    st_rx_good[d]++;
    if (ncorr != 0) st_rx_corrected[d]++;
    if (ncorr != 0 && tx_state[r] == TXS_ACTIVE) st_rx_corrected_active[d]++;
    lp = rgl_flit_codec::lp(f);
    if (lp.count <= TB_PAY_WORDS && lp.msg[`RGL_MSG_KIND] == `RGL_KIND_CTRL &&
        lp.msg[`RGL_MSG_SUB] == `RGL_SUB_L0P) begin
      l0p_rcvd[r].push_back(lp.msg);
      l0p_rcvd_cycle[r].push_back(cyc + 4);
      if (lp.msg[`RGL_L0P_OP] == `RGL_L0P_OP_WAKE) wake_rcvd_at[r] = cyc + 4;
      // L0p messages are acted on only while active
      if (lp.msg[`RGL_L0P_OP] == `RGL_L0P_OP_ECHO && is_active(r, cyc + 4)) begin
        echo_v[r]   = 1;
        echo_idx[r] = lp.msg[`RGL_L0P_INDEX];
        echo_ep[r]  = lp.msg[`RGL_L0P_EPOCH];
        echo_eff[r] = cyc + 4;
      end
    end
    if (lp.count != `RGL_COUNT_INIT && lp.count <= TB_PAY_WORDS) credit_update(r, lp.msg, cyc);
    if (lp.count != `RGL_COUNT_INIT && lp.count <= TB_PAY_WORDS && tx_state[r] == TXS_ACTIVE) begin
      st_rx_good_active_since_reset[d]++;
      if (lp.msg[`RGL_MSG_KIND] == `RGL_KIND_CTRL && lp.msg[`RGL_MSG_SUB] == `RGL_SUB_NAK)
        st_rx_naks[r]++;
      if (!recovering[r]) begin
        tx_ack(r, lp.ack, cyc + 4);
        if (lp.msg[`RGL_MSG_KIND] == `RGL_KIND_HELD)
          tx_held(r, lp.msg[`RGL_HELD_MISSING], lp.msg[`RGL_HELD_HIGH], cyc + 4);
      end
    end
    if (lp.count == 0 || lp.count > TB_PAY_WORDS) return;
    if (tx_state[r] != TXS_ACTIVE || rx_unsync[d] || rx_cut[d]) return;
    if (strict && lp.seq != rx_exp_seq[d])
      rgl_report::error(
          $sformatf(
          "phy_rx of %s: flit seq %0d arrived, expected %0d", inst(r), lp.seq, rx_exp_seq[d]));
    rx_sequence(d, lp.seq, ncorr != 0, cyc);
    hr_track(d, cyc);
  endfunction

  // RECEIVE SEQUENCER of the specification, for one good payload flit
  function void rx_sequence(int d, int s, bit corrected, longint cyc);
    int dst, hi_dist, free, k;
    bit on_arrival, fills;
    dst = (s - rx_exp_seq[d] + TB_SEQ_MOD) % TB_SEQ_MOD;
    if (dst < `RGL_SEQ_HALF && (s - rx_last_seq[d] + TB_SEQ_MOD) % TB_SEQ_MOD < `RGL_SEQ_HALF)
      rx_last_seq[d] = s;
    if (dst == 0) begin
      on_arrival = rx_held_n[d] == 0 && cyc > rx_release_until[d] + RELEASE_MARGIN;
      // for the HELD counter: an expected flit that goes to its hold slot
      if (rx_held_n[d] != 0) st_rx_slot_sure[d]++;
      else if (!on_arrival) st_rx_slot_maybe[d]++;
      rx_deliver(d, s, cyc, on_arrival, corrected);
      k = 0;
      while (rx_held[d][rx_exp_seq[d]]) begin
        rx_held[d][rx_exp_seq[d]] = 0;
        rx_held_n[d]--;
        rx_deliver(d, rx_exp_seq[d], cyc, 0, 0);
        st_rx_released[d]++;
        k++;
      end
      if (k > 0 && rx_held[d][(rx_exp_seq[d]+1)%TB_SEQ_MOD]) begin
        st_rx_jumps[d]++;
        hr_jump_at[d] = cyc;
        if (msg_trace)
          $display("TRACE phy_rx of %s: %0d fills a gap, c moves onto %0d in cycle %0d", inst(1 - d),
                   s, rx_exp_seq[d], cyc);
      end
      // end of the release backlog at one flit per cycle
      if (k > 0 || !on_arrival)
        rx_release_until[d] = (rx_release_until[d] > cyc ? rx_release_until[d] : cyc) +
            (k + (on_arrival ? 0 : 1)) * RELEASE_CYCLES;
      return;
    end
    if (dst >= `RGL_SEQ_HALF || rx_held[d][s]) begin
      st_rx_dup[d]++;
      return;
    end
    if (dst >= HOLD_SLOTS) begin
      st_rx_drop_new[d]++;
      gbn_drop(d, cyc);
      return;
    end
    if (!rx_msg_lost[d] && cyc <= rx_release_until[d] + RELEASE_SLACK) begin
      int lag;
      lag = rx_release_until[d] + RELEASE_MARGIN > cyc ?
          int'((rx_release_until[d] + RELEASE_MARGIN - cyc) / RELEASE_CYCLES) : 0;
      if (dst + 2 * lag + REL_LAG_MARGIN >= HOLD_SLOTS) begin
        rx_msg_lost[d] = 1;
        rgl_report::info($sformatf(
                         "phy_rx of %s: flit %0d, %0d after the commit point with a release backlog of up to %0d flits, may be past the hold slots; receiver messages not judged until the two agree",
                         inst(
                             1 - d
                         ),
                         s,
                         dst,
                         2 * lag + REL_LAG_MARGIN
                         ));
      end
    end
    hi_dist = rx_held_n[d] ? (rx_hi[d] - rx_exp_seq[d] + TB_SEQ_MOD) % TB_SEQ_MOD : 0;
    fills = rx_held_n[d] != 0 && dst < hi_dist;
    free = HOLD_SLOTS - rx_held_n[d];
    if (!fills && free < hold_room[1-d] + 4 && free >= hold_room[1-d] - 4) begin
      // The block's free count may lag the model's by releases in progress.
      // With none in progress the decision is followed on, but only for the
      // receiver's messages: the counters and latencies stay unjudged.
      if (cyc <= rx_release_until[d] + RELEASE_SLACK) rx_unsync[d] = 1;
      if (rx_unsync[d] || !rx_loose[d])
        rgl_report::info($sformatf(
                         "phy_rx of %s: %0d hold slots free near HOLD_ROOM %0d, replay no longer followed flit by flit%s",
                         inst(
                             1 - d
                         ),
                         free,
                         hold_room[1-d],
                         rx_unsync[d] ? "" : " for the counters and latencies"
                         ));
      rx_loose[d] = 1;
      if (rx_unsync[d]) return;
    end
    if (fills || free >= hold_room[1-d]) begin
      rx_held[d][s] = 1;
      rx_held_n[d]++;
      st_rx_held[d]++;
      got_at[d][s] = cyc;
      if (!fills) rx_hi[d] = s;
    end else begin
      st_rx_drop_new[d]++;
      gbn_drop(d, cyc);
    end
  endfunction

  function void rx_deliver(int d, int s, longint cyc, bit on_arrival, bit corrected);
    rx_recent[d].push_back(cyc);
    if (rx_recent[d].size() > 4 * LINK_CUT_MARGIN) void'(rx_recent[d].pop_front());
    got_at[d][s] = cyc;
    if (del_cyc[d].size() == 0 || del_cyc[d][del_cyc[d].size()-1] != cyc) del_cyc[d].push_back(cyc);
    while (del_cyc[d].size() > 1 && del_cyc[d][0] < cyc - 140000) void'(del_cyc[d].pop_front());
    rx_exp_seq[d] = (rx_exp_seq[d] + 1) % TB_SEQ_MOD;
    st_rx_payload[d]++;
    st_rx_payload_since_reset[d]++;
    if (cyc >= win_lo && cyc < win_hi) st_win_arrivals[d]++;
    rx_corr[d][s] = corrected;
    rx_maybe_released[d][s] = !on_arrival;
    if (on_arrival) st_rx_on_arrival[d]++;
    if (on_arrival && !rx_loose[d] && fi_body[d][s] && fi_pkt[d][s] != null) begin
      if (corrected) st_rx_corr_eligible[d]++;
      fi_pkt[d][s].chk_off.push_back(fi_off[d][s]);
      fi_pkt[d][s].chk_r0.push_back(cyc);
      fi_pkt[d][s].chk_seq.push_back(s);
    end
  endfunction

  // PACKET FROM THE SINK, direction d, in cycle cyc
  function void rx_packet(int d, rgl_packet rp, longint cyc);
    rgl_packet e;
    string who;
    who = $sformatf("m_rx of %s", inst(1 - d));
    while (exp_q[d].size() != 0) begin
      e = exp_q[d][0];
      if (rp.aborted) begin
        st_aborts[d]++;
        void'(exp_q[d].pop_front());
        st_dropped[d]++;
        if (e.epoch > lost_session[d]) lost_session[d] = e.epoch;
        if (!e.droppable)
          rgl_report::error($sformatf("%s: abort of %s, which must be delivered", who, e.describe()
                            ));
        return;
      end
      if (same(e, rp)) begin
        void'(exp_q[d].pop_front());
        if (e.epoch <= lost_session[d])
          rgl_report::error($sformatf(
                            "%s: %s was delivered after an earlier packet of its session was lost",
                            who,
                            e.describe()
                            ));
        // the beat held on m_rx in the exit cycle is the one exception
        if (e.t0 < left_active_at[1-d] && cyc >= left_active_at[1-d] &&
            !held_at_exit(rp, left_active_at[1-d]))
          rgl_report::error($sformatf(
                            "%s: %s was delivered in cycle %0d, its last beat first on m_rx in cycle %0d, after the receiver left the active state in cycle %0d",
                            who,
                            e.describe(),
                            cyc,
                            rp.word_appear.size() ? rp.word_appear[rp.word_appear.size()-1] : -1,
                            left_active_at[1-d]
                            ));
        if (e.t0 < left_active_at[1-d] && cyc >= left_active_at[1-d]) st_held_delivered[d]++;
        // credits return with the last word, the non-posted header on
        // m_rx_np_done, and only within the session that loaded the beat
        if (is_active(1 - d, cyc) && e.pool >= 0) begin
          if (held_at_exit(rp, left_active_at[1-d])) st_held_no_return[d]++;
          else begin
            if (e.cls != `RGL_CLASS_NP) credit_return(1 - d, 2 * e.pool, 1, cyc);
            credit_return(1 - d, 2 * e.pool + 1, e.len, cyc);
          end
        end
        st_delivered[d]++;
        if (!e.droppable) st_after_recovery[d]++;
        rx_latency(d, e, rp, cyc);
        e.word_cycle = rp.word_cycle;
        last_delivered[d] = e;
        return;
      end
      if (!e.droppable) begin
        rgl_report::error($sformatf(
                          "%s: received class %0d, %0d words; expected %s%s",
                          who,
                          rp.cls,
                          rp.len,
                          e.describe(),
                          first_diff(
                              e, rp
                          )
                          ));
        void'(exp_q[d].pop_front());
        return;
      end
      void'(exp_q[d].pop_front());
      st_dropped[d]++;
      if (e.epoch > lost_session[d]) lost_session[d] = e.epoch;
    end
    if (!rp.aborted)
      rgl_report::error(
          $sformatf("%s: packet (class %0d, %0d words) that was never sent", who, rp.cls, rp.len));
  endfunction

  // the packet ends in the beat that was on m_rx in the exit cycle e
  function bit held_at_exit(rgl_packet rp, longint e);
    if (rp.word_appear.size() == 0) return 0;
    return rp.word_appear[rp.word_appear.size()-1] <= e;
  endfunction

  function bit same(rgl_packet e, rgl_packet rp);
    if (e.cls != rp.cls || e.len != rp.len || e.data.size() != rp.data.size()) return 0;
    foreach (e.data[k]) if (e.data[k] != rp.data[k]) return 0;
    return 1;
  endfunction

  function string first_diff(rgl_packet e, rgl_packet rp);
    if (e.cls != rp.cls || e.len != rp.len) return "";
    foreach (e.data[k])
    if (k < rp.data.size() && e.data[k] != rp.data[k])
      return $sformatf(": body word %0d is %h, expected %h", k, rp.data[k], e.data[k]);
    return "";
  endfunction

  // Rx latency of every flit whose first body word is in this packet
  function void rx_latency(int d, rgl_packet e, rgl_packet rp, longint now);
    int off, prev_seq;
    longint r0, t_first, t_prev;
    bit known;
    foreach (e.chk_off[k]) begin
      off = e.chk_off[k];
      r0  = e.chk_r0[k];
      if (off >= rp.word_cycle.size()) continue;
      t_first = rp.word_appear[off];
      known   = 1;
      if (off > 0) t_prev = rp.word_cycle[off-1];
      else if (e.prev_id < 0) t_prev = -1000;
      else if (last_delivered[d] != null && last_delivered[d].id == e.prev_id &&
               last_delivered[d].word_cycle.size() != 0)
        t_prev = last_delivered[d].word_cycle[last_delivered[d].word_cycle.size()-1];
      else known = 0;
      if (known && t_prev >= r0 - DRAIN_SPAN && t_prev <= r0 + DRAIN_SPAN)
        st_rx_drain_at[d][t_prev-r0+DRAIN_SPAN]++;
      // A release still pending at the arrival shows as the released flit
      // before it leaving m_rx in R3 or later. The flit before may have been
      // released when it was not taken as delivered on arrival, or was left
      // out here itself and its first body word was not in its own R6.
      prev_seq = (e.chk_seq[k] + TB_SEQ_MOD - 1) % TB_SEQ_MOD;
      if (known && t_prev < r0 + TB_RX_LATENCY && t_prev >= r0 + TB_RX_LATENCY - 3 &&
          rx_maybe_released[d][prev_seq]) begin
        rx_maybe_released[d][e.chk_seq[k]] = t_first != r0 + TB_RX_LATENCY;
        st_rx_after_release[d]++;
        if (t_first != r0 + TB_RX_LATENCY || rp.word_pos[off] != 0) st_rx_after_release_late[d]++;
        known = 0;
      end
      // delivered on arrival: every earlier body word taken before R6
      if (known && t_prev < r0 + TB_RX_LATENCY) begin
        if (t_first != r0 + TB_RX_LATENCY || rp.word_pos[off] != 0)
          rgl_report::error($sformatf(
                            "m_rx of %s: flit seq %0d arrived in cycle %0d with nothing queued; its first body word (word %0d of %s) appeared in cycle %0d at segment %0d word %0d, expected cycle %0d at segment 0 word 0",
                            inst(
                                1 - d
                            ),
                            e.chk_seq[k],
                            r0,
                            off,
                            e.describe(),
                            t_first,
                            rp.word_pos[off] / 8,
                            rp.word_pos[off] % 8,
                            r0 + TB_RX_LATENCY
                            ));
        else begin
          st_rx_checked[d]++;
          st_rx_checked_w[d][fi_wi[d][e.chk_seq[k]]]++;
          if (rx_corr[d][e.chk_seq[k]]) st_rx_corr_checked[d]++;
          if (r0 >= win_lo && r0 < win_hi) st_win_checked[d]++;
        end
      end else begin
        st_rx_skipped[d]++;
        // a flit queued behind one that may have been released may itself
        // have been released
        if (rx_maybe_released[d][prev_seq] && t_first != r0 + TB_RX_LATENCY)
          rx_maybe_released[d][e.chk_seq[k]] = 1;
      end
    end
    e.chk_off.delete();
    e.chk_r0.delete();
    e.chk_seq.delete();
  endfunction
endclass
