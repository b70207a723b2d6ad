// REGISTER, COUNTER, INTERRUPT AND CREDIT-LOSS TESTS
// Included in class rgl_tests. Expected register contents come from the
// register model (rgl_reg_map), expected counts from the reference model where
// it keeps them and otherwise from the event tracker (rgl_reg_tracker), both
// written from the interface specification. A counter window is opened by a
// clearing write to every counter and INT_STATUS and closed by reading them,
// both while the link is quiet, so the counting pipeline's depth, which the
// specification leaves to the design, does not matter. The NOP counter never
// goes quiet; its window ends lie inside runs of NOPs instead.

rgl_reg_map rg_map;
rgl_reg_tracker rg_trk;
bit rg_on;
longint rg_cyc;  // cycle of the last rising edge
bit [31:0] rg_shadow[2][$];  // expected value of each map entry that holds one
bit [31:0] rg_en[2];  // INT_ENABLE
longint rg_en_from[2];
bit rg_irq_hist[2][4096];
bit rg_ready_hist[2][4096];  // phy_ready as driven
bit rg_irq_reported[2];
int rg_starts[2][3];  // packet starts accepted on s_tx by class

// flit rewrite and credit-loss hook
int rg_rw_left[2];
int rg_rw_mode[2];  // 1 reserved message kind, 2 reserved used-word count
int rg_rw_done[2];
bit rg_pend[2];
longint rg_pend_cyc[2];
phy_vec_t rg_pend_data[2];
bit [1:0] rg_pend_state[2][TB_LANES];
int rg_credit_loss_pm[2];  // chance per mille that a credit-update flit is made bad
bit [7:0] rg_credit_sel[2] = '{8'hff, 8'hff};  // selects whose updates may be lost
int rg_credit_seen[2];
int rg_credit_lost[2];

// counter windows
longint rg_clr[2][`RGL_COUNTERS];
longint rg_int_clr[2];
longint rg_snap[2][`RGL_COUNTERS];
longint rg_snap_maybe[2][`RGL_COUNTERS];
int rg_windows;

task rg_start();
  if (rg_on) return;
  rg_on = 1;
  rg_map = new();
  rg_trk = new();
  rg_trk.debug = $test$plusargs("rg_debug");
  for (int i = 0; i < 2; i++) rg_reset_shadow(i);
  fork
    rg_monitor();
    rg_hook();
  join_none
endtask

function void rg_reset_shadow(int i);
  rg_shadow[i].delete();
  foreach (rg_map.regs[k]) rg_shadow[i].push_back(rg_map.regs[k].reset);
  rg_en[i] = 0;
  rg_trk.timer_val[i] = `RGL_DEF_REPLAY_TIMER;
  rg_trk.limit_val[i] = `RGL_DEF_REPLAY_LIMIT;
  model.hold_room[i] = `RGL_DEF_HOLD_ROOM;
endfunction

// PORT MONITOR, rising edge
task rg_monitor();
  bit rst[2], rdy[2], txv[2], rxv[2], rt[2];
  phy_vec_t txd[2], rxd[2];
  int sent_w[2], sent_b[2];
  forever begin
    @(posedge vif[0].clk);
    rg_cyc = now;
    for (int i = 0; i < 2; i++) begin
      rst[i] = vif[i].rst_n === 1'b1;
      rdy[i] = vif[i].phy_ready === 1'b1;
      sent_w[i] = phy.rx_w[i];
      sent_b[i] = phy.rx_b[i];
      txv[i] = rst[i] && vif[i].phy_tx_valid === 1'b1;
      txd[i] = vif[i].phy_tx_data;
      rxv[i] = rst[i] && vif[i].phy_rx_valid === 1'b1;
      rxd[i] = vif[i].phy_rx_data;
      rt[i]  = rst[i] && vif[i].phy_retrain === 1'b1;
      if (rst[i] && vif[i].s_tx_valid === 1'b1 && vif[i].s_tx_ready === 1'b1)
        for (int s = 0; s < TB_SEGS; s++)
        if (vif[i].s_tx_seg_valid[s] === 1'b1 && vif[i].s_tx_start[s] === 1'b1 &&
            vif[i].s_tx_class[2*s+:2] < 3)
          rg_starts[i][vif[i].s_tx_class[2*s+:2]]++;
      rg_irq_hist[i][now%4096]   = vif[i].irq === 1'b1;
      rg_ready_hist[i][now%4096] = vif[i].phy_ready === 1'b1;
      if (!rst[i]) begin
        rg_reset_shadow(i);
        rg_en_from[i] = now + 1;
      end else if (rg_en[i] == 0 && now > rg_en_from[i] && vif[i].irq !== 1'b0 &&
                   !rg_irq_reported[i]) begin
        rg_irq_reported[i] = 1;
        rgl_report::error(
            $sformatf("%s: irq is %b while INT_ENABLE is 0", rgl_ref_model::inst(i), vif[i].irq));
      end
    end
    rg_trk.delay[0] = phy.ch[1].delay;
    rg_trk.delay[1] = phy.ch[0].delay;
    rg_trk.observe(now, rst, rdy, txv, txd, rxv, rxd, rt, sent_w, sent_b);
  end
endtask

// FLIT HOOK, falling edge: phy_tx holds the beat of the next rising edge.
// A flit is judged and rewritten at its last beat, which holds the link
// payload, the CRC and the parity, so the earlier beats stand as sent.
task rg_hook();
  flit_t f;
  rgl_lp_t lp;
  bit [47:0] v;
  int slot;
  forever begin
    @(negedge vif[0].clk);
    for (int i = 0; i < 2; i++) begin
      // a rewritten beat replaces the one pushed at the last edge; the
      // channel's precoding then runs on from the new beat
      if (rg_pend[i]) begin
        rg_pend[i] = 0;
        slot = int'(rg_pend_cyc[i] % rgl_channel::DEPTH);
        if (rg_pend_cyc[i] == rg_cyc && phy.ch[i].line_valid[slot] &&
            phy.ch[i].line_cycle[slot] == rg_pend_cyc[i]) begin
          phy.ch[i].tx_prev = rg_pend_state[i];
          phy.ch[i].line[slot] = phy.ch[i].encode(rg_pend_data[i]);
          rg_rw_done[i]++;
          rgl_report::info($sformatf(
                           "rewrite hook: NOP of %s sent in cycle %0d now carries a reserved %s",
                           rgl_ref_model::inst(
                               i
                           ),
                           rg_pend_cyc[i],
                           rg_rw_mode[i] == 1 ? "message kind" : "used-word count"
                           ));
        end
      end
      if (vif[i].rst_n !== 1'b1 || vif[i].phy_tx_valid !== 1'b1 || !phy.ready) continue;
      if (rg_rw_left[i] == 0 && rg_credit_loss_pm[i] == 0) continue;
      if (!peek_tx_flit(i, f)) continue;
      lp = rgl_flit_codec::lp(f);
      if (lp.count > TB_PAY_WORDS) continue;
      if (rg_rw_left[i] > 0 && lp.count == 0 && (lp.msg[`RGL_MSG_KIND] == `RGL_KIND_CREDIT ||
          lp.msg[`RGL_MSG_KIND] == `RGL_KIND_CTRL && lp.msg[`RGL_MSG_SUB] == `RGL_SUB_NONE)) begin
        v = f[1888+:48];
        if (rg_rw_mode[i] == 1) v[47:46] = `RGL_KIND_RSVD;
        else v[5:0] = 6'(60 + rg_rw_done[i] % 3);
        f[1888+:48] = v;
        f = rgl_flit_codec::protect(f);
        rg_pend_data[i] = rgl_flit_codec::flit_to_beat(f, model.tx_w[i], model.tx_b[i]);
        rg_pend_state[i] = phy.ch[i].tx_prev;
        rg_pend_cyc[i] = rg_cyc + 1;
        rg_pend[i] = 1;
        rg_rw_left[i]--;
      end else if (rg_credit_loss_pm[i] > 0 && lp.msg[`RGL_MSG_KIND] == `RGL_KIND_CREDIT &&
                   rg_credit_sel[i][lp.msg[`RGL_CREDIT_SEL]]) begin
        rg_credit_seen[i]++;
        if ($urandom_range(999) < rg_credit_loss_pm[i]) begin
          phy.ch[i].uncorrectable_flits(1);
          rg_credit_lost[i]++;
        end
      end
    end
  end
