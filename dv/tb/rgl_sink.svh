// TRANSACTION-LAYER SINK
// Takes m_rx under random backpressure, rebuilds packets through the segment
// parser, hands them to the model and releases each non-posted packet on
// m_rx_np_done after a random delay.
class rgl_sink;
  string name;
  virtual rgl_port_if vif;
  int dir;  // direction it receives
  rgl_seg_parser parser;

  int ready_pct = 70;
  bit always_ready = 0;
  int np_delay_max = 40;
  bit check_stable = 1;

  longint np_due[$];
  longint last_np_due;
  int np_pulses;
  int beats;
  longint takes[$];  // cycles of the last beats taken
  longint words;
  rgl_packet got_q[$];  // completed packets of the last sample

  bit held_valid;
  rgl_beat_t held_beat;
  longint held_since;
  int np_early;  // pulses given in the cycle of the last word
  int np_same_cycle_pct = 25;
  int np_budget = -1;  // pulses still allowed, -1 without limit
  rgl_txn_client client;  // set: requests are stored and released by the client
  // The block's last exit from active. No release is owed for a request
  // in the beat held on m_rx in that cycle, so none is given.
  longint exit_at = -1;

  function new(string name, virtual rgl_port_if vif, int dir);
    this.name = name;
    this.vif = vif;
    this.dir = dir;
    parser = new({name, " segments"}, dir, 1);
  endfunction

  function void clear_np();
    np_due.delete();
    np_early = 0;
  endfunction

  // non-posted packets that the presented beat ends, from the parser's state
  function int np_ends_in_beat();
    int n;
    bit open;
    bit [1:0] cls;
    open = parser.open;
    cls = open ? parser.cur.cls : 2'd0;
    n = 0;
    for (int s = 0; s < TB_SEGS; s++) begin
      if (vif.m_rx_seg_valid[s] !== 1'b1) break;
      if (vif.m_rx_end[s] === 1'b1 && open) begin
        if (cls == `RGL_CLASS_NP && vif.m_rx_abort[s] !== 1'b1) n++;
        open = 0;
      end
      if (vif.m_rx_start[s] === 1'b1) begin
        cls  = vif.m_rx_class[2*s+:2];
        open = 1;
        if (vif.m_rx_end[s] === 1'b1 && vif.m_rx_offset[3*s+:3] == 0) begin
          if (cls == `RGL_CLASS_NP) n++;
          open = 0;
        end
      end
    end
    return n;
  endfunction

  function rgl_beat_t capture();
    rgl_beat_t b;
    b.data = vif.m_rx_data;
    b.seg_valid = vif.m_rx_seg_valid;
    b.start = vif.m_rx_start;
    b.stop = vif.m_rx_end;
    b.offset = vif.m_rx_offset;
    b.empty = vif.m_rx_empty;
    b.cls = vif.m_rx_class;
    b.length = vif.m_rx_length;
    b.abort = vif.m_rx_abort;
    return b;
  endfunction

  function bit unknown_ctrl();
    return $isunknown(
        {
          vif.m_rx_seg_valid,
          vif.m_rx_start,
          vif.m_rx_end,
          vif.m_rx_offset,
          vif.m_rx_empty,
          vif.m_rx_abort
        }
    );
  endfunction

  // values of cycle cyc
  function void sample (longint cyc);
    rgl_beat_t b;
    longint due;
    got_q.delete();
    if (client != null) client.service(cyc + 1);
    if (vif.rst_n !== 1'b1) begin
      parser.reset();
      np_due.delete();
      held_valid = 0;
      return;
    end
    if (vif.m_rx_valid !== 1'b1) begin
      held_valid = 0;
      return;
    end
    if (unknown_ctrl())
      rgl_report::error($sformatf("%s: unknown control bits with m_rx_valid", name));
    b = capture();
    if (check_stable && held_valid && b != held_beat)
      rgl_report::error($sformatf("%s: m_rx beat changed while m_rx_ready was low", name));
    if (!held_valid) held_since = cyc;
    if (vif.m_rx_ready !== 1'b1) begin
      held_valid = 1;
      held_beat  = b;
      return;
    end
    held_valid = 0;
    beats++;
    takes.push_back(cyc);
    if (takes.size() > 64) void'(takes.pop_front());
    parser.parse(b, cyc, held_since);
    foreach (parser.done_q[k]) begin
      got_q.push_back(parser.done_q[k]);
      if (!parser.done_q[k].aborted) words += parser.done_q[k].len;
      if (client != null) begin
        if (parser.done_q[k].aborted) continue;
        if (parser.done_q[k].cls == `RGL_CLASS_NP) client.request_taken(parser.done_q[k], cyc);
        else if (parser.done_q[k].cls == `RGL_CLASS_CPL) client.completion_taken();
        continue;
      end
      if (held_at_exit(parser.done_q[k], cyc)) begin
        if (!parser.done_q[k].aborted && parser.done_q[k].cls == `RGL_CLASS_NP && np_early > 0)
          np_early--;
        continue;
      end
      if (!parser.done_q[k].aborted && parser.done_q[k].cls == `RGL_CLASS_NP && np_early > 0)
        np_early--;
      else if (!parser.done_q[k].aborted && parser.done_q[k].cls == `RGL_CLASS_NP) begin
        due = cyc + 1 + $urandom_range(np_delay_max);
        last_np_due = (due > last_np_due) ? due : last_np_due + 1;
        np_due.push_back(last_np_due);
      end
    end
  endfunction

  // a packet taken in cycle cyc ends in the beat held across the exit
  function bit held_at_exit(rgl_packet p, longint cyc);
    int n;
    n = p.word_appear.size();
    return exit_at >= 0 && cyc >= exit_at && n != 0 && p.word_appear[n-1] <= exit_at;
  endfunction

  // last beat taken before cycle c, -1 if not in the history
  function longint taken_before(longint c);
    for (int k = takes.size() - 1; k >= 0; k--) if (takes[k] < c) return takes[k];
    return -1;
  endfunction

  // drive cycle cyc
  function void drive(longint cyc, output bit ready);
    if (client != null) begin
      drive_client(ready);
      return;
    end
    ready = always_ready ? 1'b1 : ($urandom_range(99) < ready_pct);
    vif.m_rx_ready = ready;
    if (np_budget != 0 && vif.rst_n === 1'b1 && ready && vif.m_rx_valid === 1'b1 &&
        !(held_valid && exit_at >= 0 && held_since <= exit_at) &&
        (np_due.size() == 0 || np_due[0] > cyc) &&
        $urandom_range(
            99
        ) < np_same_cycle_pct && np_ends_in_beat() != 0) begin
      // release in the cycle the last word is taken
      np_early++;
      if (np_budget > 0) np_budget--;
      vif.m_rx_np_done = 1'b1;
      np_pulses++;
    end else if (np_due.size() != 0 && np_due[0] <= cyc && np_budget != 0) begin
      void'(np_due.pop_front());
      if (np_budget > 0) np_budget--;
      vif.m_rx_np_done = 1'b1;
      np_pulses++;
    end else vif.m_rx_np_done = 1'b0;
  endfunction

  // client mode: ready while the requests that the presented beat ends fit
  // in the store, one release pulse per accepted completion
  function void drive_client(output bit ready);
    int n;
    n = 0;
    if (vif.rst_n === 1'b1 && vif.m_rx_valid === 1'b1 && !unknown_ctrl()) n = np_ends_in_beat();
    ready = (client.store_cap - client.stored >= n);
    if (!ready) client.store_stalls++;
    vif.m_rx_ready = ready;
    if (vif.rst_n === 1'b1 && client.release_pending > 0) begin
      client.release_pending--;
      client.np_released++;
      vif.m_rx_np_done = 1'b1;
      np_pulses++;
    end else vif.m_rx_np_done = 1'b0;
  endfunction
endclass
