// SEGMENT STREAM PARSER
// Rebuilds packets from client beats and checks the segment rules of the
// specification. The transmit monitor also takes the word stream from it, with
// the link prefix that each start implies.
class rgl_seg_parser;
  string            name;
  int               dir;
  bit               rx_side;  // record per-word cycles
  bit               open;
  rgl_packet        cur;
  int               got;
  longint           appear;  // first cycle the current beat was presented

  // results of the last beat
  rgl_packet        started_q                                             [$];
  rgl_packet        done_q                                                [$];
  bit        [31:0] it_word                                               [$];
  bit               it_pfx                                                [$];
  rgl_packet        it_pkt                                                [$];
  int               it_off                                                [$];

  function new(string name, int dir, bit rx_side);
    this.name = name;
    this.dir = dir;
    this.rx_side = rx_side;
    reset();
  endfunction

  function void reset();
    open = 0;
    cur  = null;
    got  = 0;
  endfunction

  function void fail(string msg);
    rgl_report::error($sformatf("%s: %s", name, msg));
  endfunction

  function void begin_packet(bit [1:0] cls, bit [7:0] length, longint cyc);
    cur = new();
    cur.dir = dir;
    cur.cls = cls;
    cur.len = int'(length) + 1;
    cur.data = new[cur.len];
    if (rx_side) begin
      cur.word_cycle = new[cur.len];
      cur.word_appear = new[cur.len];
      cur.word_pos = new[cur.len];
    end
    cur.t0 = cyc;
    got = 0;
    open = 1;
    if (cls == 2'd3) fail("start with class 3");
    started_q.push_back(cur);
    it_word.push_back(cur.prefix());
    it_pfx.push_back(1);
    it_pkt.push_back(cur);
    it_off.push_back(-1);
  endfunction

  function void add_word(bit [31:0] w, longint cyc, int pos);
    if (!open) return;
    if (got >= cur.len) begin
      fail($sformatf("packet of %0d words carries more words than its length", cur.len));
      return;
    end
    cur.data[got] = w;
    if (rx_side) begin
      cur.word_cycle[got] = cyc;
      cur.word_appear[got] = appear;
      cur.word_pos[got] = pos;
    end
    it_word.push_back(w);
    it_pfx.push_back(0);
    it_pkt.push_back(cur);
    it_off.push_back(got);
    got++;
  endfunction

  function void end_packet(bit cut, longint cyc);
    if (!open) return;
    if (!cut && got != cur.len)
      fail($sformatf("end after %0d words, length field gives %0d", got, cur.len));
    cur.aborted = cut;
    cur.t_end   = cyc;
    done_q.push_back(cur);
    open = 0;
    cur  = null;
  endfunction

  function void parse(const ref rgl_beat_t b, input longint cyc, input longint first_seen);
    int nvalid, off, emp, last, e;
    bit st, sp, ab, was_open;
    appear = first_seen;
    started_q.delete();
    done_q.delete();
    it_word.delete();
    it_pfx.delete();
    it_pkt.delete();
    it_off.delete();

    nvalid = 0;
    while (nvalid < TB_SEGS && b.seg_valid[nvalid]) nvalid++;
    if (nvalid == 0) fail("valid beat without a valid segment 0");
    for (int s = nvalid; s < TB_SEGS; s++)
    if (b.seg_valid[s]) fail($sformatf("segment %0d valid after an invalid one", s));

    for (int s = 0; s < nvalid; s++) begin
      st = b.start[s];
      sp = b.stop[s];
      ab = b.abort[s];
      off = b.offset[3*s+:3];
      emp = b.empty[3*s+:3];
      last = 7 - emp;
      was_open = open;
      if (ab && !sp) fail($sformatf("segment %0d: abort without end", s));
      if (off != 0 && !(st && sp && was_open))
        fail($sformatf("segment %0d: offset %0d without an end followed by a start", s, off));

      // OPEN PACKET
      if (was_open) begin
        if (sp && ab) begin
          // data and empty of an abort segment are not defined
          if (st) fail($sformatf("segment %0d: start in a segment with abort", s));
          end_packet(1, cyc);
          continue;
        end else if (sp) begin
          if (st && off == 0) fail($sformatf("segment %0d: end and start at offset 0", s));
          e = st ? off - 1 : last;
          for (int w = 0; w <= e; w++) add_word(b.data[256*s+32*w+:32], cyc, 8 * s + w);
          end_packet(ab, cyc);
        end else begin
          if (st) fail($sformatf("segment %0d: start while a packet is open", s));
          for (int w = 0; w <= last; w++) add_word(b.data[256*s+32*w+:32], cyc, 8 * s + w);
          if (open && got == cur.len)
            fail($sformatf("segment %0d: packet complete without end", s));
          if (emp != 0 && s != nvalid - 1)
            fail($sformatf("segment %0d: empty %0d inside a packet, not the last segment", s, emp));
          continue;
        end
      end else if (ab) begin
        fail($sformatf("segment %0d: abort with no packet open", s));
        continue;
      end else if (!st) begin
        fail($sformatf("segment %0d: words without a start and no packet open", s));
        continue;
      end

      // START
      if (st) begin
        begin_packet(b.cls[2*s+:2], b.length[8*s+:8], cyc);
        if (!was_open && sp) begin
          for (int w = 0; w <= last; w++) add_word(b.data[256*s+32*w+:32], cyc, 8 * s + w);
          end_packet(ab, cyc);
        end else begin
          for (int w = (was_open ? off : 0); w <= last; w++)
          add_word(b.data[256*s+32*w+:32], cyc, 8 * s + w);
          if (got >= cur.len)
            fail($sformatf("segment %0d: packet of %0d words ends without an end", s, cur.len));
          if (emp != 0 && s != nvalid - 1)
            fail($sformatf("segment %0d: empty %0d after a start, not the last segment", s, emp));
        end
      end
    end
  endfunction
endclass
