// LINK DOWN, RING DRAIN AND SOAK TESTS
// Included into class rgl_tests. The link-down tests follow the rules of the
// interface specification, link state, link down under traffic: the
// scoreboard takes the packets of each session as a leading run, refuses a
// delivery after the receiver left active, and requires every packet
// accepted once both ends are active again.

int ld_events;  // falls of phy_link_up made by the test
int ld_retrains;  // software retrain requests made by the test

function int ld_plusarg_int(string name, int dflt);
  int v;
  if ($value$plusargs({name, "=%d"}, v)) return v;
  return dflt;
endfunction

function string ld_who(int which);
  return which == 2 ? "A and B" : rgl_ref_model::inst(which);
endfunction

// phy_link_up low for k cycles at A (0), B (1) or both (2); with flush the
// channel loses every beat while it is low. Called at a rising edge, so the
// fall is driven from the next cycle and lasts exactly k cycles.
task ld_drop(int which, int k, bit flush);
  for (int i = 0; i < 2; i++) if (which == i || which == 2) phy.set_link_up(i, 0);
  phy.flush_while_down = flush;
  ld_events++;
  rgl_report::info($sformatf(
                   "phy_link_up of %s falls for %0d cycles%s",
                   ld_who(
                       which
                   ),
                   k,
                   flush ? ", channel emptied meanwhile" : ""
                   ));
  wait_cycles(k);
  phy.set_link_up(0, 1);
  phy.set_link_up(1, 1);
  wait_cycles(1);
  phy.flush_while_down = 0;
endtask

// a random fall: end, length and channel loss drawn from the seed
// (+fall=K fixes the length)
task ld_drop_random(int max_len = 200);
  int which, k;
  which = $urandom_range(0, 2);
  k = ld_plusarg_int("fall", $urandom_range(1, max_len));
  ld_drop(which, k, $urandom_range(0, 1));
endtask

// software retrain request from instance i
task ld_retrain(int i);
  ld_retrains++;
  rgl_report::info($sformatf("%s writes CONTROL to retrain", rgl_ref_model::inst(i)));
  write_reg(i, `RGL_REG_CONTROL, 32'h1);
endtask

// the link comes back and carries at least n more packets each way
task ld_recover(string what, int n);
  int base[2];
  longint deadline;
  wait_link(20000, what);
  base[0]  = model.st_delivered[0];
  base[1]  = model.st_delivered[1];
  deadline = now + 20000;
  while (model.st_delivered[0] < base[0] + n || model.st_delivered[1] < base[1] + n) begin
    if (now > deadline)
      finish($sformatf(
             "%s: only %0d and %0d packets delivered after the link came back, %0d each expected",
             what,
             model.st_delivered[0] - base[0],
             model.st_delivered[1] - base[1],
             n
             ));
    wait_cycles(1);
  end
endtask

// End of a link-down test: errors off, a last batch of packets delivered
// in full, and LINK_DOWNS of each end equal to the model's count of its
// exits from active. Each fall made by the test takes both ends down once,
// the end that lost phy_link_up at once and its partner on the first init
// flit it receives.
task ld_end(int extra);
  int unsigned v;
  int base[2];
  err_stop_errors();
  base[0] = model.st_delivered[0];
  base[1] = model.st_delivered[1];
  for (int k = 0; k < 2; k++) src[k].max_packets = src[k].generated + extra;
  run_traffic(max_cycles);
  drain(20000);
  wait_cycles(300);
  for (int i = 0; i < 2; i++) begin
    read_counter(i, `RGL_CNT_LINK_DOWNS, v);
    if (v != model.st_link_downs[i])
      rgl_report::error($sformatf(
                        "%s: LINK_DOWNS reads %0d, the model saw %0d exits from active on phy_tx",
                        rgl_ref_model::inst(
                            i
                        ),
                        v,
                        model.st_link_downs[i]
                        ));
    if (model.st_link_downs[i] != ld_events)
      rgl_report::error($sformatf(
                        "%s left active %0d times for %0d falls of phy_link_up",
                        rgl_ref_model::inst(
                            i
                        ),
                        model.st_link_downs[i],
                        ld_events
                        ));
    expect_reg(i, `RGL_REG_STATUS, 32'h3, `RGL_LINK_ACTIVE, "STATUS link state at the end");
  end
  for (int d = 0; d < 2; d++)
    if (model.st_delivered[d] - base[d] < extra / 2)
      rgl_report::error($sformatf(
                        "direction %0d: only %0d packets delivered in the last batch of %0d",
                        d,
                        model.st_delivered[d] - base[d],
                        extra
                        ));
  $display(
      "RESULT link down: %0d falls of phy_link_up, %0d software retrains; A to B delivered %0d dropped %0d aborts %0d; B to A delivered %0d dropped %0d aborts %0d",
      ld_events, ld_retrains, model.st_delivered[0], model.st_dropped[0], model.st_aborts[0],
      model.st_delivered[1], model.st_dropped[1], model.st_aborts[1]);
  $display(
      "RESULT link exits: %0d with a transmit switch pending or the receiver armed, each with phy_retrain in the cycle after, %0d with neither and no request; %0d and %0d packets delivered from the beat held on m_rx across an exit",
      ex_retrains_seen, ex_quiet_seen, model.st_held_delivered[0], model.st_held_delivered[1]);
