// Stimulus, reference model and scoreboard of the transmit packer unit test.

package packer_tb_pkg;

  localparam int LANES = `PACKER_LANES;
  localparam int SEGMENTS = LANES / 2;
  localparam int SEG_WORDS = 8;
  localparam int PAY = 59;
  localparam int BEAT_MAX = SEGMENTS * (SEG_WORDS + 1);
  localparam int SHARE_MAX = (4 * LANES < PAY) ? 4 * LANES : PAY;
  localparam int THRESHOLD = BEAT_MAX + SHARE_MAX;
  localparam int WIDTHS = (LANES > 8) ? 4 : $clog2(LANES) + 1;
  localparam int MAX_ERRORS = 20;
  // The small build presents one 16-word beat of the flit instead of the flit.
  localparam bit SMALL = LANES < 16;
  localparam int BEAT_WORDS = 16;

  typedef struct packed {
    logic        last;  // last body word of a packet
    logic [31:0] word;
  } stream_word_t;

  // PHASES
  typedef enum int {
    PH_RANDOM,
    PH_SATURATE,
    PH_MID_PAUSE,
    PH_WIDTHS,
    PH_RESETS,
    PH_MIXED,
    PH_DRAIN,
    PH_DONE
  } phase_t;

  // ONE CLIENT BEAT
  class beat;
    bit valid[SEGMENTS];
    bit start[SEGMENTS];
    bit stop[SEGMENTS];
    int offset[SEGMENTS];
    int empty[SEGMENTS];
    int cls[SEGMENTS];
    int length[SEGMENTS];
    bit [31:0] data[SEGMENTS][SEG_WORDS];

    function new();
      for (int s = 0; s < SEGMENTS; s++) begin
        valid[s] = 1'b0;
        start[s] = $urandom_range(0, 1);
        stop[s] = $urandom_range(0, 1);
        offset[s] = $urandom_range(0, 7);
        empty[s] = $urandom_range(0, 7);
        cls[s] = $urandom_range(0, 3);
        length[s] = $urandom_range(0, 255);
        for (int i = 0; i < SEG_WORDS; i++) data[s][i] = $urandom();
      end
    endfunction

    function bit [2:0] start_classes();
      bit [2:0] c = 3'd0;
      for (int s = 0; s < SEGMENTS; s++) begin
        if (valid[s] && start[s]) c[cls[s]] = 1'b1;
      end
      return c;
    endfunction
  endclass

  // CLIENT, builds beats by the segment rules of the specification
  class client;
    int pause_pct = 10;
    int mid_pause_pct = 2;
    int cut_pct = 15;
    int short_beat_pct = 15;
    int chain_pct = 60;
    int small_pct = 40;  // packets of 1 to 8 words
    bit saturate = 1'b0;
    bit stopped = 1'b0;

    bit open = 1'b0;
    int remaining = 0;
    bit have_next = 1'b0;
    int next_cls;
    int next_len;
    beat pending;
    beat shown;
    int pause_left = 0;
    int packets = 0;

    function int pick_length();
      int r = $urandom_range(0, 99);
      if (saturate) return $urandom_range(9, 256);
      if (r < small_pct) return $urandom_range(1, 8);
      if (r < small_pct + 35) return $urandom_range(9, 64);
      return $urandom_range(65, 256);
    endfunction

    function void need_next();
      if (!have_next) begin
        next_len  = pick_length();
        next_cls  = $urandom_range(0, 2);
        have_next = 1'b1;
      end
    endfunction

    function void begin_packet(beat b, int s, int pos);
      b.start[s] = 1'b1;
      b.offset[s] = pos;
      b.cls[s] = next_cls;
      b.length[s] = next_len - 1;
      open = 1'b1;
      remaining = next_len;
      have_next = 1'b0;
      packets++;
    endfunction

    // one beat of the stream, or null when the client has nothing to send
    function beat build();
      beat b;
      int  nseg;
      bit  cut;
      int  limit;
      int  pos;
      int  take;
      if (stopped && !open) return null;
      b = new();
      nseg = (!saturate && $urandom_range(0, 99) < short_beat_pct) ? $urandom_range(1, SEGMENTS) :
          SEGMENTS;
      cut = !saturate && $urandom_range(0, 99) < cut_pct;
      for (int s = 0; s < nseg; s++) begin
        limit = (s == nseg - 1 && cut) ? $urandom_range(1, SEG_WORDS) : SEG_WORDS;
        pos = 0;
        b.start[s] = 1'b0;
        b.stop[s] = 1'b0;
        if (!open) begin
          if (stopped) break;
          need_next();
          begin_packet(b, s, 0);
        end else begin
          b.offset[s] = $urandom_range(0, 7);  // not read without a start
          b.cls[s] = $urandom_range(0, 3);
          b.length[s] = $urandom_range(0, 255);
        end
        b.valid[s] = 1'b1;
        take = (remaining < limit - pos) ? remaining : limit - pos;
        pos += take;
        remaining -= take;
        if (remaining == 0) begin
          b.stop[s] = 1'b1;
          open = 1'b0;
          if (pos < limit && !stopped && !b.start[s]) begin
            need_next();
            if (next_len > SEG_WORDS - pos && (saturate || $urandom_range(0, 99) < chain_pct)) begin
              begin_packet(b, s, pos);
              take = limit - pos;
              pos += take;
              remaining -= take;
            end
          end
        end
        b.empty[s] = SEG_WORDS - pos;
        if (!open && stopped) begin
          for (int t = s + 1; t < SEGMENTS; t++) b.valid[t] = 1'b0;
          break;
        end
      end
      return b;
    endfunction

    // next cycle's beat, or null for a pause
    function beat present(bit [2:0] credit_ready);
      if (shown != null) return shown;
      if (pause_left > 0) begin
        pause_left--;
        return null;
      end
      if (pending == null) begin
        if (!saturate && $urandom_range(0, 99) < pause_pct) begin
          pause_left = $urandom_range(0, 3);
          return null;
        end
        if (!saturate && open && $urandom_range(0, 99) < mid_pause_pct) begin
          pause_left = $urandom_range(5, 40);
          return null;
        end
        pending = build();
        if (pending == null) return null;
      end
      if ((pending.start_classes() & ~credit_ready) != 3'd0) return null;
      shown   = pending;
      pending = null;
      return shown;
    endfunction

    function void accepted();
      shown = null;
    endfunction

    function bit idle();
      return stopped && !open && shown == null && pending == null;
    endfunction
  endclass

  // REFERENCE MODEL, placement rule of the specification
  class model;
    stream_word_t queue[$];  // words of earlier beats
    stream_word_t stage[$];  // words of the beat accepted in the previous cycle
    bit [31:0] flit[PAY];
    int count = 0;
    bit closed = 1'b0;
    bit stream_open = 1'b0;
    int client_remaining = 0;
    bit drop = 1'b0;
    bit kept_prev = 1'b0;
    int errors = 0;

    bit p_share_valid;
    int p_share;
    bit p_done;
    int p_count;
    int p_beat = 0;  // beat of the last share, small build
    bit p_beat_done;
    bit p_beat_early;  // x1 on the small build
    bit [31:0] p_flit[PAY];

    int stat_closes = 0;
    int stat_pads = 0;
    int stat_full = 0;
    int stat_new_shares = 0;
    int stat_words = 0;
    int stat_dropped = 0;
    int stat_resets = 0;
    int stat_short_saturated = 0;

    function new();
      foreach (flit[i]) flit[i] = 32'd0;
    endfunction

    function void fail(string text);
      errors++;
      if (errors <= MAX_ERRORS) $display("ERROR: model: %s", text);
    endfunction

    // words of a beat in stream order, prefixes inserted
    function void parse(beat b, bit [2:0] pool, ref stream_word_t words[$]);
      stream_word_t w;
      for (int s = 0; s < SEGMENTS; s++) begin
        if (!b.valid[s]) continue;
        for (int i = 0; i < SEG_WORDS - b.empty[s]; i++) begin
          if (b.start[s] && i == b.offset[s]) begin
            if (client_remaining != 0) fail("client started a packet inside a packet");
            w.last = 1'b0;
            w.word = {1'b1, 2'(b.cls[s]), pool[b.cls[s]], 20'd0, 8'(b.length[s])};
            words.push_back(w);
            client_remaining = b.length[s] + 1;
          end
          if (client_remaining == 0) fail("client word outside a packet");
          client_remaining--;
          w.last = (client_remaining == 0);
          w.word = b.data[s][i];
          words.push_back(w);
          if (w.last && !b.stop[s]) fail("client packet ends without end flag");
        end
      end
    endfunction

    function int share_size(int width, int share_idx);
      int span = (4 * LANES) >> width;
      int base = span * share_idx;
      if (base >= PAY) return 0;  // a last beat without payload words
      return (PAY - base < span) ? PAY - base : span;
    endfunction

    function bit ready_expected(bit active, bit row_free, bit [2:0] credit_ready, beat shown_bus,
                                bit [2:0] bus_starts, bit bus_reserved);
      bit below = (queue.size() + (kept_prev ? BEAT_MAX : 0)) < THRESHOLD;
      bit credit_ok = ((bus_starts & ~credit_ready) == 3'd0) && !bus_reserved;
      return drop || (active && row_free && below && credit_ok);
    endfunction

    // one cycle: placement in T1, then the beat accepted in this cycle
    function void step(bit run, bit slot_start, bit slot_end, int share_idx, int width,
                       bit slot_new, bit link_reset, bit accept, beat b, bit [2:0] pool,
                       bit saturated);
      stream_word_t words[$];
      bit kept = 1'b0;
      p_share_valid = run;
      p_share = share_idx;
      p_done = run && slot_end;
      p_beat_done = 1'b0;
      p_beat_early = SMALL && width == 2;
      if (SMALL && run) begin
        int span = (4 * LANES) >> width;
        p_beat = (span * share_idx) / BEAT_WORDS;
        p_beat_done = ((span * (share_idx + 1)) % BEAT_WORDS) == 0;
      end
      if (link_reset) begin
        // the running slot keeps its words and count, as its first beats may have left
        queue.delete();
        stage.delete();
        if (run && slot_start) begin
          foreach (flit[i]) flit[i] = 32'd0;
          count = 0;
        end
        closed = 1'b1;
        stream_open = 1'b0;
        stat_resets++;
      end else begin
        if (run && slot_start) begin
          foreach (flit[i]) flit[i] = 32'd0;
          count  = 0;
          closed = 1'b0;
        end
        if (run && slot_new && !closed && share_size(width, share_idx) > 0) begin
          int span = (4 * LANES) >> width;
          int base = span * share_idx;
          int size = share_size(width, share_idx);
          int avail = queue.size() + stage.size();
          int n = (avail < size) ? avail : size;
          stream_word_t w;
          for (int i = 0; i < n; i++) begin
            if (queue.size() > 0) w = queue.pop_front();
            else w = stage.pop_front();
            flit[base+i] = w.word;
          end
          stat_new_shares++;
          stat_words += n;
          if (n > 0) count = base + n;
          if (n == size) stat_full++;
          else if (stream_open) begin
            closed = 1'b1;
            stat_closes++;
          end else stat_pads++;
          if (saturated && n < size) stat_short_saturated++;
        end
        while (stage.size() > 0) queue.push_back(stage.pop_front());
      end
      if (accept) begin
        parse(b, pool, words);
        if (link_reset || drop) begin
          stat_dropped++;
        end else begin
          stage = words;
          kept  = 1'b1;
          if (words.size() > 0) stream_open = !words[words.size()-1].last;
        end
      end
      if (link_reset) drop = (client_remaining != 0);
      else drop = drop && (client_remaining != 0);
      kept_prev = kept;
      p_count   = count;
      foreach (flit[i]) p_flit[i] = flit[i];
    endfunction
  endclass

  // ENVIRONMENT, drives the ports at the falling edge and checks at the rising edge
  class env;
    virtual packer_if #(.LANES(LANES)) vif;
    client cl;
    model md;
    phase_t phase = PH_RANDOM;
    int cycle = 0;
    int phase_cycle = 0;
    int phase_len;
    int errors = 0;
    bit checking = 1'b0;
    bit predicted = 1'b0;
    int idle_cycles = 0;
    int accepts = 0;
    int sat_cycles = 0;

    // framing state
    int share_idx = 0;
    int beats = 1;
    bit run = 1'b0;
    int width = 0;
    bit slot_new = 1'b0;
    // link state
    bit active = 1'b1;
    int down_left = 0;
    bit reset_pulse = 1'b0;
    bit [2:0] credit_ready = 3'b111;
    bit [2:0] credit_pool = 3'b000;
    bit row_free = 1'b1;
    beat bus_beat;

    // knobs per phase
    int new_pct;
    int run_pct;
    int credit_pct;
    int row_pct;
    int reset_per_10k;
    bit widths_random;

    function new(virtual packer_if #(.LANES(LANES)) vif, int phase_len);
      this.vif = vif;
      this.phase_len = phase_len;
      cl = new();
      md = new();
      set_phase(PH_RANDOM);
    endfunction

    function void fail(string text);
      errors++;
      if (errors <= MAX_ERRORS) $display("ERROR: cycle %0d: %s", cycle, text);
    endfunction

    function void set_phase(phase_t p);
      phase = p;
      phase_cycle = 0;
      new_pct = 80;
      run_pct = 95;
      credit_pct = 85;
      row_pct = 95;
      reset_per_10k = 0;
      widths_random = 1'b0;
      cl.saturate = 1'b0;
      cl.pause_pct = 10;
      cl.mid_pause_pct = 2;
      case (p)
        PH_SATURATE: begin
          new_pct = 100;
          run_pct = 100;
          credit_pct = 100;
          row_pct = 100;
          cl.saturate = 1'b1;
          cl.pause_left = 0;
          cl.have_next = 1'b0;
        end
        PH_MID_PAUSE: begin
          new_pct = 100;
          run_pct = 100;
          cl.pause_pct = 2;
          cl.mid_pause_pct = 25;
        end
        PH_WIDTHS: begin
          widths_random = 1'b1;
          cl.mid_pause_pct = 8;
        end
        PH_RESETS: reset_per_10k = 40;
        PH_MIXED: begin
          widths_random = 1'b1;
          reset_per_10k = 10;
          cl.mid_pause_pct = 6;
          new_pct = 70;
        end
        PH_DRAIN: begin
          new_pct = 100;
          run_pct = 100;
          credit_pct = 100;
          row_pct = 100;
          cl.stopped = 1'b1;
        end
        default:   ;
      endcase
      $display("packer tb: cycle %0d phase %s", cycle, p.name());
    endfunction

    // FALLING EDGE: next cycle's inputs
    function void drive();
      bit [2:0] held;
      int beat_words;
      // phase sequencing
      if (phase != PH_DRAIN && phase != PH_DONE && phase_cycle >= phase_len) begin
        set_phase(phase == PH_MIXED ? PH_DRAIN : phase_t'(int'(phase) + 1));
      end
      if (phase == PH_DRAIN && cl.idle() && md.queue.size() == 0 && md.stage.size() == 0 &&
          active && phase_cycle > 8) begin
        set_phase(PH_DONE);
      end
      phase_cycle++;

      // link state
      reset_pulse = 1'b0;
      if (active && phase != PH_DRAIN && $urandom_range(0, 9999) < reset_per_10k) begin
        reset_pulse = 1'b1;
        active = 1'b0;
        down_left = $urandom_range(5, 200);
      end else if (!active) begin
        if (down_left > 0) down_left--;
        else active = 1'b1;
      end

      // framing, slot decisions at slot boundaries
      if (!run || share_idx == beats - 1) begin
        run = ($urandom_range(0, 99) < run_pct);
        if (widths_random && run) width = $urandom_range(0, WIDTHS - 1);
        else if (run) width = 0;
        beats = 16 / (LANES >> width);
        share_idx = 0;
        slot_new = active && ($urandom_range(0, 99) < new_pct);
      end else begin
        share_idx++;
      end
      if (!active && !reset_pulse) slot_new = 1'b0;

      // replay rows
      if ($urandom_range(0, 99) >= row_pct) row_free = 1'b0;
      else if ($urandom_range(0, 3) == 0 || row_pct == 100) row_free = 1'b1;

      // credits, held for the classes of a waiting beat
      held = (cl.shown != null) ? cl.shown.start_classes() : 3'd0;
      for (int c = 0; c < 3; c++) begin
        if (!active) credit_ready[c] = 1'b0;
        else
        if (held[c] && credit_ready[c]);
        else if ($urandom_range(0, 7) == 0 || credit_pct == 100) begin
          credit_ready[c] = ($urandom_range(0, 99) < credit_pct);
          credit_pool[c]  = $urandom_range(0, 1);
        end
      end

      // client
      bus_beat = (phase == PH_DONE) ? cl.shown : cl.present(credit_ready);

      vif.link_active = active;
      vif.link_reset = reset_pulse;
      vif.row_free = row_free;
      vif.credit_ready = credit_ready;
      vif.credit_pool = credit_pool;
      vif.tx_run = run;
      vif.tx_slot_start = run && share_idx == 0;
      vif.tx_slot_end = run && share_idx == beats - 1;
      vif.tx_share = 4'(share_idx);
      vif.tx_width = 2'(width);
      vif.slot_new = run && slot_new;
      drive_beat(bus_beat);
    endfunction

    function void drive_beat(beat b);
      beat junk;
      if (b == null) junk = new();
      else junk = b;
      vif.s_tx_valid = (b != null);
      for (int s = 0; s < SEGMENTS; s++) begin
        vif.s_tx_seg_valid[s] = junk.valid[s];
        vif.s_tx_start[s] = junk.start[s];
        vif.s_tx_end[s] = junk.stop[s];
        vif.s_tx_offset[3*s+:3] = 3'(junk.offset[s]);
        vif.s_tx_empty[3*s+:3] = 3'(junk.empty[s]);
        vif.s_tx_class[2*s+:2] = 2'(junk.cls[s]);
        vif.s_tx_length[8*s+:8] = 8'(junk.length[s]);
        for (int i = 0; i < SEG_WORDS; i++) begin
          vif.s_tx_data[256*s+32*i+:32] = junk.data[s][i];
        end
      end
    endfunction

    // RISING EDGE: check the outputs, then step the model
    function void sample ();
      bit [2:0] bus_starts;
      bit bus_reserved;
      bit exp_ready;
      bit accept;
      beat seen;
      cycle++;
      if (!vif.rst_n) return;
      // registered outputs against the prediction of the last cycle
      if (predicted) begin
        if (vif.share_valid !== md.p_share_valid)
          fail($sformatf("share_valid %0b, expected %0b", vif.share_valid, md.p_share_valid));
        if (vif.flit_done !== md.p_done)
          fail($sformatf("flit_done %0b, expected %0b", vif.flit_done, md.p_done));
        if (md.p_share_valid && vif.share !== 4'(md.p_share))
          fail($sformatf("share %0d, expected %0d", vif.share, md.p_share));
        if (vif.flit_count !== 6'(md.p_count))
          fail($sformatf("flit_count %0d, expected %0d", vif.flit_count, md.p_count));
        if (SMALL) begin
          if (md.p_share_valid && vif.beat !== 2'(md.p_beat))
            fail($sformatf("beat %0d, expected %0d", vif.beat, md.p_beat));
          if (vif.beat_done !== md.p_beat_done)
            fail($sformatf("beat_done %0b, expected %0b", vif.beat_done, md.p_beat_done));
          if (vif.beat_early !== md.p_beat_early)
            fail($sformatf("beat_early %0b, expected %0b", vif.beat_early, md.p_beat_early));
          // the beat register holds the flit words of the last share's beat, zero past the payload
          for (int i = 0; i < BEAT_WORDS; i++) begin
            int fw = BEAT_WORDS * md.p_beat + i;
            bit [31:0] want = (fw < PAY) ? md.p_flit[fw] : 32'd0;
            if (vif.flit_words[32*i+:32] !== want) begin
              fail($sformatf(
                   "beat %0d word %0d (flit word %0d) is %h, expected %h (count %0d)",
                   md.p_beat,
                   i,
                   fw,
                   vif.flit_words[32*i+:32],
                   want,
                   md.p_count
                   ));
              break;
            end
          end
        end else begin
          for (int i = 0; i < PAY; i++) begin
            if (vif.flit_words[32*i+:32] !== md.p_flit[i]) begin
              fail($sformatf(
                   "flit word %0d is %h, expected %h (count %0d)",
                   i,
                   vif.flit_words[32*i+:32],
                   md.p_flit[i],
                   md.p_count
                   ));
              break;
            end
          end
        end
      end
      // accept rule
      bus_starts   = 3'd0;
      bus_reserved = 1'b0;
      for (int s = 0; s < SEGMENTS; s++) begin
        if (vif.s_tx_seg_valid[s] && vif.s_tx_start[s]) begin
          if (vif.s_tx_class[2*s+:2] == 2'd3) bus_reserved = 1'b1;
          else bus_starts[vif.s_tx_class[2*s+:2]] = 1'b1;
        end
      end
      exp_ready = md.ready_expected(vif.link_active, vif.row_free, vif.credit_ready, bus_beat,
                                    bus_starts, bus_reserved);
      if (vif.s_tx_ready !== exp_ready) begin
        fail($sformatf(
             "s_tx_ready %0b, expected %0b (drop %0b queued %0d)",
             vif.s_tx_ready,
             exp_ready,
             md.drop,
             md.queue.size()
             ));
      end
      accept = vif.s_tx_valid && vif.s_tx_ready;
      if (vif.accept !== accept) fail("accept is not valid and ready");
      seen = accept ? bus_beat : null;
      if (accept) begin
        accepts++;
        idle_cycles = 0;
        cl.accepted();
      end else if (vif.s_tx_valid) begin
        idle_cycles++;
      end
      if (phase == PH_SATURATE && phase_cycle > 20) sat_cycles++;
      md.step(vif.tx_run, vif.tx_slot_start, vif.tx_slot_end, int'(vif.tx_share),
              int'(vif.tx_width), vif.slot_new, vif.link_reset, accept, seen, vif.credit_pool,
              phase == PH_SATURATE && phase_cycle > 20);
      predicted = 1'b1;
      if (idle_cycles > 5000) begin
        fail("watchdog: a presented beat waited 5000 cycles");
        idle_cycles = 0;
      end
    endfunction

    function bit done();
      return phase == PH_DONE;
    endfunction

    function int report();
      int total = errors + md.errors;
      $display("packer tb: %0d cycles, %0d beats, %0d packets, %0d words placed", cycle, accepts,
               cl.packets, md.stat_words);
      $display("packer tb: new shares %0d, full %0d, padded %0d, closed mid-packet %0d",
               md.stat_new_shares, md.stat_full, md.stat_pads, md.stat_closes);
      $display(
          "packer tb: link resets %0d, dropped beats %0d, short shares while saturated %0d of %0d cycles",
          md.stat_resets, md.stat_dropped, md.stat_short_saturated, sat_cycles);
      if (md.stat_short_saturated != 0) begin
        $display("ERROR: a share was short while the client was saturated");
        total++;
      end
      if (md.stat_closes == 0 || md.stat_pads == 0 || md.stat_resets == 0 || md.stat_dropped == 0) begin
        $display("ERROR: a case was not reached (closes, padding, resets, drops)");
        total++;
      end
      if (md.queue.size() != 0) begin
        $display("ERROR: %0d words left in the model queue", md.queue.size());
        total++;
      end
      return total;
    endfunction
  endclass

endpackage