endtask

// APB ACCESS WITH THE MODEL'S EXPECTATIONS
function void rg_note_write(int i, bit [11:0] addr, bit [31:0] d, bit [3:0] strb, longint cyc);
  int k;
  bit [31:0] nv;
  k = rg_map.find(addr);
  if (k < 0 || rg_map.regs[k].acc != RG_RW) return;
  nv = rg_map.after_write(k, rg_shadow[i][k], d, strb);
  rg_shadow[i][k] = nv;
  case (rg_map.regs[k].addr)
    `RGL_REG_INT_ENABLE: begin
      rg_en[i] = nv;
      rg_en_from[i] = cyc + 1;
    end
    `RGL_REG_REPLAY_TIMER: rg_trk.timer_val[i] = nv;
    `RGL_REG_REPLAY_LIMIT: rg_trk.limit_val[i] = nv;
    `RGL_REG_HOLD_ROOM: model.hold_room[i] = nv;
    `RGL_REG_BAD_LIMIT: bl_watch.set_limit(i, nv, cyc);
    default: ;
  endcase
endfunction

task rg_write(int i, bit [11:0] addr, bit [31:0] d, bit [3:0] strb = 4'hf, output rgl_apb_req r,
              input bit unmapped = 0);
  r = apb[i].push(1, addr, d, strb);
  apb_wait(r);
  if (r.slverr != unmapped)
    rgl_report::error($sformatf(
                      "%s: write of 0x%03h gave PSLVERR %b, expected %b",
                      rgl_ref_model::inst(
                          i
                      ),
                      addr,
                      r.slverr,
                      unmapped
                      ));
  if (!unmapped) rg_note_write(i, addr, d, strb, r.done_cycle);
endtask

task rg_wr(int i, bit [11:0] addr, bit [31:0] d, bit [3:0] strb = 4'hf);
  rgl_apb_req r;
  rg_write(i, addr, d, strb, r);
endtask

// a read; a read of INT_STATUS also checks irq in its cycle
task rg_read(int i, bit [11:0] addr, output bit [31:0] v, input bit unmapped = 0,
             output longint cyc);
  rgl_apb_req r;
  r = apb[i].push(0, addr);
  apb_wait(r);
  v   = r.rdata;
  cyc = r.done_cycle;
  if (r.slverr != unmapped)
    rgl_report::error($sformatf(
                      "%s: read of 0x%03h gave PSLVERR %b, expected %b",
                      rgl_ref_model::inst(
                          i
                      ),
                      addr,
                      r.slverr,
                      unmapped
                      ));
  // STATUS: phy_ready of the same cycle; full width and L0p idle in these tests
  if (!unmapped && {addr[11:2], 2'b00} == `RGL_REG_STATUS &&
      (v[2] != rg_ready_hist[i][cyc%4096] || v[31:3] != 0))
    rgl_report::error($sformatf(
                      "%s: STATUS reads %h with phy_ready %b in that cycle (bits 31:3 must be 0 at x16 with L0p idle)",
                      rgl_ref_model::inst(
                          i
                      ),
                      v,
                      rg_ready_hist[i][cyc%4096]
                      ));
  if (rg_map.find(
      addr
      ) >= 0 && rg_map.regs[rg_map.find(
      addr
      )].addr == `RGL_REG_INT_STATUS &&
      cyc >= rg_en_from[i] && rg_irq_hist[i][cyc%4096] != |(v & rg_en[i]))
    rgl_report::error($sformatf(
                      "%s: irq is %b in the cycle INT_STATUS reads %h with INT_ENABLE %h",
                      rgl_ref_model::inst(
                          i
                      ),
                      rg_irq_hist[i][cyc%4096],
                      v,
                      rg_en[i]
                      ));
endtask

task rg_rd(int i, bit [11:0] addr, output bit [31:0] v);
  longint c;
  rg_read(i, addr, v, 0, c);
endtask

task rg_expect(int i, bit [11:0] addr, bit [31:0] mask, bit [31:0] want, string what);
  bit [31:0] v;
  rg_rd(i, addr, v);
  if ((v & mask) != (want & mask))
    rgl_report::error(
        $sformatf(
        "%s: %s reads %h, expected %h (mask %h)", rgl_ref_model::inst(i), what, v, want, mask));
endtask

function void rg_check(bit ok, string msg);
  if (!ok) rgl_report::error(msg);
endfunction

// at the rising edge of cycle x (now == x)
task rg_until(longint x);
  while (now < x) wait_cycles(1);
  if (now != x) rgl_report::error($sformatf("test sequencing: cycle %0d missed (now %0d)", x, now));
endtask

task rg_wait_quiet(int k, int limit = 20000);
  longint deadline;
  deadline = now + limit;
  while (!(rg_trk.quiet(
      now - k, now
  ) && src[0].idle() && src[1].idle() && model.pending(
      0, 1
  ) == 0 && model.pending(
      1, 1
  ) == 0)) begin
    if (now > deadline)
      finish($sformatf("link not quiet for %0d cycles within %0d cycles", k, limit));
    wait_cycles(1);
  end
endtask

task rg_sources(bit on);
  src[0].enable = on;
  src[1].enable = on;
endtask

// COUNTER WINDOWS
function longint rg_model_count(int i, int k, output bit has);
  int d;
  d   = 1 - i;
  has = 1;
  case (k)
    `RGL_CNT_TX_FLITS: return model.st_tx_new[i] + model.st_tx_resend[i];
    `RGL_CNT_RX_FLITS: return model.st_rx_payload[d];
    `RGL_CNT_CORRECTED: return model.st_rx_corrected[d];
    `RGL_CNT_BAD: return model.st_rx_bad[d] + rg_trk.reserved_counts_rx[i];
    `RGL_CNT_DUPLICATES: return model.st_rx_dup[d];
    `RGL_CNT_HELD: return model.st_rx_held[d] + model.st_rx_slot_sure[d];
    `RGL_CNT_NAK_SENT: return model.st_tx_naks[i];
    `RGL_CNT_NAK_RECEIVED: return model.st_rx_naks[i];
    `RGL_CNT_GBN_NAKS: return model.st_tx_gbn_naks[i];
    `RGL_CNT_LINK_DOWNS: return model.st_link_downs[i];
    default: begin
      has = 0;
      return 0;
    end
  endcase
endfunction

// events the model cannot place on either side of the block's decision: an
// expected flit that arrives at the end of a release backlog may or may not
// go through its hold slot, and a flit delivered just before a fall of
// phy_link_up may or may not be counted
function longint rg_model_maybe(int i, int k);
  if (k == `RGL_CNT_RX_FLITS) return model.st_rx_payload_maybe[1-i];
  return k == `RGL_CNT_HELD ? model.st_rx_slot_maybe[1-i] : 0;
endfunction

// clear every counter (random data and strobes) and INT_STATUS
task rg_open_window(int i);
  rgl_apb_req r;
  bit has;
  for (int k = 0; k < `RGL_COUNTERS; k++) begin
    rg_write(i, rg_map.cnt_addr(k), $urandom, 4'($urandom_range(0, 15)), r);
    rg_clr[i][k] = r.done_cycle;
    rg_snap[i][k] = rg_model_count(i, k, has);
    rg_snap_maybe[i][k] = rg_model_maybe(i, k);
  end
  rg_write(i, `RGL_REG_INT_STATUS, 32'hff, 4'hf, r);
  rg_int_clr[i] = r.done_cycle;
endtask

task rg_open_windows();
  rg_open_window(0);
  rg_open_window(1);
  wait_cycles(64);
endtask

// read every counter and INT_STATUS and compare with the window's events
task rg_close_window(int i, string what);
  longint rc[`RGL_COUNTERS], ri, w, r;
  bit [31:0] v[`RGL_COUNTERS], vi;
  longint now_model[`RGL_COUNTERS];
  longint now_maybe[`RGL_COUNTERS];
  bit has[`RGL_COUNTERS];
  int lo, hi, n_unsure;
  bit [7:0] want_int;
  string who;
  who = rgl_ref_model::inst(i);
  for (int k = 0; k < `RGL_COUNTERS; k++) begin
    rg_read(i, rg_map.cnt_addr(k), v[k], 0, rc[k]);
    now_model[k] = rg_model_count(i, k, has[k]);
    now_maybe[k] = rg_model_maybe(i, k);
  end
  rg_read(i, `RGL_REG_INT_STATUS, vi, 0, ri);
  wait_cycles(rgl_reg_tracker::LAG + 16);
  rg_windows++;
  for (int k = 0; k < `RGL_COUNTERS; k++) begin
    w = rg_clr[i][k];
    r = rc[k];
    if (k == `RGL_CNT_TX_NOPS) begin
      if (!rg_trk.nop_run(i, w - 12, w + 12) || !rg_trk.nop_run(i, r - 12, r + 12)) begin
        rgl_report::error(
            $sformatf(
            "%s: %s: TX_NOPS window ends (cycles %0d, %0d) are not inside NOP runs", who, what, w, r
            ));
        continue;
      end
      // The cycle in which a NOP is counted is the design's, so the count
      // is taken over the window shifted by up to 12 cycles either way. At
      // one flit per cycle every shift gives the same count.
      lo = rg_trk.count(i, k, w, r - 1);
      hi = lo;
      for (int sh = -12; sh <= 12; sh++) begin
        int c;
        c  = rg_trk.count(i, k, w + sh, r - 1 + sh);
        lo = c < lo ? c : lo;
        hi = c > hi ? c : hi;
      end
    end else begin
      if (!rg_trk.quiet(w - 32, w + 32) || !rg_trk.quiet(r - 32, r + 32)) begin
        rgl_report::error($sformatf(
                          "%s: %s: link not quiet at the ends of the window of %s (cycles %0d, %0d)",
                          who,
                          what,
                          rg_map.cnt_name[k],
                          w,
                          r
                          ));
        continue;
      end
      if (has[k]) begin
        if ((k == `RGL_CNT_RX_FLITS || k == `RGL_CNT_DUPLICATES || k == `RGL_CNT_HELD) &&
            model.rx_lost(1 - i)) begin
          rgl_report::error($sformatf(
                            "%s: %s: the model lost the receive sequence, %s cannot be compared",
                            who,
                            what,
                            rg_map.cnt_name[k]
                            ));
          continue;
        end
        lo = now_model[k] - rg_snap[i][k];
        hi = lo + now_maybe[k] - rg_snap_maybe[i][k];
      end else begin
        lo = rg_trk.count(i, k, w, r - 1, 1);
        n_unsure = rg_trk.count(i, k, w, r - 1, 0);
        hi = lo + n_unsure;
        if (n_unsure != 0)
          rgl_report::info($sformatf(
                           "%s: %s: %0d %s events are within two cycles of an event that decides them",
                           who,
                           what,
                           n_unsure,
                           rg_map.cnt_name[k]
                           ));
      end
    end
    if (v[k] < lo || v[k] > hi)
      rgl_report::error($sformatf(
                        "%s: %s: counter %s reads %0d, expected %0d%s",
                        who,
                        what,
                        rg_map.cnt_name[k],
                        v[k],
                        lo,
                        hi != lo ? $sformatf(
                            " to %0d", hi
                        ) : ""
                        ));
    else rgl_report::debug($sformatf("%s: %s: %s = %0d", who, what, rg_map.cnt_name[k], v[k]));
  end
  // INT_STATUS: each bit set by its events since the clearing write
  w = rg_int_clr[i];
  want_int = 0;
  want_int[`RGL_INT_LINK_UP] = rg_count_list(rg_trk.ups[i], w, ri - 1) != 0;
  want_int[`RGL_INT_LINK_DOWN] = v[`RGL_CNT_LINK_DOWNS] != 0;
  want_int[`RGL_INT_BAD_FLIT] = v[`RGL_CNT_BAD] != 0;
  want_int[`RGL_INT_REPLAY] = v[`RGL_CNT_TIMER_EXPIRIES] != 0;
  want_int[`RGL_INT_RETRAIN] = v[`RGL_CNT_RETRAINS] != 0;
  want_int[`RGL_INT_L0P_DONE] = v[`RGL_CNT_L0P_DONE] != 0;
  want_int[`RGL_INT_L0P_FAIL] = v[`RGL_CNT_L0P_REJECTED] + v[`RGL_CNT_L0P_ABANDONED] != 0;
  want_int[`RGL_INT_PROTOCOL] = v[`RGL_CNT_PROTOCOL_ERRORS] != 0;
  if (vi != {24'h0, want_int})
    rgl_report::error(
        $sformatf(
        "%s: %s: INT_STATUS reads %h, the window's events give %h", who, what, vi, want_int));
  rgl_report::info($sformatf(
                   "%s: %s: counters tx %0d nop %0d rx %0d corr %0d bad %0d dup %0d held %0d nak %0d/%0d ign %0d sel %0d gbn %0d exp %0d retrain %0d l0p %0d/%0d/%0d proto %0d down %0d gbn-nak %0d, INT_STATUS %h",
                   who,
                   what,
                   v[0],
                   v[1],
                   v[2],
                   v[3],
                   v[4],
                   v[5],
                   v[6],
                   v[7],
                   v[8],
                   v[9],
                   v[10],
                   v[11],
                   v[12],
                   v[13],
                   v[14],
                   v[15],
                   v[16],
                   v[17],
                   v[18],
                   v[19],
                   vi
                   ));
endtask

function int rg_count_list(const ref longint q[$], input longint from, input longint to);
  int n;
  n = 0;
  foreach (q[k]) if (q[k] >= from && q[k] <= to) n++;
  return n;
endfunction

task rg_close_windows(string what);
  rg_close_window(0, what);
  rg_close_window(1, what);
endtask

// the flit of instance d whose last beat is next on phy_tx is made
// uncorrectable in that beat; returns the arrival cycle of that beat at the
// partner (R0)
task rg_inject_bad(int d, output longint r0);
  @(negedge vif[0].clk);
  while (model.tx_b[d] != 16 / model.tx_w[d] - 1) @(negedge vif[0].clk);
  phy.ch[d].uncorrectable_flits(1);
  r0 = rg_cyc + 1 + phy.ch[d].delay;
endtask

// REGISTER MAP
// Reset values after the first bring-up, every RW register with random data
// under every single-lane strobe and random strobes, writes to read-only
// registers, RW1C, the pulse registers, unmapped addresses (PSLVERR, reads 0,
// writes ignored), then traffic, and a reset of A with a write in its first
// cycle after reset and reads of the reset values before the link is up.
task test_regs_map();
  bit [31:0] v, d, want;
  bit [11:0] a;
  bit [3:0] strb;
  bit [11:0] unmapped[$];
  bit [31:0] nops[2];
  longint c;
  int n_before;
  rg_start();
  bring_up(rv_plusarg_int("delay", 30));
  model.strict = 1;
  rg_wait_quiet(100);

  // RESET VALUES
  for (int i = 0; i < 2; i++)
    foreach (rg_map.regs[k]) begin
      if (rg_map.regs[k].acc == RG_CNT) continue;
      want = rg_map.regs[k].reset;
      if (rg_map.regs[k].addr == `RGL_REG_STATUS)
        want = 32'h06;  // active, phy_ready, x16, L0p idle
      if (rg_map.regs[k].addr == `RGL_REG_INT_STATUS) want = 32'h01;  // LINK_UP
      rg_expect(i, rg_map.regs[k].addr, '1, want, {rg_map.regs[k].name, " after bring-up"});
    end

  // READ-ONLY REGISTERS KEEP THEIR VALUE
  for (int i = 0; i < 2; i++)
    foreach (rg_map.regs[k]) begin
      if (rg_map.regs[k].acc != RG_RO) continue;
      rg_rd(i, rg_map.regs[k].addr, want);
      rg_wr(i, rg_map.regs[k].addr, $urandom, 4'hf);
      rg_wr(i, rg_map.regs[k].addr, $urandom, 4'($urandom_range(0, 15)));
      rg_expect(i, rg_map.regs[k].addr, '1, want, {rg_map.regs[k].name, " after writes"});
    end

  // RW REGISTERS, STROBES, UNUSED BITS, ADDRESS BITS 1:0
  for (int i = 0; i < 2; i++)
    foreach (rg_map.regs[k]) begin
      if (rg_map.regs[k].acc != RG_RW) continue;
      for (int t = 0; t < 10; t++) begin
        strb = (t == 0) ?
            4'hf : (t < 5) ? 4'(1 << (t - 1)) : (t == 5) ? 4'h0 : 4'($urandom_range(0, 15));
        d = $urandom;
        if (rg_map.regs[k].addr == `RGL_REG_L0P_REQUEST) d[31] = 0;  // no request here
        a = rg_map.regs[k].addr | 12'($urandom_range(0, 3));
        rg_wr(i, a, d, strb);
        rg_expect(i, rg_map.regs[k].addr | 12'($urandom_range(0, 3)), '1, rg_shadow[i][k],
                  $sformatf("%s after writing %h with strobes %b", rg_map.regs[k].name, d, strb));
      end
      rg_wr(i, rg_map.regs[k].addr, rg_map.regs[k].reset);
      rg_expect(i, rg_map.regs[k].addr, '1, rg_map.regs[k].reset, {rg_map.regs[k].name, " restored"
                });
    end

  // PULSE REGISTERS READ 0
  n_before = rg_trk.ev[0][`RGL_CNT_RETRAINS].size();
  rg_wr(0, `RGL_REG_CONTROL, 32'hffff_fffe);
  rg_wr(0, `RGL_REG_CONTROL, 32'h1, 4'b1110);  // lane 0 not written: no retrain
  rg_expect(0, `RGL_REG_CONTROL, '1, 0, "CONTROL");
  rg_wr(0, `RGL_REG_L0P_REQUEST, 32'h8000_0001, 4'b0111);  // go not written: no request
  rg_expect(0, `RGL_REG_L0P_REQUEST, '1, 32'h1, "L0P_REQUEST without go");
  wait_cycles(100);
  rg_check(rg_trk.ev[0][`RGL_CNT_RETRAINS].size() == n_before,
           "A: phy_retrain pulsed after CONTROL writes that did not write bit 0 with 1");
  rg_expect(0, `RGL_REG_L0P_STATUS, '1, 0, "L0P_STATUS after a write without go");
  rg_expect(0, `RGL_REG_STATUS, '1, 32'h06, "STATUS after a write without go");
  rg_wr(0, `RGL_REG_L0P_REQUEST, 0);

  // RW1C
  rg_expect(1, `RGL_REG_INT_STATUS, '1, 32'h1, "INT_STATUS");
  rg_wr(1, `RGL_REG_INT_STATUS, 32'hffff_fffe);
  rg_wr(1, `RGL_REG_INT_STATUS, 32'h1, 4'b1110);
  rg_wr(1, `RGL_REG_INT_STATUS, 32'h0);
  rg_expect(1, `RGL_REG_INT_STATUS, '1, 32'h1, "INT_STATUS after writes that leave bit 0");
  rg_wr(1, `RGL_REG_INT_STATUS, 32'h1, 4'b0001);
  rg_expect(1, `RGL_REG_INT_STATUS, '1, 32'h0, "INT_STATUS after writing 1 to bit 0");

  // UNMAPPED ADDRESSES
  for (int w = 0; w < 'h150; w += 4) if (rg_map.find(12'(w)) < 0) unmapped.push_back(12'(w));
  for (int n = 0; n < 24; n++) unmapped.push_back(12'($urandom_range('h150, 'hfff)));
  // TX_NOPS counts every flit of the idle link, so a write that aliased to
  // it would show as a drop
  for (int i = 0; i < 2; i++) rg_rd(i, rg_map.cnt_addr(`RGL_CNT_TX_NOPS), nops[i]);
  rg_check(nops[0] > 1000 / tb_beats_of(0) && nops[1] > 1000 / tb_beats_of(0),
           "TX_NOPS did not count the idle link");
  for (int i = 0; i < 2; i++)
    foreach (unmapped[u]) begin
      rg_read(i, unmapped[u], v, 1, c);
      rg_check(v == 0, $sformatf(
               "%s: unmapped 0x%03h reads %h, expected 0", rgl_ref_model::inst(i), unmapped[u], v));
      begin
        rgl_apb_req r;
        rg_write(i, unmapped[u], $urandom, 4'($urandom_range(1, 15)), r, 1);
      end
    end
  for (int i = 0; i < 2; i++)
    foreach (rg_map.regs[k])
      if (rg_map.regs[k].fixed)
        rg_expect(i, rg_map.regs[k].addr, '1, rg_shadow[i][k], {
                  rg_map.regs[k].name, " after writes to unmapped addresses"});
  for (int i = 0; i < 2; i++) begin
    rg_rd(i, rg_map.cnt_addr(`RGL_CNT_TX_NOPS), v);
    rg_check(v > nops[i], $sformatf(
             "%s: TX_NOPS fell from %0d to %0d over writes to unmapped addresses",
             rgl_ref_model::inst(
                 i
             ),
             nops[i],
             v
             ));
  end

  // TRAFFIC, THEN A RESET WITH AN ACCESS IN ITS FIRST CYCLE
  set_traffic(20, 15, 1, 256, 70, packets / 2);
  run_traffic(max_cycles);
  drain(20000);
  end_checks();
  rg_reset_with_access(0);
  for (int k = 0; k < 2; k++) src[k].max_packets = src[k].generated + packets / 2;
  run_traffic(max_cycles);
  drain(20000);
  rg_expect(0, `RGL_REG_REPLAY_TIMER, '1, `RGL_DEF_REPLAY_TIMER, "REPLAY_TIMER at the end");
endtask

// Reset of instance i. A write of REPLAY_TIMER is set up in the first cycle
// after reset, then STATUS, INT_STATUS and every counter are read before the
// link is up (all zero), an L0p request is made while the link is not active
// (rejected), and the other registers read their reset values.
task rg_reset_with_access(int i);
  rgl_apb_req w, rq, rs[$];
  bit [31:0] v;
  model.strict = 0;
  rst_req[i] = 1;
  rst_release[i] = now + 2 + 16;
  probe_on_release[i] = 0;
  probe[i] = null;
  rgl_report::info(
      $sformatf("reset of %s with a write in its first cycle after reset", rgl_ref_model::inst(i)));
  while (rst_drv[i]) wait_cycles(1);
  w = apb[i].push(1, `RGL_REG_REPLAY_TIMER, 32'hffff_0321);
  rs.push_back(apb[i].push(0, `RGL_REG_STATUS));
  rs.push_back(apb[i].push(0, `RGL_REG_INT_STATUS));
  for (int k = 0; k < `RGL_COUNTERS; k++) rs.push_back(apb[i].push(0, rg_map.cnt_addr(k)));
  rq = apb[i].push(1, `RGL_REG_L0P_REQUEST, 32'h8000_0001);
  rs.push_back(apb[i].push(0, `RGL_REG_L0P_STATUS));
  rs.push_back(apb[i].push(0, rg_map.cnt_addr(`RGL_CNT_L0P_REJECTED)));
  rs.push_back(apb[i].push(0, `RGL_REG_L0P_REQUEST));
  apb_wait(rs[$]);
  rg_check(w.setup_cycle == release_cycle[i] && !w.aborted && !w.slverr, $sformatf(
           "%s: write set up in cycle %0d, reset ended in cycle %0d (PSLVERR %b)",
           rgl_ref_model::inst(
               i
           ),
           w.setup_cycle,
           release_cycle[i],
           w.slverr
           ));
  rg_note_write(i, `RGL_REG_REPLAY_TIMER, 32'hffff_0321, 4'hf, w.done_cycle);
  rg_check(rs[0].rdata[1:0] != `RGL_LINK_ACTIVE && rs[0].rdata[7:3] == 0, $sformatf(
           "%s: STATUS %h just after reset", rgl_ref_model::inst(i), rs[0].rdata));
  rg_check(rs[1].rdata == 0, $sformatf(
           "%s: INT_STATUS %h just after reset", rgl_ref_model::inst(i), rs[1].rdata));
  for (int k = 0; k < `RGL_COUNTERS; k++)
    rg_check(rs[2+k].rdata == 0, $sformatf(
             "%s: counter %s reads %0d just after reset",
             rgl_ref_model::inst(
                 i
             ),
             rg_map.cnt_name[k],
             rs[2+k].rdata
             ));
  // the request was made before the link became active
  rg_check(
      rg_trk.ups[i].size() == 0 || rg_trk.ups[i][$] < release_cycle[i] ||
               rg_trk.ups[i][$] > rq.done_cycle + 4,
      $sformatf(
      "%s: test sequencing: the link was active when the L0p request was written",
      rgl_ref_model::inst(
          i
      )
      ));
  rg_trk.log(i, `RGL_CNT_L0P_REJECTED, rq.done_cycle);
  rg_check(rs[22].rdata[4:3] == 2 && rs[22].rdata[6:5] == 0, $sformatf(
           "%s: L0P_STATUS %h after a request while the link was not active, expected outcome 2 (rejected)",
           rgl_ref_model::inst(
               i
           ),
           rs[22].rdata
           ));
  rg_check(rs[23].rdata == 1, $sformatf(
           "%s: L0P_REJECTED reads %0d after a request while the link was not active, expected 1",
           rgl_ref_model::inst(
               i
           ),
           rs[23].rdata
           ));
  rg_check(rs[24].rdata == 1, $sformatf(
           "%s: L0P_REQUEST reads %h, expected 1 (go reads 0)", rgl_ref_model::inst(i), rs[24].rdata
           ));
  rg_note_write(i, `RGL_REG_L0P_REQUEST, 32'h8000_0001, 4'hf, rq.done_cycle);
  foreach (rg_map.regs[k])
    if (rg_map.regs[k].fixed)
      rg_expect(i, rg_map.regs[k].addr, '1, rg_shadow[i][k], {rg_map.regs[k].name, " after reset"});
  wait_link(20000, $sformatf("the reset of %s", rgl_ref_model::inst(i)));
  rg_wr(i, `RGL_REG_REPLAY_TIMER, `RGL_DEF_REPLAY_TIMER);
  rg_wr(i, `RGL_REG_L0P_REQUEST, 0);
  model.strict = 1;
endtask

// COUNTERS DRIVEN BY CHANNEL ERRORS
// One counter window over: traffic with correctable errors, traffic with
// uncorrectable flits (naks, selective resends, held flits), the same with no
// hold room at B (go-back-N naks and resends), an
// acknowledgement blackout with a short replay timer (expiries, go-back-N,
// duplicates), and on the idle link NOPs rewritten with a reserved message
// kind (protocol errors) or a reserved used-word count (bad flits) and bad
// NOPs (naks for a number not sent, ignored).
task test_regs_counters();
  rg_start();
  err_seed_channels(811);
  bring_up(rv_plusarg_int("delay", 30));
  model.strict = 0;
  rg_wait_quiet(200);
  rg_open_windows();
  set_traffic(30, 15, 1, 200, 90, -1);
  rg_sources(1);

  // correctable errors
  for (int d = 0; d < 2; d++) begin
    phy.ch[d].correctable_only = 1;
    phy.ch[d].correctable_rate = 0.02;
  end
  wait_cycles(1000);
  err_stop_errors();

  // uncorrectable flits
  for (int d = 0; d < 2; d++) phy.ch[d].uncorr_rate = 0.003;
  wait_cycles(2000);
  err_stop_errors();

  // no hold room at B: flits after a bad one are dropped with go-back-N naks
  rg_sources(0);
  rg_wait_quiet(100);
  rg_wr(1, `RGL_REG_HOLD_ROOM, 511);
  rg_sources(1);
  phy.ch[0].uncorr_rate = 0.003;
  wait_cycles(1500);
  err_stop_errors();
  rg_sources(0);
  rg_wait_quiet(100);
  rg_wr(1, `RGL_REG_HOLD_ROOM, `RGL_DEF_HOLD_ROOM);

  // acknowledgement blackout towards A with a short timer at A
  rg_wr(0, `RGL_REG_REPLAY_TIMER, 150);
  rg_wr(0, `RGL_REG_REPLAY_LIMIT, 0);
  src[0].enable = 1;
  wait_cycles(50);
  phy.ch[1].uncorrectable_flits(480);
  wait_cycles(600);
  rg_sources(0);
  rg_wait_quiet(100);
  rg_wr(0, `RGL_REG_REPLAY_TIMER, `RGL_DEF_REPLAY_TIMER);
  rg_wr(0, `RGL_REG_REPLAY_LIMIT, `RGL_DEF_REPLAY_LIMIT);

  // idle link: reserved kinds and counts, bad NOPs (naks for the same
  // number further apart than NAK_RETRY)
  for (int n = 0; n < 2; n++) begin
    for (int i = 0; i < 2; i++) begin
      rg_rw_mode[i] = 1;
      rg_rw_left[i] = 1;
    end
    wait_cycles(100);
    for (int i = 0; i < 2; i++) begin
      rg_rw_mode[i] = 2;
      rg_rw_left[i] = 1;
    end
    wait_cycles(450);
    for (int i = 0; i < 2; i++) phy.ch[i].uncorrectable_flits(1);
    wait_cycles(450);
  end
  rg_check(rg_rw_done[0] == 4 && rg_rw_done[1] == 4, $sformatf(
           "rewrite hook: %0d and %0d NOPs rewritten, 4 each planned", rg_rw_done[0], rg_rw_done[1]
           ));

  // end of traffic
  for (int k = 0; k < 2; k++) src[k].max_packets = src[k].generated + 40;
  run_traffic(max_cycles);
  drain(20000);
  rg_wait_quiet(1000);
  rg_close_windows("error counters");
  rg_check(rg_trk.reserved_kinds_rx[0] == 2 && rg_trk.reserved_kinds_rx[1] == 2,
           "reserved message kinds not all received good");
  for (int d = 0; d < 2; d++)
    rg_check(model.st_delivered[d] == src[d].generated, $sformatf(
             "direction %0d: %0d packets delivered of %0d sent",
             d,
             model.st_delivered[d],
             src[d].generated
             ));
endtask

// TIMER EXPIRIES, RETRAIN REQUESTS AND LINK DOWNS
// Software retrain (CONTROL), the replay limit reached during an
// acknowledgement blackout, and a fall of phy_link_up at B, in one window.
task test_regs_retrain();
  rgl_apb_req r;
  int n0;
  longint t_black;
  bit [31:0] v;
  rg_start();
  err_seed_channels(812);
  bring_up(rv_plusarg_int("delay", 30));
  model.strict = 0;
  rg_wait_quiet(200);
  rg_open_windows();
  set_traffic(30, 15, 1, 200, 90, -1);
  rg_sources(1);
  wait_cycles(500);

  // software retrain request; the specification gives no delay from the
  // write to the pulse, 8 cycles are allowed
  n0 = rg_trk.ev[0][`RGL_CNT_RETRAINS].size();
  rg_write(0, `RGL_REG_CONTROL, 32'h1, 4'b1110, r);
  wait_cycles(40);
  rg_check(rg_trk.ev[0][`RGL_CNT_RETRAINS].size() == n0,
           "A: phy_retrain pulsed after a CONTROL write without lane 0");
  rg_write(0, `RGL_REG_CONTROL, 32'h1, 4'b0001, r);
  // STATUS while the PHY trains: still active, phy_ready low
  wait_cycles(10);
  rg_expect(0, `RGL_REG_STATUS, '1, {29'h0, 1'b0, `RGL_LINK_ACTIVE},
            "STATUS while the PHY retrains");
  wait_cycles(6);
  rg_check(
      rg_trk.ev[0][`RGL_CNT_RETRAINS].size() == n0 + 1 &&
               rg_trk.ev[0][`RGL_CNT_RETRAINS][$] > r.done_cycle &&
               rg_trk.ev[0][`RGL_CNT_RETRAINS][$] <= r.done_cycle + 8,
      $sformatf(
      "A: %0d phy_retrain pulses within 20 cycles of the CONTROL write in cycle %0d, one expected within 8",
      rg_trk.ev[0][`RGL_CNT_RETRAINS].size() - n0,
      r.done_cycle
      ));
  rg_expect(0, `RGL_REG_CONTROL, '1, 0, "CONTROL after a retrain request");
  wait_cycles(600);

  // replay limit during an acknowledgement blackout towards A. The blackout
  // is a run of 700 bad flits at A, which any bad-flit limit up to 255 would
  // end first, so A's BAD_LIMIT is 0 for its length.
  rg_sources(0);
  rg_wait_quiet(100);
  rg_wr(0, `RGL_REG_REPLAY_TIMER, 120);
  rg_wr(0, `RGL_REG_REPLAY_LIMIT, 2);
  rg_wr(0, `RGL_REG_BAD_LIMIT, 0);
  src[0].enable = 1;
  // acknowledgements of A's new flits come back before the blackout
  wait_cycles(50 * tb_beats_of(0));
  t_black = now;
  phy.ch[1].uncorrectable_flits(700);
  wait_cycles(900);
  rg_sources(0);
  rg_wait_quiet(100);
  rg_wr(0, `RGL_REG_REPLAY_TIMER, `RGL_DEF_REPLAY_TIMER);
  rg_wr(0, `RGL_REG_REPLAY_LIMIT, `RGL_DEF_REPLAY_LIMIT);
  rg_wr(0, `RGL_REG_BAD_LIMIT, `RGL_DEF_BAD_LIMIT);
  rg_check(rg_trk.predicted_retrains[0] >= 1, "case not reached: the replay limit was not reached");
  rg_check(bl_watch.max_run[0] * tb_beats_of(0) >= 200, $sformatf(
           "case not reached: longest run of bad flits at A %0d, 200 cycles of them or more intended",
           bl_watch.max_run[0]
           ));
  rg_check(bl_watch.predicted(0, t_black, now, 0) == 0 && bl_watch.predicted(1, t_black, now, 0
           ) == 0, "a bad-flit retrain was predicted during the acknowledgement blackout");
  rg_check(rg_trk.ev[0][`RGL_CNT_RETRAINS].size() == n0 + 1 + rg_trk.predicted_retrains[0],
           $sformatf(
           "A: %0d retrain requests, expected %0d (one by software, %0d by the replay limit, none by the bad-flit limit)",
           rg_trk.ev[0][`RGL_CNT_RETRAINS].size() - n0,
           1 + rg_trk.predicted_retrains[0],
           rg_trk.predicted_retrains[0]
           ));

  // fall of phy_link_up at B under traffic, with flits of both directions
  // left in the channel
  rg_sources(1);
  wait_cycles(400);
  phy.set_link_up(1, 0);
  rgl_report::info("phy_link_up of B falls");
  wait_cycles(40);
  phy.set_link_up(1, 1);
  rgl_report::info("phy_link_up of B rises");
  wait_link(20000, "a fall of phy_link_up at B");
  rg_sources(1);
  wait_cycles(500);

  for (int k = 0; k < 2; k++) src[k].max_packets = src[k].generated + 40;
  run_traffic(max_cycles);
  drain(20000);
  rg_wait_quiet(1000);
  rg_close_windows("retrain and link-down counters");
  rg_check(
      rg_trk.ev[1][`RGL_CNT_LINK_DOWNS].size() == 1, $sformatf(
      "B left the active state %0d times, once expected", rg_trk.ev[1][`RGL_CNT_LINK_DOWNS].size()
      ));
endtask

// INTERRUPTS
// For each reachable bit at A: the event sets it with the bit masked (irq
// low), enabling it raises irq, writes of other bits and of the bit with its
// byte lane unstrobed leave it, writing 1 clears it and irq falls. irq is
// compared with INT_STATUS & INT_ENABLE at every INT_STATUS read and must be
// low whenever INT_ENABLE is 0.
task test_regs_interrupts();
  rg_start();
  err_seed_channels(813);
  bring_up(rv_plusarg_int("delay", 30));
  model.strict = 0;
  rg_wait_quiet(200);
  rg_irq_case(`RGL_INT_BAD_FLIT, "BAD_FLIT");
  rg_irq_case(`RGL_INT_PROTOCOL, "PROTOCOL");
  rg_irq_case(`RGL_INT_L0P_FAIL, "L0P_FAIL");
  rg_irq_case(`RGL_INT_RETRAIN, "RETRAIN");
  rg_irq_case(`RGL_INT_REPLAY, "REPLAY");
  rg_irq_case(`RGL_INT_LINK_DOWN, "LINK_DOWN");
  rg_irq_case(`RGL_INT_LINK_UP, "LINK_UP");
  rg_wr(0, `RGL_REG_INT_ENABLE, 0);
  model.strict = 1;
  set_traffic(20, 15, 1, 256, 70, packets / 4);
  run_traffic(max_cycles);
  drain(20000);
endtask

task rg_irq_case(int b, string name);
  bit [31:0] v;
  bit [7:0] bit_b;
  rgl_apb_req r;
  bit_b = 8'(1 << b);
  rgl_report::info($sformatf("interrupt %s (bit %0d)", name, b));
  rg_wr(0, `RGL_REG_INT_STATUS, 32'hff);
  rg_wr(0, `RGL_REG_INT_ENABLE, {24'h0, ~bit_b});
  rg_rd(0, `RGL_REG_INT_STATUS, v);
  rg_check(v[b] == 0, $sformatf("A: INT_STATUS %h with %s cleared and no event", v, name));

  // the event
  case (b)
    `RGL_INT_BAD_FLIT: phy.ch[1].uncorrectable_flits(1);
    `RGL_INT_PROTOCOL: begin
      rg_rw_mode[1] = 1;
      rg_rw_left[1] = 1;
    end
    `RGL_INT_L0P_FAIL: begin
      rg_write(0, `RGL_REG_L0P_REQUEST, 32'h8000_0000, 4'hf, r);  // the width in force
      rg_trk.log(0, `RGL_CNT_L0P_REJECTED, r.done_cycle);
    end
    `RGL_INT_RETRAIN: rg_wr(0, `RGL_REG_CONTROL, 1);
    `RGL_INT_REPLAY: begin
      rg_wr(0, `RGL_REG_REPLAY_TIMER, 100);
      src[0].max_packets = src[0].generated + 4;
      src[0].enable = 1;
      phy.ch[1].uncorrectable_flits(300);
    end
    `RGL_INT_LINK_DOWN, `RGL_INT_LINK_UP: begin
      reset_instance(1, 8);
      wait_link(20000, "the reset of B");
    end
    default: ;
  endcase
  wait_cycles(400);
  if (b == `RGL_INT_REPLAY) begin
    rg_wait_quiet(100);
    src[0].enable = 0;
    rg_wr(0, `RGL_REG_REPLAY_TIMER, `RGL_DEF_REPLAY_TIMER);
  end
  if (b == `RGL_INT_L0P_FAIL) begin
    rg_expect(0, `RGL_REG_L0P_STATUS, '1, 32'h10,
              "L0P_STATUS after a request for the width in force");
    rg_expect(0, rg_map.cnt_addr(`RGL_CNT_L0P_REJECTED), '1, 1, "L0P_REJECTED");
    rg_wr(0, rg_map.cnt_addr(`RGL_CNT_L0P_REJECTED), 0);
    rg_wr(0, `RGL_REG_L0P_REQUEST, 0);
  end

  // set while masked
  rg_rd(0, `RGL_REG_INT_STATUS, v);
  rg_check(v[b] == 1, $sformatf("A: INT_STATUS %h, %s not set by its event", v, name));
  // enabled alone
  rg_wr(0, `RGL_REG_INT_ENABLE, {24'h0, bit_b});
  rg_rd(0, `RGL_REG_INT_STATUS, v);
  rg_check(vif[0].irq === 1'b1, $sformatf("A: irq low with %s pending and enabled", name));
  // other bits and an unstrobed lane
  rg_wr(0, `RGL_REG_INT_STATUS, {24'h0, ~bit_b});
  rg_wr(0, `RGL_REG_INT_STATUS, {24'h0, bit_b}, 4'b1110);
  rg_rd(0, `RGL_REG_INT_STATUS, v);
  rg_check(v[b] == 1, $sformatf(
           "A: INT_STATUS %h, %s cleared by a write that did not write it 1", v, name));
  // cleared
  rg_wr(0, `RGL_REG_INT_STATUS, {24'h0, bit_b}, 4'b0001);
  rg_rd(0, `RGL_REG_INT_STATUS, v);
  rg_check(v[b] == 0, $sformatf("A: INT_STATUS %h after writing 1 to %s", v, name));
  rg_check(vif[0].irq === 1'b0, $sformatf("A: irq high after %s was cleared", name));
  rg_wr(0, `RGL_REG_INT_ENABLE, 0);
endtask

// SAME-CYCLE COLLISIONS
// The cycle in which a bad flit sets INT_STATUS bit 2 is found from irq, and
// the cycle in which BAD counts it from reads in every cycle around the
// arrival (two injections, reads on opposite cycle parities). Then a clearing
// write lands in exactly the counting cycle (BAD reads 1 afterwards) and one
// cycle later (reads 0), and a W1C write lands in exactly the setting cycle
// (bit stays set) and one cycle later (cleared).
task test_regs_collisions();
  longint r0, e_int, lat_int, lat_cnt, t;
  int cand[2][$];
  bit [31:0] v;
  rgl_apb_req rq[$], w;
  int lat_ok;
  rg_start();
  bring_up(rv_plusarg_int("delay", 20));
  model.strict = 0;
  rg_wait_quiet(200);

  // INT_STATUS setting cycle from irq
  rg_wr(0, `RGL_REG_INT_STATUS, 32'hff);
  rg_wr(0, `RGL_REG_INT_ENABLE, 32'h4);
  rg_inject_bad(1, r0);
  wait_cycles(120);
  e_int = -1;
  for (t = r0; t < r0 + 100; t++)
    if (rg_irq_hist[0][t%4096]) begin
      e_int = t - 1;
      break;
    end
  rg_check(rg_trk.ev[0][`RGL_CNT_BAD].size() != 0 && rg_trk.ev[0][`RGL_CNT_BAD][$] == r0, $sformatf(
           "test sequencing: the bad flit did not arrive in cycle %0d", r0));
  if (e_int < 0) finish("irq did not rise within 100 cycles of a bad flit with BAD_FLIT enabled");
  lat_int = e_int - r0;
  rgl_report::info($sformatf("BAD_FLIT set %0d cycles after the bad flit arrived", lat_int));
  rg_wr(0, `RGL_REG_INT_ENABLE, 0);
  rg_wr(0, `RGL_REG_INT_STATUS, 32'hff);

  // BAD counting cycle: reads in every cycle over two injections
  for (int pass = 0; pass < 2; pass++) begin
    bit [31:0] base;
    wait_cycles(200);
    rg_rd(0, rg_map.cnt_addr(`RGL_CNT_BAD), base);
    rg_inject_bad(1, r0);
    rg_until(r0 + pass - 2);
    rq.delete();
    for (int m = 0; m < 40; m++) rq.push_back(apb[0].push(0, rg_map.cnt_addr(`RGL_CNT_BAD)));
    apb_wait(rq[$]);
    rg_check(rq[0].done_cycle == r0 + pass, "test sequencing: the reads started late");
    for (int m = 0; m < 40; m++)
    if (rq[m].rdata != base) begin
      // new value in cycle t, old two cycles earlier (or never read before)
      t = rq[m].done_cycle - r0;
      cand[pass].push_back(t - 1);
      if (m > 0) cand[pass].push_back(t - 2);
      break;
    end
  end
  lat_cnt = -1;
  for (int x = 0; x < cand[0].size(); x++)
    for (int y = 0; y < cand[1].size(); y++) if (cand[0][x] == cand[1][y]) lat_cnt = cand[0][x];
  if (lat_cnt < 0) finish("the cycle in which BAD counts a bad flit could not be found");
  rgl_report::info($sformatf("BAD counts %0d cycles after the bad flit arrived", lat_cnt));

  // counter cleared in the cycle it counts, and one cycle later
  for (int off = 0; off < 2; off++) begin
    wait_cycles(200);
    rg_inject_bad(1, r0);
    rg_until(r0 + lat_cnt + off - 2);
    w = apb[0].push(1, rg_map.cnt_addr(`RGL_CNT_BAD), $urandom, 4'($urandom_range(0, 15)));
    apb_wait(w);
    rg_check(w.done_cycle == r0 + lat_cnt + off, "test sequencing: the clearing write was late");
    wait_cycles(20);
    rg_expect(0, rg_map.cnt_addr(`RGL_CNT_BAD), '1, off == 0 ? 1 : 0, $sformatf(
              "BAD after a clearing write %0d cycles after its counting cycle", off));
  end

  // INT_STATUS bit written 1 in the cycle its event sets it, and one later
  for (int off = 0; off < 2; off++) begin
    wait_cycles(200);
    rg_wr(0, `RGL_REG_INT_STATUS, 32'hff);
    rg_inject_bad(1, r0);
    rg_until(r0 + lat_int + off - 2);
    w = apb[0].push(1, `RGL_REG_INT_STATUS, 32'h4, 4'h1);
    apb_wait(w);
    rg_check(w.done_cycle == r0 + lat_int + off, "test sequencing: the W1C write was late");
    wait_cycles(20);
    rg_expect(0, `RGL_REG_INT_STATUS, 32'h4, off == 0 ? 32'h4 : 32'h0, $sformatf(
              "INT_STATUS bit 2 after a W1C write %0d cycles after its setting cycle", off));
  end
  model.strict = 1;
  set_traffic(20, 15, 1, 256, 70, packets / 4);
  run_traffic(max_cycles);
  drain(20000);
endtask

// CREDIT UPDATES LOST TO ERRORS
// A sends at full rate and B little. Flits of B that carry credit updates are
// made uncorrectable: first 90% of them, and traffic must keep flowing; then
// every update of the posted and shared pools, so that A's posted flag falls
// and stays clear, no posted credit is charged, and the other classes keep
// flowing; then none, and everything recovers. The reference model checks
// every charge against the limits that A has received.
task test_credits_update_loss();
  longint clear_from, phase_end;
  int del0, del1;
  bit [15:0] used_p;
  int starts_p, starts_o;
  rg_start();
  err_seed_channels(814);
  bring_up(rv_plusarg_int("delay", 25));
  model.strict = 0;
  set_traffic(0, 10, 16, 256, 100, -1);
  src[1].gap_pct = 90;
  rg_sources(1);
  wait_cycles(500);

  // most updates lost
  rg_credit_loss_pm[1] = 900;
  del0 = model.st_delivered[0];
  wait_cycles(2500);
  del1 = model.st_delivered[0];
  rg_check(del1 - del0 >= 200, $sformatf(
           "only %0d packets A to B while 90%% of credit updates were lost", del1 - del0));
  rgl_report::info($sformatf(
                   "90%% loss: %0d of %0d credit-update flits lost, %0d packets A to B",
                   rg_credit_lost[1],
                   rg_credit_seen[1],
                   del1 - del0
                   ));

  // every update of the posted and shared pools lost
  rg_credit_loss_pm[1] = 1000;
  rg_credit_sel[1] = 8'b1100_0011;
  phase_end = now + 3000;
  clear_from = -1;
  while (now < phase_end) begin
    wait_cycles(1);
    if (vif[0].s_tx_credit_ready[`RGL_CLASS_P] !== 1'b0) clear_from = -1;
    else if (clear_from < 0) begin
      clear_from = now;
      used_p = model.cr_used[0][0];
      starts_p = rg_starts[0][`RGL_CLASS_P];
      starts_o = rg_starts[0][`RGL_CLASS_NP] + rg_starts[0][`RGL_CLASS_CPL];
      del0 = model.st_delivered[0];
    end
  end
  rg_check(clear_from >= 0 && clear_from < phase_end - 1000, $sformatf(
           "A's posted flag was not clear for the last 1000 cycles of the loss of every posted and shared update (clear since %0d)",
           clear_from
           ));
  if (clear_from >= 0) begin
    rg_check(rg_starts[0][`RGL_CLASS_P] == starts_p && model.cr_used[0][0] == used_p, $sformatf(
             "A accepted %0d posted packets (dedicated headers %0d to %0d) while its posted flag was clear",
             rg_starts[0][`RGL_CLASS_P] - starts_p,
             used_p,
             model.cr_used[0][0]
             ));
    rg_check(rg_starts[0][`RGL_CLASS_NP] + rg_starts[0][`RGL_CLASS_CPL] - starts_o >= 50, $sformatf(
             "only %0d non-posted and completion packets accepted by A while the posted flag was clear",
             rg_starts[0][`RGL_CLASS_NP] + rg_starts[0][`RGL_CLASS_CPL] - starts_o
             ));
  end
  rg_credit_loss_pm[1] = 0;
  rg_credit_sel[1] = 8'hff;
  rgl_report::info($sformatf("credit-update flits lost in all: %0d", rg_credit_lost[1]));

  for (int k = 0; k < 2; k++) src[k].max_packets = src[k].generated + 200;
  run_traffic(max_cycles);
  drain(20000);
  wait_cycles(200);
  rg_check(
      vif[0].s_tx_credit_ready === 3'b111, $sformatf(
      "A's credit flags are %b after the losses ended and traffic drained", vif[0].s_tx_credit_ready
      ));
  for (int d = 0; d < 2; d++)
    rg_check(model.st_delivered[d] == src[d].generated, $sformatf(
             "direction %0d: %0d packets delivered of %0d sent",
             d,
             model.st_delivered[d],
             src[d].generated
             ));
endtask

// INIT COUNTEREXAMPLES OF THE PROTOCOL MODEL
// A long channel and an INIT_TIMEOUT at A (written just after reset) shorter
// than the wait for B's first non-init flit: A goes active, times out and
// goes back to init with a new epoch while B's init flits with heard set and
// B's non-init flits carrying the link-init message, both answering A's old
// epoch, are still in the channel. The tracker checks that neither makes A
// active (counterexamples 1 and 2); the link must then come up and carry
// traffic strictly.
task test_regs_init_epoch();
  rgl_apb_req w;
  longint deadline;
  int dly;
  rg_start();
  dly = rv_plusarg_int("delay", 100);
  w = apb[0].push(1, `RGL_REG_INIT_TIMEOUT, 40);
  model.strict = 0;
  phy.ch[0].set_delay(dly);
  phy.ch[1].set_delay(dly);
  deadline = now + 20000;
  while (rg_trk.ev[0][`RGL_CNT_LINK_DOWNS].size() == 0) begin
    if (now > deadline) finish("case not reached: A never timed out in init");
    wait_cycles(1);
  end
  rg_check(!w.slverr && w.done, "INIT_TIMEOUT write failed");
  rgl_report::info("A timed out after entering active");
  rg_wr(0, `RGL_REG_INIT_TIMEOUT, `RGL_DEF_INIT_TIMEOUT);
  wait_link(30000, "A's init time-out");
  check_probe(0, "the first reset");
  check_probe(1, "the first reset");
  rg_check(rg_trk.init_rule_checks[0] >= 2, "case not reached: A entered active once only");
  rgl_report::info($sformatf(
                   "A received in init %0d init flits and %0d non-init flits answering its earlier epoch",
                   rg_trk.stale_init_rx[0],
                   rg_trk.stale_noninit_rx[0]
                   ));
  rg_check(
      rg_trk.stale_init_rx[0] > 0,
      "case not reached: no stale init flit with heard set reached A in init (counterexample 1)");
  rg_check(rg_trk.stale_noninit_rx[0] > 0,
           "case not reached: no stale non-init answer reached A in init (counterexample 2)");
  wait_cycles(300);
  expect_reg(0, rg_map.cnt_addr(`RGL_CNT_LINK_DOWNS), '1, model.st_link_downs[0],
             "LINK_DOWNS of A");
  expect_reg(1, rg_map.cnt_addr(`RGL_CNT_LINK_DOWNS), '1, model.st_link_downs[1],
             "LINK_DOWNS of B");
  expect_reg(0, `RGL_REG_INT_STATUS, 32'h3, 32'h3, "INT_STATUS LINK_UP and LINK_DOWN of A");
  model.strict = 1;
  set_traffic(20, 15, 1, 256, 70, packets / 2);
  run_traffic(max_cycles);
  drain(20000);
endtask
