// HELD RANGES ACROSS WIDTH CHANGES
// Included into class rgl_tests. A flit of the sender is kept bad at the
// receiver, as in held_repeat_spacing, so the receiver sends held ranges
// while its own L0p requests move the link between widths. Timers
// (held-range repeat): the next held range is sent from start +
// HELD_REPEAT, start being the cycle the last one was sent, the cycle in
// which the last beat of its flit is on phy_tx_data. Nothing in the rule
// depends on the width, so each held range must be in the first flit sent at
// or after start + HELD_REPEAT whose message is not a nak, also where the
// two flits have different widths.
//
// On the small build a flit at x1 sends its link payload a cycle later after
// taking it than at x4 or x2. The values of HELD_REPEAT are chosen so that a
// repeat counted from the take and not from the send is seen for certain: at
// 25 a range sent in the last x1 flits is followed by an x4 or x2 flit sent
// exactly 24 cycles later, and at 32 a range sent at x4 or x2 is followed,
// in some of the changes, by an x1 flit sent exactly 32 cycles later. Every
// value is above 16, so that at x1 every other flit is free for the L0p
// messages. Each request waits a random few cycles, so that the switch
// falls at another place among the held ranges each time.

typedef struct {
  int hr;
  int codes[$];
} hw_round_t;

int hw_inst = -1;  // instance watched, -1 for none
longint hw_cyc[$];
bit [21:0] hw_msg[$];
bit [9:0] hw_ack[$];
int hw_lanes[$];  // width of the flit, in lanes
bit hw_running;
int hw_cross[5][5];  // crossing pairs checked, by width index of the two flits
int hw_exact;

