// TRANSACTION CLIENT
// Shared by the source and sink of one instance in the request/completion
// mode: it issues reads (non-posted) up to a tag limit, stores the partner's
// requests up to store_cap, answers each with a completion and releases the
// request on m_rx_np_done once that completion is accepted on s_tx.
class rgl_txn_client;
  int store_cap = 64;
  int tags = 64;
  int reads_left;
  int writes_left;
  int unsigned read_len_max = 4;
  int unsigned write_len_max = 64;
  int unsigned cpl_len_max = 32;
  int service_max = 0;  // cycles a request waits for its completion, drawn up to this
  rgl_packet cq[3][$];  // packets to send, per class
  rgl_packet cpl_wait[$];
  longint cpl_due[$];
  int stored;  // requests taken from m_rx, completion not yet accepted
  int outstanding;  // reads issued, completion not yet received
  int release_pending;  // m_rx_np_done pulses owed
  // statistics
  int reads_issued;
  int np_taken;
  int np_released;
  int cpl_sent;
  int cpl_received;
  int max_stored;
  int max_outstanding;
  longint store_stalls;  // cycles m_rx_ready was low for lack of request space

  function rgl_packet make(bit [1:0] cls, int unsigned len);
    rgl_packet p;
    p = new();
    p.cls = cls;
    p.len = len;
    p.fill(len);
    return p;
  endfunction

  // new reads and writes, called before each beat is built
  function void refill();
    while (reads_left > 0 && outstanding < tags && cq[`RGL_CLASS_NP].size() < 16) begin
      cq[`RGL_CLASS_NP].push_back(make(`RGL_CLASS_NP, $urandom_range(1, read_len_max)));
      reads_left--;
      outstanding++;
      reads_issued++;
      if (outstanding > max_outstanding) max_outstanding = outstanding;
    end
    while (writes_left > 0 && cq[`RGL_CLASS_P].size() < 4) begin
      cq[`RGL_CLASS_P].push_back(make(`RGL_CLASS_P, $urandom_range(1, write_len_max)));
      writes_left--;
    end
  endfunction

  // a request taken from m_rx: store it and queue its completion after the
  // service time
  function void request_taken(rgl_packet r, longint cyc);
    int unsigned n;
    stored++;
    np_taken++;
    if (stored > max_stored) max_stored = stored;
    if (stored > store_cap)
      rgl_report::error($sformatf(
                        "client store holds %0d requests (room for %0d)", stored, store_cap));
    n = (r.data[0] % cpl_len_max) + 1;
    cpl_wait.push_back(make(`RGL_CLASS_CPL, n));
    cpl_due.push_back(cyc + ((service_max > 0) ? $urandom_range(service_max) : 0));
  endfunction

  // completions whose service time is over join the class queue in order
  function void service(longint cyc);
    while (cpl_due.size() != 0 && cpl_due[0] <= cyc) begin
      cq[`RGL_CLASS_CPL].push_back(cpl_wait.pop_front());
      void'(cpl_due.pop_front());
    end
  endfunction

  function void completion_taken();
    cpl_received++;
    if (outstanding == 0) rgl_report::error("completion received with no read outstanding");
    else outstanding--;
  endfunction

  // a packet of this client accepted on s_tx
  function void accepted(bit [1:0] cls);
    if (cls == `RGL_CLASS_CPL) begin
      stored--;
      cpl_sent++;
      release_pending++;
    end
  endfunction

  function bit done();
    return reads_left == 0 && writes_left == 0 && outstanding == 0 && stored == 0 &&
        release_pending == 0 && cq[0].size() == 0 && cq[1].size() == 0 && cq[2].size() == 0 &&
        cpl_wait.size() == 0;
  endfunction

  function string describe();
    return $sformatf(
        "reads left %0d issued %0d outstanding %0d, requests stored %0d (max %0d), completions sent %0d received %0d, releases owed %0d, queued P/NP/CPL %0d/%0d/%0d",
        reads_left,
        reads_issued,
        outstanding,
        stored,
        max_stored,
        cpl_sent,
        cpl_received,
        release_pending,
        cq[0].size(),
        cq[1].size(),
        cq[2].size()
    );
  endfunction
endclass

// TRANSACTION-LAYER SOURCE
// Drives s_tx with random packets in the segment format. A beat is built in
// the drive phase from the credit flags of the current cycle and held
// unchanged until it is accepted, also across a link down.
class rgl_source;
  string name;
  virtual rgl_port_if vif;

  // knobs
  bit enable = 0;
  int max_packets = -1;  // -1 unlimited
  int gap_pct = 20;  // idle beats, also inside packets
  int partial_pct = 15;  // beat stops early
  int offset_start_pct = 70;
  int unsigned len_min = 1;
  int unsigned len_max = 256;
  bit [2:0] class_mask = 3'b111;
  bit force_next;  // offer a beat in the next cycle whatever the flags
  int pause_open_pct = 0;  // idle cycles after a beat that leaves a packet open
  int pause_len_max = 1;
  int zero_pct = -1;  // share of zero body words, -1 keeps the packet default
  int unsigned np_len_max = 0;  // non-zero: shorter non-posted bodies
  rgl_txn_client client;  // set: packets come from the client's class queues

  // committed state
  bit open;
  rgl_packet cur;
  int sent;
  int generated;
  int started;
  int accepted_beats;
  rgl_packet next_q[$];

  // presented beat
  bit presenting;
  rgl_beat_t beat;
  bit p_open;
  rgl_packet p_cur;
  int p_sent;
  int p_used;  // packets taken from next_q
  bit [2:0] p_classes;  // classes started in the beat
  longint p_since;
  bit [2:0] p_flags;  // flags the beat was built with
  int p_cnt[3];  // client mode: packets taken per class queue
  bit [1:0] p_pick[$];
  int pause_left;
  int pauses;  // pauses inside a packet

  function new(string name, virtual rgl_port_if vif);
    this.name = name;
    this.vif  = vif;
  endfunction

  function void reset_state();
    pause_left = 0;
    open = 0;
    cur = null;
    sent = 0;
    presenting = 0;
  endfunction

  function bit idle();
    return !open && !presenting;
  endfunction

  // packet k places ahead, generated on demand
  function rgl_packet peek(int k);
    rgl_packet p;
    if (!enable) return null;
    while (next_q.size() <= k) begin
      if (max_packets >= 0 && generated >= max_packets) return null;
      p = new();
      p.len_min = len_min;
      p.len_max = len_max;
      if (zero_pct >= 0) p.zero_pct = zero_pct;
      if (!p.randomize()) begin
        rgl_report::error($sformatf("%s: packet randomize failed", name));
        return null;
      end
      if (np_len_max > 0 && p.cls == `RGL_CLASS_NP && p.len > np_len_max) begin
        p.len = $urandom_range(1, np_len_max);
        p.fill(p.len);
      end
      next_q.push_back(p);
      generated++;
    end
    return next_q[k];
  endfunction

  function bit pick_class(rgl_packet p, bit [2:0] allowed);
    int choices[$];
    if (allowed == 0) return 0;
    if (allowed[p.cls]) return 1;
    for (int c = 0; c < 3; c++) if (allowed[c]) choices.push_back(c);
    p.cls = 2'(choices[$urandom_range(choices.size()-1)]);
    if (np_len_max > 0 && p.cls == `RGL_CLASS_NP && p.len > np_len_max) begin
      p.len = $urandom_range(1, np_len_max);
      p.fill(p.len);
    end
    return 1;
  endfunction

  // client mode: next packet of a class whose flag is set, rotating
  int rr;
  function rgl_packet client_next(bit [2:0] allowed, output int c);
    for (int k = 0; k < 3; k++) begin
      c = (rr + k) % 3;
      if (allowed[c] && client.cq[c].size() > p_cnt[c]) return client.cq[c][p_cnt[c]];
    end
    return null;
  endfunction

  function void put_words(int s, int pos, rgl_packet p, int from, int n);
    for (int i = 0; i < n; i++) beat.data[256*s+32*(pos+i)+:32] = p.data[from+i];
  endfunction

  function void build(bit [2:0] flags);
    int nseg_lim, pos, n, rem;
    bit trunc, done, used, last_seg, o;
    rgl_packet p, q;
    int sw;
    bit [2:0] allowed;
    bit ok;
    int qc;

    beat = '{default: '0};
    o = open;
    p = cur;
    sw = sent;
    p_used = 0;
    p_classes = 0;
    p_cnt = '{0, 0, 0};
    p_pick.delete();
    if (client != null) client.refill();
    allowed = flags & class_mask;
    nseg_lim = ($urandom_range(99) < partial_pct) ? $urandom_range(1, TB_SEGS) : TB_SEGS;
    trunc = ($urandom_range(99) < partial_pct);
    done = 0;

    for (int s = 0; s < nseg_lim && !done; s++) begin
      pos = 0;
      used = 0;
      last_seg = (s == nseg_lim - 1);

      // CONTINUE THE OPEN PACKET
      if (o) begin
        rem = p.len - sw;
        n   = (rem < 8) ? rem : 8;
        if (last_seg && trunc && n > 1) n = $urandom_range(1, n);
        put_words(s, 0, p, sw, n);
        sw += n;
        pos  = n;
        used = 1;
        if (sw == p.len) begin
          beat.stop[s] = 1;
          o = 0;
        end else if (pos < 8 || last_seg) begin
          beat.empty[3*s+:3] = 3'(8 - pos);
          done = 1;
        end
      end

      // START A PACKET
      if (!done && !o && pos < 8) begin
        if (client != null) begin
          q  = client_next(allowed, qc);
          ok = (q != null);
        end else begin
          q  = peek(p_used);
          ok = (q != null && pick_class(q, allowed));
        end
        if (ok && (pos == 0 || q.len > 8 - pos) && (pos == 0 || $urandom_range(
                99
            ) < offset_start_pct)) begin
          p_used++;
          if (client != null) begin
            p_cnt[qc]++;
            p_pick.push_back(2'(qc));
          end
          p_classes[q.cls] = 1;
          beat.start[s] = 1;
          beat.offset[3*s+:3] = 3'(pos);
          beat.cls[2*s+:2] = q.cls;
          beat.length[8*s+:8] = 8'(q.len - 1);
          n = (q.len < 8 - pos) ? q.len : 8 - pos;
          if (last_seg && trunc && n > 1) n = $urandom_range(1, n);
          put_words(s, pos, q, 0, n);
          p  = q;
          sw = n;
          pos += n;
          used = 1;
          if (sw == q.len) begin
            beat.stop[s] = 1;
            beat.empty[3*s+:3] = 3'(8 - pos);
            o = 0;
          end else begin
            o = 1;
            if (pos < 8) begin
              beat.empty[3*s+:3] = 3'(8 - pos);
              done = 1;
            end
          end
        end else if (pos == 0) begin
          done = 1;
        end else begin
          beat.empty[3*s+:3] = 3'(8 - pos);
        end
      end

      if (used) beat.seg_valid[s] = 1;
    end

    presenting = (beat.seg_valid != 0);
    p_open = o;
    p_cur = p;
    p_sent = sw;
  endfunction

  function void commit();
    open = p_open;
    cur  = p_open ? p_cur : null;
    sent = p_sent;
    if (client != null) begin
      foreach (p_pick[k]) begin
        void'(client.cq[p_pick[k]].pop_front());
        client.accepted(p_pick[k]);
      end
      if (p_pick.size() != 0) rr = (rr + 1) % 3;
    end else for (int k = 0; k < p_used; k++) void'(next_q.pop_front());
    started += p_used;
    accepted_beats++;
    presenting = 0;
    if (pause_open_pct > 0 && open && $urandom_range(99) < pause_open_pct) begin
      pause_left = $urandom_range(1, pause_len_max);
      pauses++;
    end
  endfunction

  // values of cycle cyc
  function void sample (longint cyc, bit link_quiet);
    bit [2:0] flags;
    if (vif.rst_n !== 1'b1) begin
      reset_state();
      return;
    end
    if (!presenting) return;
    if (vif.s_tx_ready === 1'b1) begin
      commit();
      return;
    end
    flags = vif.s_tx_credit_ready;
    // a link exit clears every flag, and the beat then waits for new ones
    if (!link_quiet) p_flags = p_flags & flags;
    if (link_quiet && ((p_classes & p_flags & ~flags) != 0))
      rgl_report::error($sformatf(
                        "%s: credit flag of class set %b dropped while a beat that starts it waits (flags %b)",
                        name,
                        p_classes,
                        flags
                        ));
  endfunction

  // drive cycle cyc
  function void drive(longint cyc, bit rst_n);
    bit [2:0] flags;
    flags = (vif.s_tx_credit_ready === 3'bxxx) ? 3'b000 : vif.s_tx_credit_ready;
    for (int c = 0; c < 3; c++) if (vif.s_tx_credit_ready[c] !== 1'b1) flags[c] = 0;
    if (!rst_n) presenting = 0;
    else begin
      if (!presenting && force_next && enable) begin
        build(3'b111);
        p_flags = 3'b000;
        p_since = cyc;
      end else if (!presenting && open && pause_left > 0) begin
        pause_left--;
      end else if (!presenting && (enable || open) && $urandom_range(99) >= gap_pct) begin
        build(flags);
        p_flags = flags;
        p_since = cyc;
      end
      force_next = 0;
    end
    vif.s_tx_valid = presenting;
    vif.s_tx_data = beat.data;
    vif.s_tx_seg_valid = presenting ? beat.seg_valid : '0;
    vif.s_tx_start = beat.start;
    vif.s_tx_end = beat.stop;
    vif.s_tx_offset = beat.offset;
    vif.s_tx_empty = beat.empty;
    vif.s_tx_class = beat.cls;
    vif.s_tx_length = beat.length;
  endfunction
endclass