endtask

task ld_start(int seed_base, int delay);
  if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 40000;
  err_bring_up(delay, seed_base);
  model.strict = 0;
endtask

// LINK DOWN UNDER SATURATING TRAFFIC
// Random falls of phy_link_up at A, B or both, of 1 to 200 cycles, with and
// without the channel emptied, under saturating traffic of every length in
// both directions, the clients taking m_rx under light backpressure.
task test_link_down_traffic();
  int rounds;
  rounds = ld_plusarg_int("rounds", 6);
  ld_start(1201, ld_plusarg_int("delay", $urandom_range(8, 90)));
  set_traffic(0, 0, 1, 256, 95, -1);
  src[0].enable = 1;
  src[1].enable = 1;
  wait_cycles(300);
  for (int r = 0; r < rounds; r++) begin
    wait_cycles($urandom_range(50, 1200));
    ld_drop_random();
    ld_recover($sformatf("link down %0d", r), 30);
  end
  ld_end(200);
endtask

// LINK DOWN DURING A REPLAY
// A payload flit of a random direction is lost, and the link goes down
// while the receiver holds the flits behind it or the resend is in flight
// (every third round a software retrain instead).
task test_link_down_replay();
  int rounds, d, s, hits[2], in_replay, delay;
  rounds = ld_plusarg_int("rounds", 5);
  delay  = ld_plusarg_int("delay", $urandom_range(20, 60));
  ld_start(1301, delay);
  err_saturate(8, 256);
  wait_cycles(300);
  in_replay = 0;
  for (int r = 0; r < rounds; r++) begin
    wait_cycles($urandom_range(100, 600));
    d = $urandom_range(0, 1);
    s = (model.tx_next_seq[d] + 10) % TB_SEQ_MOD;
    phy.ch[d].target(rgl_channel::TGT_SEQ, 1, s);
    err_wait_hits(d, hits[d] + 1, 2000, $sformatf("loss of flit %0d", s));
    hits[d]++;
    // the gap is open at the receiver from one channel delay on
    wait_cycles(delay + 4 + $urandom_range(0, 2 * delay + 10));
    if (model.rx_held_n[d] != 0) in_replay++;
    rgl_report::info($sformatf(
                     "link down %0d: flit %0d of %s lost, %0d flits held at the receiver",
                     r,
                     s,
                     rgl_ref_model::inst(
                         d
                     ),
                     model.rx_held_n[d]
                     ));
    // every third round a software retrain instead
    if (r % 3 == 2) ld_retrain($urandom_range(0, 1));
    else ld_drop_random(120);
    ld_recover($sformatf("link down %0d during a replay", r), 30);
  end
  if (in_replay == 0)
    rgl_report::error($sformatf(
                      "case not reached: no link down of %0d came while the receiver held flits",
                      rounds
                      ));
  ld_end(200);
endtask