// FLITS SENT BY THE WATCHED INSTANCE
// Falling edge plus 1 ps, as in the held_repeat_spacing monitor: each
// non-init flit is logged in the cycle of its last beat, with its width.
task hw_monitor();
  flit_t f;
  rgl_lp_t lp;
  forever begin
    @(negedge vif[0].clk);
    #1;
    if (hw_inst < 0) continue;
    if (vif[hw_inst].rst_n !== 1'b1 || vif[hw_inst].phy_tx_valid !== 1'b1) continue;
    if (!peek_tx_flit(hw_inst, f)) continue;
    lp = rgl_flit_codec::lp(f);
    if (lp.count == `RGL_COUNT_INIT || lp.count > TB_PAY_WORDS) continue;
    hw_cyc.push_back(now);
    hw_msg.push_back(lp.msg);
    hw_ack.push_back(lp.ack);
    hw_lanes.push_back(model.tx_w[hw_inst]);
  end
endtask

task hw_watch(int i);
  if (!hw_running) begin
    hw_running = 1;
    fork
      hw_monitor();
    join_none
  end
  hw_cyc.delete();
  hw_msg.delete();
  hw_ack.delete();
  hw_lanes.delete();
  hw_inst = i;
endtask

function bit hw_is_held(int k);
  return hw_msg[k][`RGL_MSG_KIND] == `RGL_KIND_HELD;
endfunction

function bit hw_is_nak(int k);
  return hw_msg[k][`RGL_MSG_KIND] == `RGL_KIND_CTRL && hw_msg[k][`RGL_MSG_SUB] == `RGL_SUB_NAK;
endfunction

task test_held_repeat_width();
  hw_round_t rounds[$];
  hw_round_t r;
  int rx, tx, s, delay, packets, changes, crossed, from;
  int base[2];
  delay = xt_plusarg_int("delay", $urandom_range(8, 60));
  // widths by code: x4, x2, x1 on the small build, x16 to x2 on the large one
  if (TB_SMALL) begin
    r.hr = 25;
    r.codes = '{2, 0, 2, 1, 2, 0};
    rounds.push_back(r);
    r.hr = 32;
    r.codes = '{2, 0, 2, 1, 2, 1, 2, 0, 2, 0};
    rounds.push_back(r);
    r.hr = 17;
    r.codes = '{2, 0, 1, 2, 0};
    rounds.push_back(r);
  end else begin
    r.hr = 25;
    r.codes = '{3, 0, 3, 1, 2, 0};
    rounds.push_back(r);
    r.hr = 32;
    r.codes = '{3, 1, 3, 2, 3, 0};
    rounds.push_back(r);
    r.hr = 9;
    r.codes = '{1, 2, 1, 0};
    rounds.push_back(r);
  end
  err_seed_channels(173);
  bring_up(delay);
  model.strict = 0;
  for (int i = 0; i < 2; i++) begin
    write_reg(i, `RGL_REG_REPLAY_TIMER, 0);
    write_reg(i, `RGL_REG_NAK_RETRY, 16'hffff);
  end
  set_traffic(0, 0, 24, 64, 100, 0);
  foreach (rounds[v]) begin
    rx = v % 2;
    tx = 1 - rx;
    xt_quiet(3000, $sformatf("before round %0d", v));
    write_reg(rx, `RGL_REG_HELD_REPEAT, rounds[v].hr);
    for (int d = 0; d < 2; d++) base[d] = model.st_delivered[d];
    // the hole: the second new flit from now
    s = (model.tx_next_seq[tx] + 1) % TB_SEQ_MOD;
    phy.ch[tx].target(rgl_channel::TGT_SEQ, 100000, s);
    phy.ch[rx].target(rgl_channel::TGT_NAK, 100000);
    packets = xt_plusarg_int("packets", 16);
    src[tx].max_packets = src[tx].generated + packets;
    src[tx].enable = 1;
    while (!(src[tx].generated == src[tx].max_packets && src[tx].idle() &&
             src[tx].next_q.size() == 0))
      wait_cycles(1);
    src[tx].enable = 0;
    while (model.q_w[tx].size() != 0) wait_cycles(1);
    wait_cycles(2 * TB_TX_LATENCY + 16);
    rgl_report::info($sformatf(
                     "round %0d: hole at %0d in %s's receiver, HELD_REPEAT %0d, %s requests the changes",
                     v,
                     s,
                     rgl_ref_model::inst(
                         rx
                     ),
                     rounds[v].hr,
                     rgl_ref_model::inst(
                         rx
                     )
                     ));
    hw_watch(rx);
    wait_cycles(4 * rounds[v].hr + 100);
    foreach (rounds[v].codes[k]) begin
      from = l0p_code_of(model.tx_w[rx]);
      wait_cycles($urandom_range(0, 63));
      l0p_change(rx, rounds[v].codes[k], $sformatf(
                 "round %0d, change %0d, %s to %s", v, k, l0p_x(from), l0p_x(rounds[v].codes[k])));
      wait_cycles(4 * rounds[v].hr + 100);
    end
    hw_inst = -1;
    changes = rounds[v].codes.size();
    crossed = hw_judge(v, rx, rounds[v].hr, s);
    if (crossed < changes)
      rgl_report::error($sformatf(
                        "round %0d: only %0d pairs of held ranges in flits of two widths for %0d changes",
                        v,
                        crossed,
                        changes
                        ));
    // close the hole: the retrain's go-back-N resends the missing flit
    phy.ch[0].target(rgl_channel::TGT_NONE, 0);
    phy.ch[1].target(rgl_channel::TGT_NONE, 0);
    write_reg(tx, `RGL_REG_CONTROL, 1);
    wait_link(4000, $sformatf("the retrain that closes hole %0d", v));
    drain(4000);
    if (model.st_delivered[tx] - base[tx] != packets)
      rgl_report::error($sformatf(
                        "round %0d: direction %0d delivered %0d packets after the hole closed, expected %0d",
                        v,
                        tx,
                        model.st_delivered[tx] - base[tx],
                        packets
                        ));
  end
  for (int a = 0; a < 5; a++)
    for (int b = 0; b < 5; b++)
      if (hw_cross[a][b] != 0)
        $display("RESULT held-range repeat from x%0d to x%0d: %0d pairs checked for the exact cycle",
                 16 >> a, 16 >> b, hw_cross[a][b]);
  $display("RESULT held-range repeat: %0d pairs checked for the exact cycle in all", hw_exact);
  if (TB_SMALL)
    foreach (hw_need_small[p])
      if (hw_cross[rgl_ref_model::widx(hw_need_small[p][0])][rgl_ref_model::widx(hw_need_small[p][1])] == 0)
        rgl_report::error($sformatf(
                          "no pair of held ranges from x%0d to x%0d was checked",
                          hw_need_small[p][0],
                          hw_need_small[p][1]
                          ));
  for (int i = 0; i < 2; i++) begin
    write_reg(i, `RGL_REG_REPLAY_TIMER, `RGL_DEF_REPLAY_TIMER);
    write_reg(i, `RGL_REG_NAK_RETRY, `RGL_DEF_NAK_RETRY);
  end
  set_traffic(20, 15, 1, 256, 80, 0);
  for (int k = 0; k < 2; k++) src[k].max_packets = src[k].generated + 100;
  run_traffic(max_cycles);
  drain(20000);
endtask

// the width pairs, in lanes, that the small build must have checked
int hw_need_small[4][2] = '{'{1, 4}, '{4, 1}, '{1, 2}, '{2, 1}};

// Every consecutive pair of held ranges logged in one round; returns the
// number of pairs whose flits have different widths.
function int hw_judge(int v, int rx, int hr, int s);
  int n, due, next, crossed, wrong;
  n = 0;
  crossed = 0;
  wrong = 0;
  for (int k = 0; k < hw_cyc.size(); k++) begin
    if (!hw_is_held(k)) continue;
    n++;
    if (hw_msg[k][`RGL_HELD_MISSING] != 10'(s) || hw_ack[k] != 10'(s))
      rgl_report::error($sformatf(
                        "round %0d: held range of %s sent in cycle %0d names missing %0d with acknowledgement %0d, expected %0d for both",
                        v,
                        rgl_ref_model::inst(
                            rx
                        ),
                        hw_cyc[k],
                        hw_msg[k][`RGL_HELD_MISSING],
                        hw_ack[k],
                        s
                        ));
    next = -1;
    for (int j = k + 1; j < hw_cyc.size(); j++)
    if (hw_is_held(j)) begin
      next = j;
      break;
    end
    due = -1;
    for (int j = k + 1; j < hw_cyc.size(); j++)
    if (hw_cyc[j] >= hw_cyc[k] + hr && !hw_is_nak(j)) begin
      due = j;
      break;
    end
    if (next < 0) begin
      if (due >= 0 && hw_cyc[due] < hw_cyc[hw_cyc.size()-1] - 16)
        rgl_report::error($sformatf(
                          "round %0d: %s sent no held range after the one in cycle %0d; expected one in cycle %0d (HELD_REPEAT %0d)",
                          v,
                          rgl_ref_model::inst(
                              rx
                          ),
                          hw_cyc[k],
                          hw_cyc[due],
                          hr
                          ));
      break;
    end
    hw_exact++;
    hw_cross[rgl_ref_model::widx(hw_lanes[k])][rgl_ref_model::widx(hw_lanes[next])]++;
    if (hw_lanes[k] != hw_lanes[next]) crossed++;
    if (next != due) begin
      wrong++;
      rgl_report::error($sformatf(
                        "round %0d: held range of %s sent in cycle %0d at x%0d, %0d cycles after the one sent in cycle %0d at x%0d; expected in cycle %0d at x%0d, the first flit without a nak sent at or after cycle %0d (HELD_REPEAT %0d)",
                        v,
                        rgl_ref_model::inst(
                            rx
                        ),
                        hw_cyc[next],
                        hw_lanes[next],
                        hw_cyc[next] - hw_cyc[k],
                        hw_cyc[k],
                        hw_lanes[k],
                        due < 0 ? -1 : hw_cyc[due],
                        due < 0 ? 0 : hw_lanes[due],
                        hw_cyc[k] + hr,
                        hr
                        ));
    end
  end
  rgl_report::info($sformatf(
                   "round %0d: %s sent %0d held ranges, %0d pairs across a change of width, %0d not in the flit due",
                   v,
                   rgl_ref_model::inst(
                       rx
                   ),
                   n,
                   crossed,
                   wrong
                   ));
  return crossed;
endfunction
