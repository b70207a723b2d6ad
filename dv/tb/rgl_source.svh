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

  function new(string name, virtual rgl_port_if vif);
    this.name = name;
    this.vif  = vif;
  endfunction

  function void reset_state();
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
      if (!p.randomize()) begin
        rgl_report::error($sformatf("%s: packet randomize failed", name));
        return null;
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
    return 1;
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

    beat = '{default: '0};
    o = open;
    p = cur;
    sw = sent;
    p_used = 0;
    p_classes = 0;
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
        q = peek(p_used);
        if (q != null && pick_class(
                q, allowed
            ) && (pos == 0 || q.len > 8 - pos) && (pos == 0 || $urandom_range(
                99
            ) < offset_start_pct)) begin
          p_used++;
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
    for (int k = 0; k < p_used; k++) void'(next_q.pop_front());
    started += p_used;
    accepted_beats++;
    presenting = 0;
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