// LINK DOWN DURING A GO-BACK-N
// HOLD_ROOM above the slot count at both ends, so that every loss is
// recovered by go-back-N; the link goes down once the go-back-N resends
// have started on phy_tx (every third round a software retrain instead).
task test_link_down_gbn();
  int rounds, d, s, hits[2], n0;
  longint deadline;
  rounds = ld_plusarg_int("rounds", 5);
  ld_start(1401, ld_plusarg_int("delay", $urandom_range(20, 60)));
  write_reg(0, `RGL_REG_HOLD_ROOM, 511);
  write_reg(1, `RGL_REG_HOLD_ROOM, 511);
  err_saturate(8, 256);
  wait_cycles(300);
  for (int r = 0; r < rounds; r++) begin
    wait_cycles($urandom_range(100, 600));
    d  = $urandom_range(0, 1);
    s  = (model.tx_next_seq[d] + 10) % TB_SEQ_MOD;
    n0 = model.st_tx_resend[d];
    phy.ch[d].target(rgl_channel::TGT_SEQ, 1, s);
    err_wait_hits(d, hits[d] + 1, 2000, $sformatf("loss of flit %0d", s));
    hits[d]++;
    deadline = now + 2000;
    while (model.st_tx_resend[d] == n0) begin
      if (now > deadline) finish($sformatf("no go-back-N resend after the loss of flit %0d", s));
      wait_cycles(1);
    end
    wait_cycles($urandom_range(0, 24));
    rgl_report::info($sformatf(
                     "link down %0d: %0d flits of %s resent in its go-back-N so far",
                     r,
                     model.st_tx_resend[d] - n0,
                     rgl_ref_model::inst(
                         d
                     )
                     ));
    // every third round a software retrain instead
    if (r % 3 == 2) ld_retrain($urandom_range(0, 1));
    else ld_drop_random(120);
    ld_recover($sformatf("link down %0d during a go-back-N", r), 30);
  end
  ld_end(200);
endtask

