// REPLAY TIMER, GO-BACK-N AND RESEND COUNTER RULES
// Included into class rgl_tests. B stands in for a partner that withholds
// acknowledgements or sends naks: a hook rewrites the link payload of B's
// flits on their way to A (the acknowledgement held at one value, a nak in
// the message field) and recomputes their CRC and parity, so A receives them
// good. A port monitor frames A's flits on phy_tx by first share cycle and
// A's received flits by the cycle they take effect (R4). From those alone a
// tracker follows A's replay timer as the interface specification gives it
// (Timers, Replay and sequencing) and judges every slot of A in a window:
// the first slot whose first share cycle is after an expiry resends the
// oldest unacknowledged flit, the go-back-N then resends in order, and no
// other slot resends.

localparam int RR_LAG = 12;  // cycles a decision is judged after it
localparam int RR_NONE = -1;
localparam int RR_NOP = 0;
localparam int RR_NEW = 1;
localparam int RR_RESEND = 2;
localparam int RR_INIT = 3;

bit rr_on;
longint rr_cyc;  // cycle of the last rising edge

// PARTNER REWRITE, B's flits towards A
bit rr_freeze;  // B's acknowledgement held at rr_frozen
bit rr_frozen_set;
bit [9:0] rr_frozen;
longint rr_frozen_cyc;  // last beat of the first flit that carried it
int rr_nak_seq[$];  // naks for B's next flits, in order
bit rr_nak_gbn[$];
int rr_nak_skip[$];  // B flits let through before each
longint rr_nak_sent[$];  // last beat of each flit that carried one
bit rr_pend;
longint rr_pend_cyc;
phy_vec_t rr_pend_data;
bit [1:0] rr_pend_state[TB_LANES];

// A'S FLITS ON phy_tx, by first share cycle
int rr_kind[longint];
int rr_seq[longint];
int rr_next_at[longint];  // next new number before the slot
int rr_obs_next;
int rr_tx_nb;
bit rr_tx_restart = 1;
longint rr_tx_first;
flit_t rr_tx_asm;
int rr_count_mode;  // resends counted as 1 go-back-N, 2 selective
int rr_resends[3];
longint rr_init_t1 = 0;  // first share cycle of the first init flit after a fall
longint rr_last_pay_t1;  // the last payload flit so far
int rr_last_pay_kind;
int rr_last_pay_seq;
int rr_last_pay_next;
longint rr_cut_t1;  // the last payload flit before that init flit
int rr_cut_kind = RR_NONE;
int rr_cut_seq;
int rr_cut_next;
longint rr_oldest_resend_t1[$];  // resends of the held acknowledgement's number

// A'S RECEIVED FLITS, by the cycle they take effect
int rr_ack_eff[longint];
flit_t rr_rx_asm;
int rr_rx_naks[2];  // selective, go-back-N
int rr_rx_held;
longint rr_gbn_nak_r4[$];

// phy_retrain and irq of A
bit rr_pulse[longint];
bit rr_irq_hist[4096];
longint rr_ready_fell = -1;  // first cycle of the window with phy_ready low

// TRACKER OF A'S REPLAY TIMER
bit rr_judge;  // slots and retrain pulses judged
longint rr_judge_from;
longint rr_judge_to;
longint rr_reset_at = -1;  // timer and go-back-N state restart here
int rr_timer_val;
int rr_limit_val;
int rr_oldest;
int rr_next;
bit rr_timer_run;
longint rr_timer_start;
bit rr_gbn_run;
int rr_gbn_pos;
int rr_no_prog;
longint rr_prog_at = -1;
longint rr_exp_at[$];  // expiries in the window
longint rr_exp_start[$];  // the start of each
longint rr_want_pulse[$];
longint rr_done_upto = -1;
int rr_restarts_judged;  // first slots after an expiry judged
bit rr_restart_due;
int rr_pulses_judged;

// The first slot that differs after each expiry is reported; the others up
// to the next expiry are counted, and their number is reported then.
int rr_episode_errors;

function void rr_error(string msg);
  rr_episode_errors++;
  if (rr_episode_errors == 1) rgl_report::error(msg);
endfunction

function void rr_episode_end(string what);
  if (rr_episode_errors > 1)
    rgl_report::error($sformatf(
                      "A: %0d more slots differed from the rule before %s",
                      rr_episode_errors - 1,
                      what
                      ));
  rr_episode_errors = 0;
endfunction

function string rr_describe(int kind, int seq);
  case (kind)
    RR_NOP: return "a NOP";
    RR_NEW: return $sformatf("new flit %0d", seq);
    RR_RESEND: return $sformatf("a resend of %0d", seq);
    RR_INIT: return "an init flit";
    default: return "no flit";
  endcase
endfunction

// The monitor runs from the first cycle, so that it frames A's flits from
// the first beat after reset.
task rr_start(int delay);
  if (!rr_on) begin
    rr_on = 1;
    fork
      rr_monitor();
      rr_hook();
    join_none
  end
  bring_up(delay);
  model.strict = 0;
  wait_cycles(64);
endtask

// PORT MONITOR, rising edge
task rr_monitor();
  forever begin
    @(posedge vif[0].clk);
    rr_cyc = now;
    rr_observe(now);
    while (rr_done_upto < now - RR_LAG) begin
      rr_done_upto++;
      rr_process(rr_done_upto);
    end
  end
endtask

function void rr_observe(longint n);
  int b, w;
  rr_irq_hist[n%4096] = vif[0].irq === 1'b1;
  if (vif[0].rst_n !== 1'b1) begin
    rr_tx_restart = 1;
    return;
  end
  if (vif[0].phy_retrain === 1'b1) rr_pulse[n] = 1;
  if (vif[0].phy_ready !== 1'b1) begin
    rr_tx_restart = 1;
    if (rr_judge && rr_ready_fell < 0) rr_ready_fell = n;
  end
  if (vif[0].phy_tx_valid === 1'b1) begin
    if (rr_tx_restart && vif[0].phy_ready === 1'b1) begin
      rr_tx_restart = 0;
      rr_tx_nb = 0;
    end
    if (rr_tx_nb == 0) begin
      rr_tx_first = n;
      rr_tx_asm   = '0;
    end
    rgl_flit_codec::beat_to_flit(rr_tx_asm, vif[0].phy_tx_data, TB_LANES, rr_tx_nb);
    rr_tx_nb++;
    if (rr_tx_nb == tb_beats_of(0)) begin
      rr_tx_nb = 0;
      rr_tx_flit(rr_tx_first - TB_SHARE_LAG, rr_tx_asm);
    end
  end
  if (vif[0].phy_rx_valid === 1'b1) begin
    b = phy.rx_b[0];
    w = phy.rx_w[0];
    if (b == 0) rr_rx_asm = '0;
    rgl_flit_codec::beat_to_flit(rr_rx_asm, vif[0].phy_rx_data, w, b);
    if (b == 16 / w - 1) rr_rx_flit(n, rr_rx_asm);
  end
endfunction

// a flit of A, first share cycle t1
function void rr_tx_flit(longint t1, const ref flit_t f);
  rgl_lp_t lp;
  int kind;
  lp = rgl_flit_codec::lp(f);
  rr_next_at[t1] = rr_obs_next;
  if (lp.count == `RGL_COUNT_INIT) begin
    kind = RR_INIT;
    if (rr_init_t1 < 0) begin
      rr_init_t1 = t1;
      rr_cut_t1 = rr_last_pay_t1;
      rr_cut_kind = rr_last_pay_kind;
      rr_cut_seq = rr_last_pay_seq;
      rr_cut_next = rr_last_pay_next;
    end
    rr_obs_next = 0;
  end else if (lp.count == 0) kind = RR_NOP;
  else if (lp.count <= TB_PAY_WORDS) begin
    if (lp.seq == rr_obs_next) begin
      kind = RR_NEW;
      rr_obs_next = (rr_obs_next + 1) % TB_SEQ_MOD;
    end else begin
      kind = RR_RESEND;
      rr_resends[rr_count_mode]++;
      if (rr_frozen_set && lp.seq == rr_frozen) rr_oldest_resend_t1.push_back(t1);
    end
    rr_last_pay_t1 = t1;
    rr_last_pay_kind = kind;
    rr_last_pay_seq = lp.seq;
    rr_last_pay_next = rr_next_at[t1];
  end else kind = RR_NONE;
  rr_kind[t1] = kind;
  rr_seq[t1]  = lp.seq;
endfunction

// a flit on A's phy_rx, last beat in R0
function void rr_rx_flit(longint r0, flit_t f);
  rgl_lp_t lp;
  int nc;
  if (!rgl_flit_codec::decode(f, nc)) return;
  lp = rgl_flit_codec::lp(f);
  if (lp.count > TB_PAY_WORDS) return;
  rr_ack_eff[r0+4] = lp.ack;
  if (lp.msg[`RGL_MSG_KIND] == `RGL_KIND_HELD) rr_rx_held++;
  if (lp.msg[`RGL_MSG_KIND] == `RGL_KIND_CTRL && lp.msg[`RGL_MSG_SUB] == `RGL_SUB_NAK) begin
    rr_rx_naks[lp.msg[`RGL_NAK_GBN]]++;
    if (lp.msg[`RGL_NAK_GBN]) rr_gbn_nak_r4.push_back(r0 + 4);
  end
endfunction

// TRACKER, cycle c: acknowledgements in effect, then the slot decided, then
// the timer
function void rr_process(longint c);
  int a, k, span, kind, seq;
  bit want_resend;
  if (c == rr_reset_at) begin
    rr_gbn_run = 0;
    rr_no_prog = 0;
    rr_timer_run = rr_oldest != rr_next;
    rr_timer_start = rr_prog_at;
    rr_exp_at.delete();
    rr_exp_start.delete();
    rr_want_pulse.delete();
  end

  // acknowledgement
  if (rr_ack_eff.exists(c)) begin
    a = rr_ack_eff[c];
    span = (rr_next - rr_oldest + TB_SEQ_MOD) % TB_SEQ_MOD;
    k = (a - rr_oldest + TB_SEQ_MOD) % TB_SEQ_MOD;
    if (k > 0 && k <= span) begin
      if (rr_gbn_run && (rr_gbn_pos - rr_oldest + TB_SEQ_MOD) % TB_SEQ_MOD < k) rr_gbn_pos = a;
      rr_oldest = a;
      rr_prog_at = c;
      rr_no_prog = 0;
      rr_timer_run = rr_oldest != rr_next;
      rr_timer_start = c;
      if (rr_gbn_pos == rr_next) rr_gbn_run = 0;
    end
    rr_ack_eff.delete(c);
  end

  // slot
  if (rr_kind.exists(c)) begin
    kind = rr_kind[c];
    seq  = rr_seq[c];
    if (kind == RR_INIT) begin
      rr_oldest = 0;
      rr_next = 0;
      rr_timer_run = 0;
      rr_gbn_run = 0;
    end
    want_resend = rr_gbn_run;
    rr_restart_due = rr_restart_due && rr_judge;
    if (rr_judge && c >= rr_judge_from && c <= rr_judge_to &&
        (rr_ready_fell < 0 || c + TB_SHARE_LAG < rr_ready_fell)) begin
      if (rr_restart_due) rr_restarts_judged++;
      if (want_resend && !(kind == RR_RESEND && seq == rr_gbn_pos))
        rr_error($sformatf(
                 "A: slot with first share cycle %0d carries %s, expected the go-back-N resend of %0d (%s)",
                 c,
                 rr_describe(
                     kind, seq
                 ),
                 rr_gbn_pos,
                 rr_exp_note()
                 ));
      else if (!want_resend && kind == RR_RESEND)
        rr_error($sformatf(
                 "A: slot with first share cycle %0d carries %s, expected no resend (no go-back-N running; %s)",
                 c,
                 rr_describe(
                     kind, seq
                 ),
                 rr_exp_note()
                 ));
    end
    rr_restart_due = 0;
    if (rr_gbn_run) begin
      rr_gbn_pos = (rr_gbn_pos + 1) % TB_SEQ_MOD;
      if (rr_gbn_pos == rr_next) rr_gbn_run = 0;
    end
    if (kind == RR_NEW) begin
      if (rr_oldest == rr_next && rr_timer_val != 0) begin
        rr_timer_run   = 1;
        rr_timer_start = c;
      end
      rr_next = (seq + 1) % TB_SEQ_MOD;
    end
  end
  if (rr_kind.exists(c - 3000)) begin
    rr_kind.delete(c - 3000);
    rr_seq.delete(c - 3000);
    rr_next_at.delete(c - 3000);
  end

  // retrain pulse
  if (rr_judge && c >= rr_judge_from && c <= rr_judge_to &&
      (rr_ready_fell < 0 || c < rr_ready_fell)) begin
    bit want;
    want = rr_want_pulse.size() != 0 && rr_want_pulse[$] == c;
    if (want) rr_pulses_judged++;
    if (want && !rr_pulse.exists(c))
      rgl_report::error($sformatf(
               "A: no phy_retrain pulse in cycle %0d, expected one in the cycle after the expiry that makes REPLAY_LIMIT %0d in a row (%s)%s",
               c,
               rr_limit_val,
               rr_exp_note(),
               rr_pulse_near(c)
               ));
    if (!want && rr_pulse.exists(c))
      rgl_report::error($sformatf(
               "A: phy_retrain pulses in cycle %0d, none expected (%0d expiries in a row, REPLAY_LIMIT %0d; %s)",
               c,
               rr_no_prog,
               rr_limit_val,
               rr_exp_note()
               ));
  end
  if (rr_pulse.exists(c - 64)) rr_pulse.delete(c - 64);

  // replay timer
  if (rr_timer_run && rr_timer_val != 0 && c == rr_timer_start + rr_timer_val) begin
    if (rr_judge) rr_episode_end($sformatf("the expiry in cycle %0d", c));
    rr_exp_at.push_back(c);
    rr_exp_start.push_back(rr_timer_start);
    rr_timer_start = c;
    rr_no_prog++;
    if (rr_oldest != rr_next) begin
      rr_gbn_run = 1;
      rr_gbn_pos = rr_oldest;
      rr_restart_due = 1;
    end
    if (rr_limit_val != 0 && rr_no_prog >= rr_limit_val) begin
      rr_want_pulse.push_back(c + 1);
      rr_no_prog = 0;
    end
  end
endfunction

function string rr_exp_note();
  int n;
  n = rr_exp_at.size();
  if (n == 0)
    return $sformatf(
        "no expiry yet, timer %s from %0d with REPLAY_TIMER %0d",
        rr_timer_run ? "running" : "stopped",
        rr_timer_start,
        rr_timer_val
    );
  return $sformatf(
      "expiry %0d in cycle %0d = start %0d + REPLAY_TIMER %0d, oldest unacknowledged %0d",
      n,
      rr_exp_at[n-1],
      rr_exp_start[n-1],
      rr_timer_val,
      rr_oldest
  );
endfunction

function string rr_pulse_near(longint c);
  for (longint t = c - 8; t <= c + 8; t++)
  if (rr_pulse.exists(t)) return $sformatf("; seen in cycle %0d", t);
  return "; none within 8 cycles";
endfunction

// FLIT HOOK, falling edge: phy_tx of B holds the beat of the next rising
// edge. A flit is rewritten at its last beat, which holds the link payload,
// the CRC and the parity; the channel's precoding then runs on from the new
// beat.
task rr_hook();
  flit_t f;
  rgl_lp_t lp;
  bit [47:0] v;
  bit [21:0] m;
  int slot;
  forever begin
    @(negedge vif[0].clk);
    if (rr_pend) begin
      rr_pend = 0;
      slot = int'(rr_pend_cyc % rgl_channel::DEPTH);
      if (rr_pend_cyc == rr_cyc && phy.ch[1].line_valid[slot] &&
          phy.ch[1].line_cycle[slot] == rr_pend_cyc) begin
        phy.ch[1].tx_prev = rr_pend_state;
        phy.ch[1].line[slot] = phy.ch[1].encode(rr_pend_data);
      end
    end
    if (vif[1].rst_n !== 1'b1 || vif[1].phy_tx_valid !== 1'b1 || !phy.ready) continue;
    if (!rr_freeze && rr_nak_seq.size() == 0) continue;
    if (!peek_tx_flit(1, f)) continue;
    lp = rgl_flit_codec::lp(f);
    if (lp.count > TB_PAY_WORDS) continue;
    v = f[1888+:48];
    if (rr_freeze) begin
      if (!rr_frozen_set) begin
        rr_frozen_set = 1;
        rr_frozen = lp.ack;
        rr_frozen_cyc = rr_cyc + 1;
        rgl_report::info($sformatf(
                         "rewrite hook: B's acknowledgement held at %0d from its flit of cycle %0d",
                         rr_frozen,
                         rr_frozen_cyc
                         ));
      end
      v[`RGL_LP_ACK] = rr_frozen;
    end
    if (rr_nak_seq.size() != 0) begin
      if (rr_nak_skip[0] > 0) rr_nak_skip[0]--;
      else begin
        m = '0;
        m[`RGL_MSG_KIND] = `RGL_KIND_CTRL;
        m[`RGL_MSG_SUB] = `RGL_SUB_NAK;
        m[`RGL_NAK_GBN] = rr_nak_gbn[0];
        m[`RGL_NAK_SEQ] = 10'(rr_nak_seq[0]);
        v[`RGL_LP_MSG] = m;
        rr_nak_sent.push_back(rr_cyc + 1);
        rgl_report::info($sformatf(
                         "rewrite hook: B's flit of cycle %0d carries a %s nak for %0d",
                         rr_cyc + 1,
                         rr_nak_gbn[0] ? "go-back-N" : "selective",
                         rr_nak_seq[0]
                         ));
        void'(rr_nak_seq.pop_front());
        void'(rr_nak_gbn.pop_front());
        void'(rr_nak_skip.pop_front());
      end
    end
    if (v != f[1888+:48]) begin
      f[1888+:48] = v;
      f = rgl_flit_codec::protect(f);
      rr_pend_data = rgl_flit_codec::flit_to_beat(f, model.tx_w[1], model.tx_b[1]);
      rr_pend_state = phy.ch[1].tx_prev;
      rr_pend_cyc = rr_cyc + 1;
      rr_pend = 1;
    end
  end
endtask

// HELPERS
task rr_hold_acks();
  rr_frozen_set = 0;
  rr_freeze = 1;
  while (!rr_frozen_set) wait_cycles(1);
endtask

task rr_release_acks();
  rr_freeze = 0;
endtask

// the cycle in which the first held acknowledgement takes effect at A
function longint rr_frozen_r4();
  return rr_frozen_cyc + phy.ch[1].delay + 4;
endfunction

task rr_until(longint x);
  while (now < x) wait_cycles(1);
  if (now != x) rgl_report::error($sformatf("test sequencing: cycle %0d missed (now %0d)", x, now));
endtask

// the tracker has judged every cycle up to c
task rr_processed(longint c);
  while (rr_done_upto < c) wait_cycles(1);
endtask

// A's sender state restarts, with judging on from the next cycle
task rr_window(int timer, int limit);
  rr_timer_val = timer;
  rr_limit_val = limit;
  rr_ready_fell = -1;
  rr_reset_at = now + 1;
  rr_episode_errors = 0;
  rr_judge_from = now + 1;
  rr_judge_to = 64'h7fff_ffff_ffff;
  rr_judge = 1;
  rr_processed(now + 1);
endtask

task rr_window_end();
  rr_processed(now);
  rr_judge = 0;
  rr_episode_end("the end of the window");
endtask

// A quiet, every flit of A acknowledged
task rr_wait_acked(int limit);
  longint deadline;
  int n;
  deadline = now + limit;
  n = 0;
  while (n < 40) begin
    if (now > deadline)
      finish($sformatf(
             "A's flits not all acknowledged within %0d cycles (oldest %0d, next %0d)",
             limit,
             rr_oldest,
             rr_next
             ));
    wait_cycles(1);
    n = (rr_oldest == rr_next && rr_next == rr_obs_next && src[0].idle()) ? n + 1 : 0;
  end
endtask

task rr_wait_pulse(longint from, int limit, string what);
  longint deadline;
  bit seen;
  deadline = now + limit;
  seen = 0;
  while (!seen) begin
    if (now > deadline) begin
      rgl_report::error($sformatf("no phy_retrain pulse of A within %0d cycles (%s)", limit, what));
      return;
    end
    wait_cycles(1);
    for (longint t = now - 2; t <= now; t++) if (t >= from && rr_pulse.exists(t)) seen = 1;
  end
endtask

function void rr_source_a(int gap, int lmin, int lmax);
  src[0].gap_pct = gap;
  src[0].partial_pct = 0;
  src[0].len_min = lmin;
  src[0].len_max = lmax;
  src[0].max_packets = -1;
  snk[1].ready_pct = 100;
  snk[1].always_ready = 1;
  snk[0].ready_pct = 100;
  snk[0].always_ready = 1;
endfunction

// the rest of the test's traffic; drain fails on any packet that the
// reference model does not let go with a link exit
task rr_finish_traffic(int n);
  for (int k = 0; k < 2; k++) begin
    src[k].max_packets = src[k].generated + n;
    src[k].gap_pct = 30;
    src[k].partial_pct = 10;
    src[k].len_min = 1;
    src[k].len_max = 128;
  end
  run_traffic(max_cycles);
  drain(20000);
endtask

// ITEM: REPLAY TIMER STARTED BY ACKNOWLEDGEMENT PROGRESS
// A sends without pause while B acknowledges, then B's acknowledgement is
// held. The last acknowledgement that makes progress starts the timer in its
// R4, so the expiries fall in start + k REPLAY_TIMER. Each one restarts the
// go-back-N from the oldest unacknowledged flit in the first slot whose first
// share cycle is after it, and the REPLAY_LIMIT-th pulses phy_retrain in the
// cycle after it. With REPLAY_TIMER 101 and 103 the expiries step through
// every phase of the small build's four-cycle slots.
task test_replay_timer_ack_start();
  int timers[2] = '{101, 103};
  int limit;
  limit = 5;
  rr_start(rv_plusarg_int("delay", 24));
  rr_source_a(0, 4, 64);
  src[0].enable = 1;
  wait_cycles(300);
  foreach (timers[r]) begin
    write_reg(0, `RGL_REG_REPLAY_TIMER, timers[r]);
    write_reg(0, `RGL_REG_REPLAY_LIMIT, limit);
    wait_cycles(100);
    rr_restarts_judged = 0;
    rr_pulses_judged = 0;
    rr_window(timers[r], limit);
    rr_hold_acks();
    rr_processed(rr_frozen_r4() + 1);
    rgl_report::info($sformatf(
                     "round %0d: last progress in cycle %0d, expiries due from cycle %0d, every %0d cycles",
                     r,
                     rr_prog_at,
                     rr_prog_at + timers[r],
                     timers[r]
                     ));
    rr_wait_pulse(rr_prog_at, limit * timers[r] + 200, "replay limit");
    rr_release_acks();
    wait_cycles(RR_LAG + 4);
    rr_window_end();
    wait_link(20000, "the replay-limit retraining");
    wait_cycles(300);
    if (rr_restarts_judged < limit - 1 || rr_pulses_judged != 1)
      rgl_report::error($sformatf(
                        "round %0d: case not reached, %0d go-back-N restarts and %0d retrain pulses judged (%0d and 1 intended)",
                        r,
                        rr_restarts_judged,
                        rr_pulses_judged,
                        limit - 1
                        ));
  end
  write_reg(0, `RGL_REG_REPLAY_TIMER, `RGL_DEF_REPLAY_TIMER);
  write_reg(0, `RGL_REG_REPLAY_LIMIT, `RGL_DEF_REPLAY_LIMIT);
  rr_finish_traffic(100);
endtask

// ITEM: REPLAY TIMER STARTED BY A NEW FLIT
// Every flit of A acknowledged, B's acknowledgement held, then one short
// packet from A. Its slot starts the timer in its first share cycle t1, so
// the expiries fall in t1 + k REPLAY_TIMER, each resending that flit in the
// first slot after it, and the REPLAY_LIMIT-th pulses phy_retrain in the
// cycle after it. REPLAY_TIMER 100 to 103 puts the first expiry on each
// phase of the small build's slots.
task test_replay_timer_new_start();
  int limit;
  limit = 3;
  rr_start(rv_plusarg_int("delay", 24));
  rr_source_a(0, 4, 4);
  for (int r = 0; r < 4; r++) begin
    write_reg(0, `RGL_REG_REPLAY_TIMER, 100 + r);
    write_reg(0, `RGL_REG_REPLAY_LIMIT, limit);
    rr_wait_acked(3000);
    rr_restarts_judged = 0;
    rr_pulses_judged = 0;
    rr_window(100 + r, limit);
    rr_hold_acks();
    wait_cycles($urandom_range(0, 7));
    src[0].max_packets = src[0].generated + 1;
    src[0].enable = 1;
    rr_wait_pulse(now, (limit + 1) * (100 + r) + 200, "replay limit");
    rr_release_acks();
    wait_cycles(RR_LAG + 4);
    rr_window_end();
    src[0].enable = 0;
    wait_link(20000, "the replay-limit retraining");
    if (rr_restarts_judged < limit - 1 || rr_pulses_judged != 1)
      rgl_report::error($sformatf(
                        "round %0d: case not reached, %0d go-back-N restarts and %0d retrain pulses judged (%0d and 1 intended)",
                        r,
                        rr_restarts_judged,
                        rr_pulses_judged,
                        limit - 1
                        ));
  end
  write_reg(0, `RGL_REG_REPLAY_TIMER, `RGL_DEF_REPLAY_TIMER);
  write_reg(0, `RGL_REG_REPLAY_LIMIT, `RGL_DEF_REPLAY_LIMIT);
  rr_finish_traffic(100);
endtask

// ITEM: TIMER_EXPIRIES AND INT_STATUS BIT 3 FROM THE CYCLE AFTER AN EXPIRY
// Acknowledgements held under traffic with REPLAY_LIMIT 0, so the timer
// expires every REPLAY_TIMER cycles from the last progress. Around each
// expiry t one register is read in every other cycle, and the next expiry
// reads it on the other parity: TIMER_EXPIRIES around expiries 1 and 2 (and
// 5 and 6), INT_STATUS around 3 and 4 (and 7 and 8). A read up to t gives
// the old value and a read from t + 1 the new one. With INT_ENABLE 0x08,
// irq is low in t and high in t + 1 at every expiry; bit 3 is cleared after
// each.
task test_replay_timer_counters();
  localparam int TIMER = 150;
  longint s, e, x;
  rgl_apb_req rq[$];
  bit [31:0] got, want;
  bit [11:0] addr;
  bit is_int;
  int p;
  rr_start(rv_plusarg_int("delay", 24));
  write_reg(0, `RGL_REG_REPLAY_TIMER, TIMER);
  write_reg(0, `RGL_REG_REPLAY_LIMIT, 0);
  write_reg(0, `RGL_REG_CNT_BASE + 4 * `RGL_CNT_TIMER_EXPIRIES, 0);
  write_reg(0, `RGL_REG_INT_STATUS, 32'hff);
  write_reg(0, `RGL_REG_INT_ENABLE, 32'h08);
  rr_source_a(0, 4, 64);
  src[0].enable = 1;
  wait_cycles(300);
  rr_window(TIMER, 0);
  rr_judge = 0;
  rr_hold_acks();
  rr_processed(rr_frozen_r4() + 1);
  s = rr_prog_at;
  rgl_report::info($sformatf(
                   "last progress in cycle %0d, expiries due every %0d cycles from %0d", s, TIMER, s + TIMER
                   ));
  for (int k = 0; k < 8; k++) begin
    e = s + (k + 1) * TIMER;
    is_int = (k / 2) % 2;
    p = k % 2;
    addr = is_int ? `RGL_REG_INT_STATUS : `RGL_REG_CNT_BASE + 4 * `RGL_CNT_TIMER_EXPIRIES;
    x = e - 6 + p;
    if (now >= x) finish($sformatf("test sequencing: expiry %0d in cycle %0d came too soon", k + 1, e));
    rr_until(x);
    rq.delete();
    for (int m = 0; m < 6; m++) rq.push_back(apb[0].push(0, addr));
    apb_wait(rq[$]);
    if (rq[0].done_cycle != x + 2)
      rgl_report::error($sformatf("test sequencing: the first read ended in cycle %0d, not %0d",
                                  rq[0].done_cycle, x + 2));
    // the go-back-N slot near the expiry is on phy_tx by now
    wait_cycles(16);
    foreach (rq[m]) begin
      bit after;
      after = rq[m].done_cycle > e;
      if (is_int) begin
        got  = rq[m].rdata & 32'h08;
        want = after ? 32'h08 : 32'h00;
      end else begin
        got  = rq[m].rdata;
        want = after ? k + 1 : k;
      end
      if (got != want)
        rgl_report::error($sformatf(
                          "A: %s read in cycle %0d gives %0h, expected %0h (expiry %0d in cycle %0d = last progress %0d + %0d x REPLAY_TIMER %0d; new value from cycle %0d)%s",
                          is_int ? "INT_STATUS bit 3" : "TIMER_EXPIRIES",
                          rq[m].done_cycle,
                          got,
                          want,
                          k + 1,
                          e,
                          s,
                          k + 1,
                          TIMER,
                          e + 1,
                          rr_gbn_note(e)
                          ));
    end
    if (rr_irq_hist[e%4096] !== 1'b0 || rr_irq_hist[(e+1)%4096] !== 1'b1)
      rgl_report::error($sformatf(
                        "A: irq is %b in cycle %0d and %b in cycle %0d with INT_ENABLE 0x08, expected 0 then 1 (expiry %0d in cycle %0d)%s",
                        rr_irq_hist[e%4096],
                        e,
                        rr_irq_hist[(e+1)%4096],
                        e + 1,
                        k + 1,
                        e,
                        rr_irq_rise(e)
                        ));
    write_reg(0, `RGL_REG_INT_STATUS, 32'h08);
  end
  rr_release_acks();
  write_reg(0, `RGL_REG_INT_ENABLE, 0);
  write_reg(0, `RGL_REG_REPLAY_TIMER, `RGL_DEF_REPLAY_TIMER);
  write_reg(0, `RGL_REG_REPLAY_LIMIT, `RGL_DEF_REPLAY_LIMIT);
  rr_finish_traffic(100);
endtask

function string rr_irq_rise(longint e);
  for (longint t = e - 8; t <= e + 8; t++)
  if (!rr_irq_hist[(t-1)%4096] && rr_irq_hist[t%4096]) return $sformatf("; irq rose in cycle %0d", t);
  return "; irq did not rise within 8 cycles";
endfunction

// where the go-back-N shows an expiry near e: the first resend of the
// oldest unacknowledged flit after e - 8
function string rr_gbn_note(longint e);
  foreach (rr_oldest_resend_t1[k])
  if (rr_oldest_resend_t1[k] > e - 8 && rr_oldest_resend_t1[k] <= e + 24)
    return $sformatf(
        "; the go-back-N resends the oldest flit from the slot of cycle %0d", rr_oldest_resend_t1[k]
    );
  return "; no resend of the oldest flit near it";
endfunction

// ITEM: GO-BACK-N NAK FOR A LATER NUMBER DURING A RUNNING GO-BACK-N
// The replay timer is off and B's acknowledgement held, so A keeps its
// flits. B then sends a go-back-N nak for n1 and, k flits later (k = 0 to
// 12), one for n2 = n1 + 28, which the running go-back-N has not reached.
// The second must not move it: from its first resend on, every slot of A
// resends n1, n1 + 1 and so on in order, each once, up to the newest flit.
task test_gbn_nak_later();
  int n1, n2, nxt, pos, kind, seq, resent_at_r2;
  longint r1, r2, t, deadline, first_t1;
  bit started, ended;
  rr_start(rv_plusarg_int("delay", 12));
  write_reg(0, `RGL_REG_REPLAY_TIMER, 0);
  rr_source_a(0, 4, 64);
  src[0].enable = 1;
  wait_cycles(200);
  for (int k = 0; k <= 12; k++) begin
    int base_naks;
    base_naks = rr_gbn_nak_r4.size();
    rr_hold_acks();
    deadline = now + 2000;
    while ((rr_obs_next - rr_frozen + TB_SEQ_MOD) % TB_SEQ_MOD < 40) begin
      if (now > deadline) finish("A did not send 40 flits after the acknowledgement was held");
      wait_cycles(1);
    end
    n1 = (rr_frozen + 4) % TB_SEQ_MOD;
    n2 = (n1 + 28) % TB_SEQ_MOD;
    rr_nak_seq.push_back(n1);
    rr_nak_gbn.push_back(1);
    rr_nak_skip.push_back(0);
    rr_nak_seq.push_back(n2);
    rr_nak_gbn.push_back(1);
    rr_nak_skip.push_back(k);
    deadline = now + 1000;
    while (rr_gbn_nak_r4.size() < base_naks + 2) begin
      if (now > deadline) finish("the two go-back-N naks did not reach A");
      wait_cycles(1);
    end
    r1 = rr_gbn_nak_r4[base_naks];
    r2 = rr_gbn_nak_r4[base_naks+1];
    // judge A's slots from r1 on as they are seen
    started = 0;
    ended = 0;
    pos = n1;
    resent_at_r2 = -1;
    first_t1 = -1;
    t = r1 + 1;
    deadline = now + 3000;
    while (!ended) begin
      if (now > deadline) begin
        rgl_report::error($sformatf(
                          "spacing %0d: the go-back-N from %0d did not end within 3000 cycles (at %0d)",
                          k,
                          n1,
                          pos
                          ));
        break;
      end
      // slots seen on phy_tx up to now
      while (t <= now - TB_SHARE_LAG - tb_beats_of(0) && !ended) begin
        if (rr_kind.exists(t)) begin
          kind = rr_kind[t];
          seq  = rr_seq[t];
          nxt  = rr_next_at[t];
          if (t == r2 || (resent_at_r2 < 0 && t > r2))
            resent_at_r2 = (pos - n1 + TB_SEQ_MOD) % TB_SEQ_MOD;
          if (!started) begin
            if (kind == RR_RESEND) begin
              if (seq != n1)
                rgl_report::error($sformatf(
                                  "A: spacing %0d: slot with first share cycle %0d carries %s, expected the first resend of the go-back-N nak for %0d (R4 %0d)",
                                  k,
                                  t,
                                  rr_describe(
                                      kind, seq
                                  ),
                                  n1,
                                  r1
                                  ));
              started = 1;
              first_t1 = t;
              pos = (n1 + 1) % TB_SEQ_MOD;
              if (pos == nxt) ended = 1;
            end
          end else begin
            if (kind != RR_RESEND || seq != pos)
              rgl_report::error($sformatf(
                                "A: spacing %0d: slot with first share cycle %0d carries %s, expected the go-back-N resend of %0d (go-back-N nak for %0d in R4 %0d, for %0d in R4 %0d)",
                                k,
                                t,
                                rr_describe(
                                    kind, seq
                                ),
                                pos,
                                n1,
                                r1,
                                n2,
                                r2
                                ));
            if (kind == RR_RESEND) pos = (seq + 1) % TB_SEQ_MOD;
            else pos = (pos + 1) % TB_SEQ_MOD;
            if (pos == nxt) ended = 1;
          end
        end
        t++;
      end
      wait_cycles(1);
    end
    rgl_report::info($sformatf(
                     "spacing %0d: naks in R4 %0d and %0d, first resend in slot %0d, %0d resent before the second nak took effect",
                     k,
                     r1,
                     r2,
                     first_t1,
                     resent_at_r2
                     ));
    if (!started || resent_at_r2 < 0 || resent_at_r2 >= 28)
      rgl_report::error($sformatf(
                        "spacing %0d: case not reached (go-back-N started %b, %0d resent when the nak for %0d took effect)",
                        k,
                        started,
                        resent_at_r2,
                        n2
                        ));
    rr_release_acks();
    wait_cycles(60);
  end
  write_reg(0, `RGL_REG_REPLAY_TIMER, `RGL_DEF_REPLAY_TIMER);
  rr_finish_traffic(100);
endtask

// ITEM: RESEND COUNTERS AT A LINK EXIT
// A's phy_link_up falls three times while a go-back-N runs (replay timer
// expiry with B's acknowledgement held) and once while selective resends
// run (naks from B for twelve unacknowledged flits, timer off). The slots
// whose link payload is formed in the exit cycle or later go out as init
// flits, so GBN_RESENDS and SEL_RESENDS must equal the resends seen on
// phy_tx, counted by the cause of the phase.
task test_resend_count_exit();
  int unsigned v_gbn, v_sel;
  int n1, base;
  longint deadline;
  rr_start(rv_plusarg_int("delay", 10));
  write_reg(0, `RGL_REG_CNT_BASE + 4 * `RGL_CNT_GBN_RESENDS, 0);
  write_reg(0, `RGL_REG_CNT_BASE + 4 * `RGL_CNT_SEL_RESENDS, 0);
  write_reg(0, `RGL_REG_REPLAY_TIMER, 100);
  write_reg(0, `RGL_REG_REPLAY_LIMIT, 0);
  rr_source_a(0, 4, 64);
  src[0].enable = 1;
  wait_cycles(300);
  for (int r = 0; r < 4; r++) begin
    bit sel;
    sel = r == 3;
    if (sel) write_reg(0, `RGL_REG_REPLAY_TIMER, 0);
    wait_cycles(200);
    rr_count_mode = sel ? 2 : 1;
    base = rr_resends[rr_count_mode];
    rr_hold_acks();
    if (sel) begin
      deadline = now + 2000;
      while ((rr_obs_next - rr_frozen + TB_SEQ_MOD) % TB_SEQ_MOD < 30) begin
        if (now > deadline) finish("A did not send 30 flits after the acknowledgement was held");
        wait_cycles(1);
      end
      n1 = (rr_frozen + 2) % TB_SEQ_MOD;
      for (int j = 0; j < 12; j++) begin
        rr_nak_seq.push_back((n1 + j) % TB_SEQ_MOD);
        rr_nak_gbn.push_back(0);
        rr_nak_skip.push_back(0);
      end
    end
    deadline = now + 3000;
    while (rr_resends[rr_count_mode] == base) begin
      if (now > deadline) finish($sformatf("exit %0d: no resend of A within 3000 cycles", r));
      wait_cycles(1);
    end
    wait_cycles(r % 3);
    rr_release_acks();
    // naks left over would land in B's flits of the next session
    rr_nak_seq.delete();
    rr_nak_gbn.delete();
    rr_nak_skip.delete();
    rr_init_t1 = -1;
    phy.set_link_up(0, 0);
    rgl_report::info($sformatf(
                     "exit %0d: phy_link_up of A falls during %s resends",
                     r,
                     sel ? "selective" : "go-back-N"
                     ));
    wait_cycles(30);
    phy.set_link_up(0, 1);
    wait_link(20000, $sformatf("exit %0d", r));
    // the exit cut a run of resends: the last payload flit before the init
    // flits was a resend, and more were due
    if (rr_init_t1 < 0 || rr_cut_kind != RR_RESEND ||
        (!sel && (rr_cut_seq + 1) % TB_SEQ_MOD == rr_cut_next) ||
        (sel && (rr_cut_seq - n1 + TB_SEQ_MOD) % TB_SEQ_MOD >= rr_nak_sent.size() - 1))
      rgl_report::error($sformatf(
                        "exit %0d: case not reached, the last payload flit before the init flits (slot %0d) is %s",
                        r,
                        rr_cut_t1,
                        rr_describe(
                            rr_cut_kind, rr_cut_seq
                        )
                        ));
    else
      rgl_report::info($sformatf(
                       "exit %0d: the last payload flit, in slot %0d, resent %0d; the first init flit is in slot %0d; %0d resends seen in this phase",
                       r,
                       rr_cut_t1,
                       rr_cut_seq,
                       rr_init_t1,
                       rr_resends[rr_count_mode] - base
                       ));
    wait_cycles(300);
  end
  rr_count_mode = 0;
  write_reg(0, `RGL_REG_REPLAY_TIMER, `RGL_DEF_REPLAY_TIMER);
  write_reg(0, `RGL_REG_REPLAY_LIMIT, `RGL_DEF_REPLAY_LIMIT);
  rr_finish_traffic(100);
  wait_cycles(100);
  read_counter(0, `RGL_CNT_GBN_RESENDS, v_gbn);
  read_counter(0, `RGL_CNT_SEL_RESENDS, v_sel);
  if (rr_resends[0] != 0 || rr_rx_naks[1] != 0 || rr_rx_held != 0 ||
      rr_rx_naks[0] != rr_nak_sent.size())
    rgl_report::error($sformatf(
                      "case disturbed: %0d resends outside the phases, A received %0d selective naks (%0d sent), %0d go-back-N naks and %0d held ranges",
                      rr_resends[0],
                      rr_rx_naks[0],
                      rr_nak_sent.size(),
                      rr_rx_naks[1],
                      rr_rx_held
                      ));
  if (v_gbn != rr_resends[1])
    rgl_report::error($sformatf(
                      "A: GBN_RESENDS reads %0d, expected %0d, the go-back-N resends that went out on phy_tx over three exits",
                      v_gbn,
                      rr_resends[1]
                      ));
  if (v_sel != rr_resends[2])
    rgl_report::error($sformatf(
                      "A: SEL_RESENDS reads %0d, expected %0d, the selective resends that went out on phy_tx before the exit",
                      v_sel,
                      rr_resends[2]
                      ));
  rgl_report::info($sformatf(
                   "A: GBN_RESENDS %0d and SEL_RESENDS %0d against %0d and %0d resends seen",
                   v_gbn,
                   v_sel,
                   rr_resends[1],
                   rr_resends[2]
                   ));
endtask