// LINK DOWN DURING AN L0P CHANGE
// A change is requested by a random end, and the link goes down right after
// the request, after the partner's ack, after the first announcement, or
// just after the switch (every third round a software retrain instead).
// The width in force afterwards is what the
// specification gives for a link exit (the model follows each direction's
// width from the announcements and echoes); traffic must flow at it.
task test_link_down_l0p();
  int rounds, req, code, phase, k, k_ann;
  bit [31:0] v;
  bit e;
  longint deadline;
  rounds = ld_plusarg_int("rounds", 8);
  ld_start(1501, ld_plusarg_int("delay", $urandom_range(8, 60)));
  err_saturate(8, 256);
  wait_cycles(300);
  for (int r = 0; r < rounds; r++) begin
    wait_cycles($urandom_range(100, 400));
    req = $urandom_range(0, 1);
    apb_read(req, `RGL_REG_STATUS, v, e);
    code = $urandom_range(0, TB_NARROWEST - 1);
    if (code >= v[4:3]) code++;
    phase = r % 4;
    k = model.l0p_sent[1-req].size();
    k_ann = model.l0p_sent[0].size();
    l0p_request(req, code, 0);
    deadline = now + 3000;
    case (phase)
      0: wait_cycles($urandom_range(0, 30));
      1: begin
        while (l0p_find_sent(1 - req, `RGL_L0P_OP_ACK, k) < 0 && now < deadline) wait_cycles(1);
        wait_cycles($urandom_range(0, 20));
      end
      2: begin
        while (l0p_find_sent(0, `RGL_L0P_OP_ANNOUNCE, k_ann) < 0 && now < deadline)
        wait_cycles(1);
        wait_cycles($urandom_range(0, 200));
      end
      default: begin
        while (!l0p_both_at(code) && now < deadline) wait_cycles(1);
        wait_cycles($urandom_range(0, 8));
      end
    endcase
    if (now >= deadline)
      rgl_report::error($sformatf(
                        "case not reached: L0p change %0d to %s by %s did not reach phase %0d",
                        r,
                        l0p_x(
                            code
                        ),
                        rgl_ref_model::inst(
                            req
                        ),
                        phase
                        ));
    rgl_report::info($sformatf(
                     "link down %0d in phase %0d of a change to %s by %s (A at x%0d, B at x%0d)",
                     r,
                     phase,
                     l0p_x(
                         code
                     ),
                     rgl_ref_model::inst(
                         req
                     ),
                     model.tx_w[0],
                     model.tx_w[1]
                     ));
    // every third round a software retrain instead
    if (r % 3 == 2) ld_retrain($urandom_range(0, 1));
    else ld_drop_random(120);
    ld_recover($sformatf("link down %0d during an L0p change", r), 30);
    l0p_width_table($sformatf("after link down %0d", r));
    // the width controls settle before the next request
    wait_cycles(1200);
  end
  ld_end(200);
endtask

// BEAT HELD ON m_rx ACROSS A LINK EXIT
// The client of one end holds m_rx_ready low with a beat on m_rx that ends
// at least one packet, and phy_link_up of that end falls. The client keeps
// the beat until both ends are active again and the credit updates of the
// new session have come round, then takes it. The packets that end in the
// held beat are delivered, one that starts or continues in it ends with
// abort, no m_rx_np_done is given for it, and it returns no credits: every
// credit update must carry the pool size plus the credits returned in its
// own session (interface specification, link down under traffic). The
// partner's source pauses while the client holds the beat. Rounds alternate
// the end.
task test_link_down_held_beat();
  int rounds, i;
  longint deadline;
  rounds = ld_plusarg_int("rounds", 6);
  ld_start(2001, ld_plusarg_int("delay", $urandom_range(8, 60)));
  set_traffic(0, 0, 1, 64, 80, -1);
  src[0].enable = 1;
  src[1].enable = 1;
  wait_cycles(300);
  for (int r = 0; r < rounds; r++) begin
    i = r % 2;
    wait_cycles($urandom_range(50, 400));
    // a beat that ends a packet, left waiting on m_rx
    snk[i].always_ready = 0;
    snk[i].ready_pct = 0;
    deadline = now + 2000;
    while (!(vif[i].m_rx_valid === 1'b1 && vif[i].m_rx_ready === 1'b0 &&
             (vif[i].m_rx_end & vif[i].m_rx_seg_valid) != 0)) begin
      if (now > deadline) finish($sformatf("held beat %0d: no beat ending a packet on m_rx", r));
      // take the waiting beat, which ends nothing
      snk[i].ready_pct = (vif[i].m_rx_valid === 1'b1 && vif[i].m_rx_ready === 1'b0) ? 100 : 0;
      wait_cycles(1);
      snk[i].ready_pct = 0;
    end
    src[1-i].enable = 0;
    rgl_report::info($sformatf(
                     "held beat %0d: the client of %s holds a beat ending %0d packets",
                     r,
                     rgl_ref_model::inst(
                         i
                     ),
                     $countones(
                         vif[i].m_rx_end & vif[i].m_rx_seg_valid
                     )
                     ));
    ld_drop(i, $urandom_range(1, 60), $urandom_range(0, 1));
    wait_link(20000, $sformatf("held beat %0d", r));
    // the new session's updates come round while the beat is still held
    wait_cycles(2 * phy.ch[0].delay + 200);
    if (vif[i].m_rx_valid !== 1'b1)
      rgl_report::error($sformatf(
                        "held beat %0d: m_rx_valid of %s fell while m_rx_ready was low",
                        r,
                        rgl_ref_model::inst(
                            i
                        )
                        ));
    snk[i].ready_pct = 80;
    src[1-i].enable = 1;
    ld_recover($sformatf("held beat %0d", r), 30);
  end
  ld_end(200);
  $display(
      "RESULT held beat: %0d and %0d packets delivered from beats held across an exit, %0d and %0d of them after the next session began and returning no credits; %0d and %0d credit updates checked",
      model.st_held_delivered[0], model.st_held_delivered[1], model.st_held_no_return[0],
      model.st_held_no_return[1], model.st_return_checks[0], model.st_return_checks[1]);
  $display(
      "RESULT credit updates missing returns made before their link payload was formed: A %0d (up to %0d cycles), B %0d (up to %0d cycles)",
      model.st_return_late[0], model.st_return_lag_max[0], model.st_return_late[1],
      model.st_return_lag_max[1]);
  for (int k = 0; k < 2; k++) begin
    if (model.st_held_no_return[k] == 0)
      rgl_report::error($sformatf(
                        "case not reached: no packet of direction %0d taken from a held beat in the next session",
                        k
                        ));
    if (model.st_return_checks[k] == 0)
      rgl_report::error($sformatf("no credit update of %s checked", rgl_ref_model::inst(k)));
  end
endtask

// RETRAINING AND LINK DOWNS AT RANDOM POINTS
// Uncorrectable flits at 1E-3 both ways under saturating traffic, and at
// random points a fall of phy_link_up or a software retrain from either end,
// sometimes a retrain while the link is still coming back from a fall.
task test_retrain_random();
  int rounds, kind;
  rounds = ld_plusarg_int("rounds", 10);
  ld_start(1601, ld_plusarg_int("delay", $urandom_range(8, 90)));
  for (int d = 0; d < 2; d++) phy.ch[d].uncorr_rate = 1.0e-3;
  err_saturate(1, 256);
  wait_cycles(300);
  for (int r = 0; r < rounds; r++) begin
    wait_cycles($urandom_range(50, 900));
    kind = $urandom_range(0, 2);
    if (kind == 0) ld_retrain($urandom_range(0, 1));
    else begin
      ld_drop_random();
      if (kind == 2) begin
        wait_cycles($urandom_range(0, 100));
        ld_retrain($urandom_range(0, 1));
      end
    end
    ld_recover($sformatf("event %0d", r), 30);
  end
  ld_end(200);
endtask

// LINK LOSS IN THE MIDDLE OF A FLIT
// At each reduced width, phy_link_up of A falls while A is between two
// beats of a flit and the channel loses every beat while it is low, first
// on an idle link and then under saturating traffic. The link must come
// back and carry traffic.
task test_link_loss_mid_flit();
  int code, beats;
  longint deadline;
  ld_start(1701, ld_plusarg_int("delay", $urandom_range(8, 40)));
  for (code = 1; code <= TB_NARROWEST; code++) begin
    beats = tb_beats_of(code);
    for (int busy = 0; busy < 2; busy++) begin
      // a retrain after the last loss returns the link to full width
      err_saturate(8, 256);
      if (!l0p_both_at(code))
        l0p_change($urandom_range(0, 1), code, $sformatf("change to %s", l0p_x(code)));
      if (!busy) cv_quiet(20000);
      else wait_cycles(300);
      // between two beats of a flit on phy_tx of A
      deadline = now + 2000;
      while (!(model.tx_b[0] == beats / 2 && model.tx_w[0] == tb_lanes_of(code))) begin
        if (now > deadline) finish($sformatf("no flit of A at %s seen", l0p_x(code)));
        wait_cycles(1);
      end
      rgl_report::info($sformatf(
                       "at %s, %s link: phy_link_up of A falls after beat %0d of %0d",
                       l0p_x(
                           code
                       ),
                       busy ? "a busy" : "an idle",
                       beats / 2 - 1,
                       beats
                       ));
      ld_drop(0, $urandom_range(3, 40), 1);
      err_saturate(8, 256);
      ld_recover($sformatf("link loss mid-flit at %s, %s link", l0p_x(code), busy ? "busy" : "idle"),
                 30);
    end
  end
  ld_end(200);
endtask

// RECEIVE RING DRAINED AS A FLIT ARRIVES
// Each round builds a backlog in both receive rings: the clients hold
// m_rx_ready low while 16 cycles of packets of 10 words go out, and the
// sources stop. The sources start again RESTART cycles later, and each
// client releases m_rx_ready so that its ring empties near R0 of the first
// new flit. How the backlog is cut into beats is the block's choice
// (interface specification, receive handshake), and R0 of the first new
// flit moves with the slot phase, so each round measures R0 and the last
// backlog beat taken before R6, and the next round sets its release from
// them: the release moves by the distance between the offset aimed at and
// the offset seen. The aims are R0 - 1, R0 and R0 + 1 in turn, until each
// has been seen in each direction. Every flit's latency rule and every
// packet are checked throughout.
task rd_backlog(int delay);
  for (int i = 0; i < 2; i++) begin
    snk[i].always_ready = 0;
    snk[i].ready_pct = 0;
  end
  src[0].enable = 1;
  src[1].enable = 1;
  wait_cycles(16);
  src[0].enable = 0;
  src[1].enable = 0;
  while (!src[0].idle() || !src[1].idle()) wait_cycles(1);
  wait_cycles(delay + TB_TX_LATENCY + 2 * tb_beats_of(0) + 8);
endtask

function string rd_rel(int x);
  return x == 0 ? "R0" : $sformatf("R0 %s %0d", x < 0 ? "-" : "+", x < 0 ? -x : x);
endfunction

// first in-order payload flit of direction d to arrive after cycle t
function longint rd_first_arrival(int d, longint t);
  longint r;
  r = -1;
  foreach (model.rx_recent[d][k]) if (model.rx_recent[d][k] > t && (r < 0 || model.rx_recent[d][k] < r)) r = model.rx_recent[d][k];
  return r;
endfunction

task test_ring_drain_arrival();
  int delay, restart, rounds, max_rounds, beats_per_flit, aim[2], rel[2], lag_lo[2];
  int drain_time[2], seen_at[2][3];
  longint t0, release_at[2], words[2], r0[2], r0_last[2], pred;
  rgl_packet last_pkt[2];
  bit done;
  delay = ld_plusarg_int("delay", 20);
  max_rounds = ld_plusarg_int("rounds", 40);
  beats_per_flit = tb_beats_of(0);
  bring_up(delay);
  // one body length, so that every round leaves the same backlog
  set_traffic(0, 0, 10, 10, 100, -1);
  src[0].enable = 1;
  src[1].enable = 1;
  wait_cycles(200);

  // time to empty a backlog, seen at m_rx
  rd_backlog(delay);
  t0 = now;
  for (int i = 0; i < 2; i++) begin
    snk[i].always_ready = 1;
    words[i] = snk[i].words;
  end
  wait_cycles(400);
  for (int i = 0; i < 2; i++) drain_time[i] = int'(snk[i].taken_before(now) - t0);
  $display("RESULT ring drain: a backlog of %0d and %0d body words left m_rx in %0d and %0d cycles",
           snk[1].words - words[1], snk[0].words - words[0], drain_time[1], drain_time[0]);
  restart = (drain_time[0] > drain_time[1] ? drain_time[0] : drain_time[1]) + 20;
  rgl_report::info($sformatf(
                   "backlog of 16 cycles emptied %0d (A) and %0d (B) cycles after m_rx_ready rose",
                   drain_time[0],
                   drain_time[1]
                   ));

  // Sink i takes direction 1 - i. The first guess of R0 is the Tx latency
  // and the channel; later rounds put R0 on the flit grid that the last
  // round showed, no earlier than the shortest lag seen.
  for (int i = 0; i < 2; i++) begin
    lag_lo[i] = TB_TX_LATENCY + 1 + delay + beats_per_flit - 1;
    r0_last[i] = -1;
    aim[i] = -1;
    for (int x = 0; x < 3; x++) seen_at[i][x] = 0;
  end
  rounds = 0;
  done = 0;
  while (!done && rounds < max_rounds) begin
    rounds++;
    rd_backlog(delay);
    t0 = now;
    for (int i = 0; i < 2; i++) begin
      pred = t0 + restart + lag_lo[i];
      if (r0_last[i] >= 0)
        pred += ((r0_last[i] - pred) % beats_per_flit + beats_per_flit) % beats_per_flit;
      rel[i] = int'(pred - t0) - drain_time[i] + aim[i];
      release_at[i] = t0 + rel[i];
      r0[i] = -1;
      last_pkt[i] = model.exp_q[1-i].size() ? model.exp_q[1-i][model.exp_q[1-i].size()-1] : null;
      if (last_pkt[i] == null) finish("ring drain: no backlog in the receive ring");
    end
    while (now < t0 + restart || !snk[0].always_ready || !snk[1].always_ready ||
           r0[0] < 0 || r0[1] < 0 || last_pkt[0].word_cycle.size() == 0 ||
           last_pkt[1].word_cycle.size() == 0) begin
      for (int i = 0; i < 2; i++) begin
        if (now >= release_at[i]) snk[i].always_ready = 1;
        if (r0[i] < 0) r0[i] = rd_first_arrival(1 - i, t0 + restart);
      end
      if (now >= t0 + restart) begin
        src[0].enable = 1;
        src[1].enable = 1;
      end
      if (now > t0 + restart + 2000)
        finish("ring drain: the backlog or the first new flit did not arrive");
      wait_cycles(1);
    end
    done = 1;
    for (int i = 0; i < 2; i++) begin
      int off;
      longint last_take;
      // the last backlog word is the last earlier word of the first new flit
      last_take = last_pkt[i].word_cycle[last_pkt[i].word_cycle.size()-1];
      off = int'(last_take - r0[i]);
      rgl_report::info($sformatf(
                       "ring drain round %0d, %s: release in %0d aimed at %s, R0 in %0d (%0d after the restart), last backlog word taken in %s",
                       rounds,
                       i ? "B to A" : "A to B",
                       rel[i],
                       rd_rel(
                           aim[i]
                       ),
                       r0[i],
                       r0[i] - t0 - restart,
                       rd_rel(
                           off
                       )
                       ));
      if (off >= -1 && off <= 1) seen_at[i][off+1]++;
      // the next round from what this one saw
      if (r0[i] - t0 - restart < lag_lo[i]) lag_lo[i] = int'(r0[i] - t0 - restart);
      r0_last[i] = r0[i];
      drain_time[i] = int'(last_take - release_at[i]);
      for (int x = 0; x < 3; x++)
      if (seen_at[i][(aim[i] + 1 + x) % 3] == 0) begin
        aim[i] = (aim[i] + 1 + x) % 3 - 1;
        break;
      end
      if (seen_at[i][0] == 0 || seen_at[i][1] == 0 || seen_at[i][2] == 0) done = 0;
    end
    wait_cycles(delay + 120);
  end
  drain(20000);
  $display("RESULT ring drain: %0d rounds after the first, R0 - 1, R0 and R0 + 1 reached %0d, %0d, %0d times (A to B) and %0d, %0d, %0d times (B to A)",
           rounds, seen_at[1][0], seen_at[1][1], seen_at[1][2], seen_at[0][0], seen_at[0][1],
           seen_at[0][2]);
  for (int d = 0; d < 2; d++) begin
    string l;
    l = "";
    for (int x = 0; x <= 2 * rgl_ref_model::DRAIN_SPAN; x++)
    l = {l, $sformatf(" %0d", model.st_rx_drain_at[d][x])};
    $display(
        "RESULT ring drain %s: flits by the cycle the last earlier word was taken, R0-%0d to R0+%0d:%s; %0d flits at exact Rx latency",
        d ? "B to A" : "A to B", rgl_ref_model::DRAIN_SPAN, rgl_ref_model::DRAIN_SPAN, l,
        model.st_rx_checked[d]);
    for (int x = -1; x <= 1; x++)
      if (model.st_rx_drain_at[d][x+rgl_ref_model::DRAIN_SPAN] == 0)
        rgl_report::error($sformatf(
                          "direction %0d: no flit arrived with the ring emptied in R0%s",
                          d,
                          x == 0 ? "" : x < 0 ? " - 1" : " + 1"
                          ));
  end
  end_checks();
endtask

// THREE GAPS, THE NAK OF THE SECOND LOST
// Three payload flits of A a few numbers apart are made uncorrectable, and
// the flit of B that carries the selective nak of the second is corrupted
// too. Every packet must arrive once and in order, and A's replay rows may
// stay full (NOP flits while words wait) for no longer than the replay timer
// plus one round trip.
task test_three_gaps_lost_nak();
  int s, delay, run, longest, last_full;
  longint deadline;
  delay = ld_plusarg_int("delay", 40);
  err_bring_up(delay, 1801);
  err_saturate(8, 256);
  wait_cycles(400);
  s = (model.tx_next_seq[0] + 20) % TB_SEQ_MOD;
  phy.ch[0].tgt_list = '{s, (s + 4) % TB_SEQ_MOD, (s + 8) % TB_SEQ_MOD};
  phy.ch[0].target(rgl_channel::TGT_SEQS, 3);
  phy.ch[1].target(rgl_channel::TGT_NAK_OF, 1, (s + 4) % TB_SEQ_MOD);
  rgl_report::info($sformatf("flits %0d, %0d and %0d of A lost, and the nak of %0d", s,
                             (s + 4) % TB_SEQ_MOD, (s + 8) % TB_SEQ_MOD, (s + 4) % TB_SEQ_MOD));
  err_wait_hits(0, 3, 2000, "three gaps");
  err_wait_hits(1, 1, 2000, "nak of the second gap");
  // longest run of NOP flits of A sent while its words waited
  run = 0;
  longest = 0;
  last_full = model.st_nop_window_full[0];
  deadline = now + 4000;
  while (now < deadline) begin
    wait_cycles(1);
    if (model.st_nop_window_full[0] != last_full) run++;
    else run = 0;
    last_full = model.st_nop_window_full[0];
    if (run > longest) longest = run;
  end
  $display("RESULT three gaps: A sent NOPs with words waiting for at most %0d cycles in a row",
           longest);
  if (longest > `RGL_DEF_REPLAY_TIMER + 2 * delay + 2 * (TB_TX_LATENCY + 4) + 16)
    rgl_report::error($sformatf(
                      "A's rows stayed full for %0d cycles, more than the replay timer %0d plus one round trip",
                      longest,
                      `RGL_DEF_REPLAY_TIMER
                      ));
  err_finish_traffic(200, max_cycles);
  err_end_checks();
  err_expect(model.st_tx_naks[1] > model.st_rx_naks[0], "the nak of the second gap was not lost");
endtask

// SOAK AT 1E-2 UNCORRECTABLE FLITS
// Saturating traffic both ways, an error-free window, then uncorrectable
// flits at 1E-2 both ways until each direction has sent at least 2,000 new
// flits, every check on. The goodput against the error-free window is
// printed; there is no target at this rate.
task test_soak_1e2();
  int window, base_new[2];
  longint w0[2], w1[2], t1;
  real clean[2], noisy[2];
  if (!$value$plusargs("window=%d", window)) window = 1500;
  err_bring_up(ld_plusarg_int("delay", 80), 1901);
  err_saturate(8, 256);
  wait_cycles(500);
  for (int d = 0; d < 2; d++) w0[d] = snk[1-d].words;
  wait_cycles(window);
  for (int d = 0; d < 2; d++) clean[d] = real'(snk[1-d].words - w0[d]) / window;
  for (int d = 0; d < 2; d++) begin
    phy.ch[d].uncorr_rate = 1.0e-2 / tb_beats_of(0);  // per beat
    base_new[d] = model.st_tx_new[d];
    w1[d] = snk[1-d].words;
  end
  t1 = now;
  while (model.st_tx_new[0] - base_new[0] < 2000 || model.st_tx_new[1] - base_new[1] < 2000) begin
    if (now > t1 + 30000) finish("fewer than 2,000 new flits each way in 30,000 cycles at 1E-2");
    wait_cycles(1);
  end
  for (int d = 0; d < 2; d++) noisy[d] = real'(snk[1-d].words - w1[d]) / (now - t1);
  for (int d = 0; d < 2; d++)
    $display(
        "GOODPUT %0.4f %s at 1E-2 uncorrectable flits (%0.3f body words/cycle over %0d cycles, %0d new flits, %0d bad; %0.3f error-free)",
        noisy[d] / clean[d], d ? "B to A" : "A to B", noisy[d], now - t1,
        model.st_tx_new[d] - base_new[d], model.st_rx_bad[d], clean[d]);
  err_stop_errors();
  err_finish_traffic(0, 30000);
  err_end_checks(0);
endtask

// RX RATE AFTER A STALL
// Saturating traffic of 10-word bodies both ways with m_rx_ready high: the
// block must deliver one flit per cycle without limit of time (interface
// specification, receive timing, Rx rate). Each client then holds m_rx_ready
// low for 40 cycles and raises it for good. The body words taken from m_rx
// per cycle over the next window must still match the error-free rate of a
// window before the stall, whatever backlog the stall left in the ring.
task test_rx_rate_after_stall();
  int window;
  longint w0[2], w1[2];
  real rate_before[2], rate_after[2];
  window = ld_plusarg_int("window", 1500);
  bring_up(ld_plusarg_int("delay", 20));
  set_traffic(0, 0, 10, 10, 100, -1);
  src[0].enable = 1;
  src[1].enable = 1;
  wait_cycles(500);
  for (int d = 0; d < 2; d++) w0[d] = snk[1-d].words;
  wait_cycles(window);
  for (int d = 0; d < 2; d++) rate_before[d] = real'(snk[1-d].words - w0[d]) / window;
  for (int i = 0; i < 2; i++) begin
    snk[i].always_ready = 0;
    snk[i].ready_pct = 0;
  end
  wait_cycles(40);
  for (int i = 0; i < 2; i++) snk[i].always_ready = 1;
  // the first cycles after the stall drain what the credits allowed
  wait_cycles(200);
  for (int d = 0; d < 2; d++) w1[d] = snk[1-d].words;
  wait_cycles(window);
  for (int d = 0; d < 2; d++) begin
    rate_after[d] = real'(snk[1-d].words - w1[d]) / window;
    $display(
        "RESULT Rx rate after a stall %s: %0.2f body words/cycle before the stall, %0.2f after, over %0d cycles",
        d ? "B to A" : "A to B", rate_before[d], rate_after[d], window);
    if (rate_before[d] < 45.0 * TB_SEGS / 8)
      rgl_report::error($sformatf(
                        "direction %0d: only %0.2f words/cycle before the stall, not saturated",
                        d,
                        rate_before[d]
                        ));
    if (rate_after[d] < 0.98 * rate_before[d])
      rgl_report::error($sformatf(
                        "direction %0d: %0.2f body words/cycle after the stall, %0.2f before",
                        d,
                        rate_after[d],
                        rate_before[d]
                        ));
  end
  drain(20000);
endtask
