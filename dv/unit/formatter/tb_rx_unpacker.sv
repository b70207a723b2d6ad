// Unit testbench of the receive unpacker.

`timescale 1ns / 1ps

`include "rgl_defs.vh"

// One packet of the reference stream
class rx_packet;
  rand bit [1:0] pkt_class;
  rand bit pool;
  rand int unsigned body_len;
  int unsigned min_len = 8;
  int unsigned max_len = 64;
  bit [31:0] body[];

  constraint c_len {body_len inside {[min_len : max_len]};}
  constraint c_class {pkt_class inside {[0 : 2]};}
  constraint c_pool {pkt_class == 1 -> pool == 0;}

  function void post_randomize();
    body = new[body_len];
    foreach (body[i]) body[i] = $urandom();
  endfunction

  function bit [31:0] prefix();
    bit [31:0] word;
    word = 32'd0;
    word[31] = 1'b1;
    word[30:29] = pkt_class;
    word[28] = pool;
    word[7:0] = 8'(body_len - 1);
    return word;
  endfunction

  function int pool_index();
    return pool ? 3 : int'(pkt_class);
  endfunction
endclass

// One flit as the sequencer presents it, with the reference's counts per beat
class flit_data;
  bit [`RGL_PAY_BITS-1:0] words;
  bit [5:0] count;
  int class3_beat;  // first beat with a class-3 prefix, or -1
  bit open_start;  // a packet is open at the flit's word 0
  int body[`RGL_BEATS];  // body words in each beat
  bit [31:0] first[`RGL_BEATS];  // first body word of each beat
  int stored[`RGL_BEATS];  // words each beat leaves in the ring

  function new();
    class3_beat = -1;
    open_start  = 0;
    foreach (body[i]) begin
      body[i]   = 0;
      first[i]  = 32'd0;
      stored[i] = 0;
    end
  endfunction
endclass

// Packs packets into flits with used counts, padding and a carry across flits
class flit_packer;
  rx_packet expected[$];
  bit [31:0] open_words[$];  // words of the open packet still to place
  bit open_short;
  int pad_pct = 5;
  int short_count_pct = 10;
  int class3_pct = 0;
  int min_len = 8;
  int max_len = 64;
  int long_pct = 0;  // share of packets drawn up to 256 words
  int lead_pad = 0;  // most padding words at the start of a flit with no packet open, by 4
  int zero_pct = 0;  // share of packets whose body words are all zero

  function void restart();
    expected.delete();
    open_words.delete();
    open_short = 0;
  endfunction

  function rx_packet new_packet();
    rx_packet pkt;
    pkt = new();
    pkt.min_len = min_len;
    pkt.max_len = max_len;
    if ($urandom_range(99) < long_pct) pkt.max_len = 256;
    if (!pkt.randomize()) $fatal(1, "packet randomize failed");
    if ($urandom_range(99) < class3_pct) pkt.pkt_class = 2'd3;
    if ($urandom_range(99) < zero_pct) foreach (pkt.body[i]) pkt.body[i] = 32'd0;
    return pkt;
  endfunction

  // words, used count, and per beat of BEAT_WORDS words: body words, first body word, stored words
  function void build(input int beat_words, output flit_data flit);
    int used;
    int beat;
    int lead;
    flit = new();
    flit.words = '0;
    used = 59;
    if ($urandom_range(99) < short_count_pct) used = $urandom_range(59, 1);
    flit.count = 6'(used);
    flit.open_start = open_words.size() > 0;
    // Padding ends at a share boundary, a multiple of 4 words even at x1, so
    // the first prefix after it never is a beat's last word.
    lead = (open_words.size() == 0) ? 4 * $urandom_range(lead_pad / 4) : 0;
    for (int w = 0; w < used; w++) begin
      beat = w / beat_words;
      if (open_words.size() == 0) begin
        if (w < lead || $urandom_range(99) < pad_pct) begin
          flit.words[32*w+:32] = 32'd0;
          continue;
        end else begin
          rx_packet pkt;
          pkt = new_packet();
          expected.push_back(pkt);
          flit.words[32*w+:32] = pkt.prefix();
          flit.stored[beat]++;
          if (pkt.pkt_class == 2'd3 && flit.class3_beat < 0) flit.class3_beat = beat;
          open_short = (pkt.body_len < 8);
          foreach (pkt.body[i]) open_words.push_back(pkt.body[i]);
          continue;
        end
      end
      flit.words[32*w+:32] = open_words.pop_front();
      if (flit.body[beat] == 0) flit.first[beat] = flit.words[32*w+:32];
      flit.body[beat]++;
      flit.stored[beat]++;
    end
  endfunction
endclass

// Beat record for the latency check, one per delivered beat
class beat_record;
  longint r2_cycle;
  int beat;
  int body_words;
  int words_before;
  bit has_class3;
  bit [31:0] first_body;
  int flit_body;  // body words of the whole flit, on beat 0
  int lead;  // lead beat of the flit, on beat 0
  bit open_start;
  bit bypassed;
  bit armed;
  int epoch;
endclass

module tb;
  parameter LANES = 16;
  localparam SEGMENTS = LANES / 2;
  // the large build takes a flit a cycle, the small one a flit as four beats
  localparam BEATS = (LANES >= 16) ? 1 : `RGL_BEATS;
  localparam IN_WORDS = (LANES >= 16) ? `RGL_PAY_WORDS : `RGL_BEAT_WORDS;
  localparam FLIT_CYCLES = BEATS;  // flit cadence at full width

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg link_active = 1'b0;
  reg link_reset = 1'b0;
  reg in_valid = 1'b0;
  reg [IN_WORDS*32-1:0] in_words = '0;
  reg [`RGL_BEAT_W-1:0] in_beat = '0;
  reg [`RGL_COUNT_W-1:0] in_count = '0;
  reg in_deliver = 1'b0;
  reg in_lead_valid = 1'b0;
  reg [`RGL_BEAT_W-1:0] in_lead_beat = '0;
  reg [`RGL_BEAT_BITS-1:0] in_lead_words = '0;
  reg m_rx_ready = 1'b1;
  wire m_rx_valid;
  wire [SEGMENTS*256-1:0] m_rx_data;
  wire [SEGMENTS-1:0] m_rx_seg_valid;
  wire [SEGMENTS-1:0] m_rx_start;
  wire [SEGMENTS-1:0] m_rx_end;
  wire [SEGMENTS*3-1:0] m_rx_offset;
  wire [SEGMENTS*3-1:0] m_rx_empty;
  wire [SEGMENTS*2-1:0] m_rx_class;
  wire [SEGMENTS*8-1:0] m_rx_length;
  wire [SEGMENTS-1:0] m_rx_abort;
  wire [`RGL_POOLS*4-1:0] ret_hdr;
  wire [`RGL_POOLS*12-1:0] ret_data;
  wire ev_protocol;

  rgl_rx_unpacker #(
      .LANES(LANES)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .link_active   (link_active),
      .link_reset    (link_reset),
      .in_valid      (in_valid),
      .in_beat       (in_beat),
      .in_words      (in_words),
      .in_count      (in_count),
      .in_lead_valid (in_lead_valid),
      .in_lead_beat  (in_lead_beat),
      .in_lead_words (in_lead_words),
      .in_deliver    (in_deliver),
      .m_rx_valid    (m_rx_valid),
      .m_rx_ready    (m_rx_ready),
      .m_rx_data     (m_rx_data),
      .m_rx_seg_valid(m_rx_seg_valid),
      .m_rx_start    (m_rx_start),
      .m_rx_end      (m_rx_end),
      .m_rx_offset   (m_rx_offset),
      .m_rx_empty    (m_rx_empty),
      .m_rx_class    (m_rx_class),
      .m_rx_length   (m_rx_length),
      .m_rx_abort    (m_rx_abort),
      .ret_hdr       (ret_hdr),
      .ret_data      (ret_data),
      .ev_protocol   (ev_protocol)
  );

  always #1 clk = ~clk;

  // CYCLE COUNT, cycle n ends at the n-th rising edge
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  flit_packer packer = new();
  beat_record beats[$];
  int errors = 0;
  int epoch = 0;
  int delivered_words = 0;  // body words of delivered beats in this epoch
  int exp_protocol = 0;
  int got_protocol = 0;
  longint exp_hdr[4];
  longint exp_data[4];
  longint got_hdr[4];
  longint got_data[4];
  int checked_latency = 0;
  int checked_flits = 0;  // flits whose first body word was checked in R6
  int late_first = 0;  // flits whose first beat holds no body word
  int drain_start = 0;
  int eligible_misses = 0;
  longint last_progress = 0;
  int packets_done = 0;
  int aborts_seen = 0;
  int aborts_expected = 0;
  longint reset_cycle = -10;  // cycle of the last link reset pulse
  bit strict_rate = 0;
  int rate_flits = 0;
  int rate_checked = 0;
  int ready_pct = 100;
  int outstanding = 0;  // words held for packets not yet complete on m_rx, as credits allow
  int held_flits = 0;
  int duplicate_flits = 0;
  localparam RING_WORDS = (LANES >= 16) ? 32768 : 8192;
  bit trace = 0;

  function automatic void fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  // DRIVER
  // Each flit goes in as BEATS beats in consecutive cycles, and its deliver
  // decision comes two cycles after its first beat.
  typedef struct {
    flit_data flit;
    int beat;
    bit deliver;
    bit lead_ok;  // an arrival, which may carry a lead beat
  } beat_item;
  beat_item queue[$];
  flit_data last_flit;
  bit deliver_pipe[2];

  function automatic void enqueue(input flit_data flit, input bit deliver, input bit lead_ok = 1);
    for (int b = 0; b < BEATS; b++) queue.push_back('{flit, b, deliver, lead_ok});
  endfunction

  // a flit of the reference stream, if the ring has room for it
  function automatic bit new_flit(output flit_data flit);
    if (outstanding + 59 > RING_WORDS) return 0;
    packer.build(IN_WORDS, flit);
    foreach (flit.stored[b]) outstanding += flit.stored[b];
    return 1;
  endfunction

  function automatic flit_data junk_flit();
    flit_data flit;
    flit = new();
    for (int w = 0; w < 59; w++) flit.words[32*w+:32] = $urandom();
    flit.count = 6'($urandom_range(63));
    return flit;
  endfunction

  // The lead beat as the FEC finds it: when beat 0's used payload words are
  // all zero, the first beat with a non-zero used word (0 for none).
  function automatic int lead_of(input flit_data flit);
    int used;
    used = (flit.count > 59) ? 0 : int'(flit.count);
    if (BEATS == 1) return 0;
    for (int w = 0; w < used && w < IN_WORDS; w++) if (flit.words[32*w+:32] != 32'd0) return 0;
    for (int w = IN_WORDS; w < used; w++) if (flit.words[32*w+:32] != 32'd0) return w / IN_WORDS;
    return 0;
  endfunction

  int lead_checked[`RGL_BEATS][2];  // by lead beat and packet open at the start

  task automatic present_beat(input beat_item item);
    int base;
    int lead;
    int shown;  // beat whose words the parse shows in this beat's place, -1 for none
    base = item.beat * IN_WORDS;
    for (int w = 0; w < IN_WORDS; w++) begin
      // link payload words after the payload region are noise the parse must skip
      if (base + w < 59) in_words[32*w+:32] = item.flit.words[32*(base+w)+:32];
      else in_words[32*w+:32] = $urandom();
    end
    in_beat = `RGL_BEAT_W'(item.beat);
    in_count = item.flit.count;
    in_valid = 1'b1;
    // the lead comes with beat 0 of an arrival; otherwise its ports carry noise
    lead = item.lead_ok ? lead_of(item.flit) : 0;
    in_lead_valid = (item.beat == 0) && (lead > 0);
    in_lead_beat = `RGL_BEAT_W'(in_lead_valid ? lead : $urandom());
    for (int w = 0; w < `RGL_BEAT_WORDS; w++)
      in_lead_words[32*w+:32] = (in_lead_valid && lead * `RGL_BEAT_WORDS + w < 59) ?
        item.flit.words[32*(lead*`RGL_BEAT_WORDS+w)+:32] : $urandom();
    if (item.beat == 0) deliver_pipe[0] = item.deliver;
    // With no packet open the lead beat stands in for beat 0, and beats 1 to
    // the lead show nothing.
    shown = item.beat;
    if (lead > 0 && !item.flit.open_start) shown = (item.beat == 0) ? lead : -1;
    if (lead > 0 && !item.flit.open_start && item.beat > lead) shown = item.beat;
    if (item.deliver) begin
      beat_record rec;
      rec = new();
      rec.r2_cycle = cycle;
      rec.beat = item.beat;
      rec.lead = (item.beat == 0) ? lead : 0;
      rec.open_start = item.flit.open_start;
      rec.body_words = (shown < 0) ? 0 : item.flit.body[shown];
      rec.first_body = (shown < 0) ? 0 : item.flit.first[shown];
      rec.flit_body = 0;
      foreach (item.flit.body[b]) rec.flit_body += item.flit.body[b];
      rec.has_class3 = item.beat == item.flit.class3_beat;
      rec.words_before = delivered_words;
      rec.epoch = epoch;
      delivered_words += rec.body_words;
      beats.push_back(rec);
      if (item.beat == 0) begin
        last_flit = item.flit;
        if (strict_rate) rate_flits++;
      end
      if (trace)
        $display(
            "beat r2 %0d beat %0d count %0d body %0d first %08x",
            cycle,
            item.beat,
            item.flit.count,
            rec.body_words,
            rec.first_body
        );
    end
  endtask

  // One cycle. A new flit (send) or a junk flit (junk, not delivered) starts
  // only after the beats of the one before.
  task automatic drive_cycle(input bit send, input bit junk);
    flit_data flit;
    @(negedge clk);
    in_deliver = deliver_pipe[1];
    deliver_pipe[1] = deliver_pipe[0];
    deliver_pipe[0] = 1'b0;
    in_valid = 1'b0;
    m_rx_ready = ($urandom_range(99) < ready_pct);
    if (queue.size() == 0) begin
      if (junk) enqueue(junk_flit(), 0);
      else if (send && new_flit(flit)) enqueue(flit, 1);
    end
    if (queue.size() > 0) present_beat(queue.pop_front());
  endtask

  task automatic send_at_rate();
    drive_cycle(1, 0);
    repeat (FLIT_CYCLES - 1) drive_cycle(0, 0);
  endtask

  task automatic idle_until_empty();
    while (queue.size() > 0) drive_cycle(0, 0);
  endtask

  // A run of flits that the sequencer holds (not delivered on arrival) and
  // releases later in order, as the hold buffer does.
  task automatic held_run(input int count);
    flit_data run  [$];
    flit_data flit;
    idle_until_empty();
    for (int n = 0; n < count; n++) begin
      if (!new_flit(flit)) break;
      run.push_back(flit);
    end
    foreach (run[i]) enqueue(run[i], 0);
    idle_until_empty();
    repeat ($urandom_range(3)) drive_cycle(0, 0);
    foreach (run[i]) enqueue(run[i], 1, 0);
    held_flits += run.size();
    idle_until_empty();
  endtask

  // a copy of the last delivered flit, which the sequencer drops as a duplicate
  task automatic duplicate();
    idle_until_empty();
    if (last_flit == null) return;
    enqueue(last_flit, 0);
    duplicate_flits++;
    idle_until_empty();
  endtask

  // MONITOR
  int presented = 0;  // body words loaded into m_rx this epoch
  bit prev_valid = 0;
  bit prev_accept = 0;
  bit mon_open = 0;
  rx_packet cur_pkt;
  int cur_index = 0;
  bit beat_new;

  function automatic void check_word(input bit [31:0] word);
    if (cur_pkt == null) begin
      fail("data word outside a packet");
      return;
    end
    if (cur_index >= int'(cur_pkt.body_len)) begin
      fail($sformatf("packet longer than %0d words", cur_pkt.body_len));
    end else if (word !== cur_pkt.body[cur_index]) begin
      fail($sformatf(
           "word %0d of packet: got %08x expected %08x", cur_index, word, cur_pkt.body[cur_index]));
    end
    cur_index++;
  endfunction

  function automatic void start_packet(input int seg);
    if (packer.expected.size() == 0) begin
      fail("start with no expected packet");
      cur_pkt = null;
      return;
    end
    cur_pkt   = packer.expected.pop_front();
    cur_index = 0;
    if (m_rx_class[2*seg+:2] != cur_pkt.pkt_class)
      fail($sformatf("class %0d expected %0d", m_rx_class[2*seg+:2], cur_pkt.pkt_class));
    if (m_rx_length[8*seg+:8] != 8'(cur_pkt.body_len - 1))
      fail($sformatf("length %0d expected %0d", m_rx_length[8*seg+:8], cur_pkt.body_len - 1));
  endfunction

  function automatic void end_packet(input bit aborted);
    if (cur_pkt == null) return;
    if (!aborted) begin
      if (link_reset) begin
        // credits of the old link are discarded with it
        outstanding -= 1 + cur_pkt.body_len;
        cur_pkt = null;
        return;
      end
      if (cur_index != int'(cur_pkt.body_len))
        fail($sformatf("packet ended after %0d of %0d words", cur_index, cur_pkt.body_len));
      exp_hdr[cur_pkt.pool_index()] += (cur_pkt.pool_index() == 1) ? 0 : 1;
      exp_data[cur_pkt.pool_index()] += cur_pkt.body_len;
      outstanding -= 1 + cur_pkt.body_len;
      packets_done++;
    end
    cur_pkt = null;
  endfunction

  // LATENCY, beat b of a flit on m_rx in R6 + b = its own R2 + 4
  // A beat is owed R6 + b when every body word before it has been taken from
  // m_rx by its R5 + b (the receive timing rule), whatever the ring holds:
  // every body word before it loaded into m_rx, and the beat there taken now.
  function automatic void check_latency();
    begin
      foreach (beats[i]) begin
        beat_record rec;
        rec = beats[i];
        if (rec.epoch != epoch) continue;
        if (cycle == rec.r2_cycle + 3) begin
          if (rec.has_class3) exp_protocol++;
          rec.bypassed = (presented == rec.words_before) && (!m_rx_valid || m_rx_ready) &&
              link_active;
          rec.armed = rec.bypassed && (rec.body_words > 0);
          if (strict_rate && rec.body_words > 0 && !rec.armed) begin
            eligible_misses++;
            fail($sformatf("beat %0d at full rate found the ring busy", rec.beat));
          end
        end
        if (cycle == rec.r2_cycle + 4 && rec.armed) begin
          checked_latency++;
          if (rec.beat == 0) checked_flits++;
          if (rec.beat == 0 && rec.lead > 0) lead_checked[rec.lead][rec.open_start]++;
          if (strict_rate && rec.beat == 0) rate_checked++;
          if (!m_rx_valid || !m_rx_seg_valid[0] || m_rx_data[31:0] !== rec.first_body)
            fail($sformatf(
                 "beat %0d from cycle %0d: first word not on m_rx 6 cycles after the flit's last beat",
                 rec.beat,
                 rec.r2_cycle - 2
                 ));
        end
        if (cycle == rec.r2_cycle + 4 && rec.beat == 0 && rec.bypassed && rec.body_words == 0 &&
            rec.flit_body > 0) begin
          late_first++;
          $display("late flit from cycle %0d: lead %0d open %0d flit body %0d", rec.r2_cycle,
                   rec.lead, rec.open_start, rec.flit_body);
        end
      end
      while (beats.size() > 0 && cycle > beats[0].r2_cycle + 5) void'(beats.pop_front());
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      prev_valid  <= 0;
      prev_accept <= 0;
    end else begin
      beat_new = m_rx_valid && (!prev_valid || prev_accept);
      if (beat_new) begin
        for (int s = 0; s < SEGMENTS; s++)
        if (m_rx_seg_valid[s] && !m_rx_abort[s]) presented += 8 - m_rx_empty[3*s+:3];
      end
      if (trace && m_rx_valid) begin
        for (int s = 0; s < SEGMENTS; s++)
        if (m_rx_seg_valid[s])
          $display(
              "cycle %0d rdy %0d seg %0d st %0d en %0d off %0d emp %0d ab %0d cls %0d len %0d w0 %08x",
              cycle,
              m_rx_ready,
              s,
              m_rx_start[s],
              m_rx_end[s],
              m_rx_offset[3*s+:3],
              m_rx_empty[3*s+:3],
              m_rx_abort[s],
              m_rx_class[2*s+:2],
              m_rx_length[8*s+:8],
              m_rx_data[256*s+:32]
          );
      end
      if (m_rx_valid && m_rx_ready) begin
        last_progress = cycle;
        for (int s = 0; s < SEGMENTS; s++) begin
          int words;
          int offset;
          if (!m_rx_seg_valid[s]) continue;
          words  = 8 - m_rx_empty[3*s+:3];
          offset = m_rx_offset[3*s+:3];
          if (m_rx_abort[s]) begin
            if (!mon_open) fail("abort with no open packet");
            // m_rx is free in the cycle after the pulse, so the abort shows two cycles after it
            if (cycle != reset_cycle + 2)
              fail($sformatf(
                   "abort segment %0d cycles after the link reset, not 2", cycle - reset_cycle));
            end_packet(1);
            mon_open = 0;
            aborts_seen++;
            continue;
          end
          if (m_rx_start[s] && offset == 0) begin
            if (mon_open) fail("start at word 0 while a packet is open");
            start_packet(s);
            mon_open = 1;
            for (int w = 0; w < words; w++) check_word(m_rx_data[256*s+32*w+:32]);
            if (m_rx_end[s]) begin
              end_packet(0);
              mon_open = 0;
            end
          end else begin
            if (!mon_open) fail("continuation with no open packet");
            if (m_rx_end[s]) begin
              int last;
              last = m_rx_start[s] ? offset : words;
              for (int w = 0; w < last; w++) check_word(m_rx_data[256*s+32*w+:32]);
              end_packet(0);
              mon_open = 0;
              if (m_rx_start[s]) begin
                start_packet(s);
                mon_open = 1;
                for (int w = offset; w < words; w++) check_word(m_rx_data[256*s+32*w+:32]);
              end
            end else begin
              if (m_rx_start[s]) fail("start after word 0 with no end before it");
              for (int w = 0; w < words; w++) check_word(m_rx_data[256*s+32*w+:32]);
            end
          end
        end
      end
      check_latency();
      prev_valid  <= m_rx_valid;
      prev_accept <= m_rx_valid && m_rx_ready;
    end
  end

  // CREDITS AND EVENTS
  // A beat returns its credits in the cycle it leaves, at the same edge at
  // which the monitor counts what it owes, so the two are compared at the
  // falling edge, whatever order the simulator runs the two blocks in.
  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < 4; p++) begin
        got_hdr[p] += ret_hdr[4*p+:4];
        got_data[p] += ret_data[12*p+:12];
      end
      if (ev_protocol) got_protocol++;
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < 4; p++) begin
        if (got_hdr[p] > exp_hdr[p] || got_data[p] > exp_data[p])
          fail($sformatf(
               "pool %0d credits returned early: %0d/%0d headers %0d/%0d words",
               p,
               got_hdr[p],
               exp_hdr[p],
               got_data[p],
               exp_data[p]
               ));
      end
    end
  end

  // LINK RESET in mid-traffic, which may cut a flit between its beats
  int cut_flits = 0;

  task automatic link_down_up();
    @(negedge clk);
    reset_cycle = cycle;
    m_rx_ready = 1'b1;
    in_valid = 1'b0;
    in_deliver = 1'b0;
    deliver_pipe[0] = 0;
    deliver_pipe[1] = 0;
    if (queue.size() > 0) cut_flits++;
    queue.delete();
    last_flit   = null;
    link_reset  = 1'b1;
    link_active = 1'b0;
    @(posedge clk);
    #0.1;
    // monitor has taken the last beat of the old link
    if (mon_open) aborts_expected++;
    epoch++;
    packer.restart();
    outstanding = 0;
    presented = 0;
    delivered_words = 0;
    @(negedge clk);
    link_reset = 1'b0;
    repeat (20) @(negedge clk);
    if (mon_open) fail("open packet not aborted after link reset");
    // abort beat was the only output
    link_active = 1'b1;
    cur_pkt = null;
  endtask

  task automatic drain();
    longint start;
    start = cycle;
    ready_pct = 100;
    while ((packer.expected.size() > 0 || cur_pkt != null) && cycle - start < 20000) begin
      if (packer.open_words.size() > 0) drive_cycle(1, 0);
      else drive_cycle(0, 0);
    end
    repeat (10) drive_cycle(0, 0);
    if (packer.expected.size() > 0 || cur_pkt != null)
      fail($sformatf("%0d packets never left m_rx", packer.expected.size()));
  endtask

  // RING ACTIVITY, reported so a run shows which paths it reached
  int cyc_window = 0;
  int cyc_wait = 0;
  int cyc_read = 0;
  int max_level = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      if (!dut.u_ring.empty) cyc_window++;
      if (dut.u_ring.sb_full_reg != 2'b00) cyc_wait++;
      if (dut.u_ring.rd_en) cyc_read++;
      if (int'(dut.u_ring.level) > max_level) max_level = int'(dut.u_ring.level);
    end
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (rst_n && cycle - last_progress > 5000 && packer.expected.size() > 0) begin
      fail("no progress for 5000 cycles");
      $finish;
    end
  end

  // SEQUENCE
  longint rate_start;
  longint rate_end;

  initial begin
    for (int p = 0; p < 4; p++) begin
      exp_hdr[p]  = 0;
      exp_data[p] = 0;
      got_hdr[p]  = 0;
      got_data[p] = 0;
    end
    trace = $test$plusargs("trace");
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    link_active = 1'b1;
    repeat (3) @(negedge clk);

    // full rate, 32-byte packets, every flit full
    packer.min_len = 8;
    packer.max_len = 8;
    packer.pad_pct = 0;
    packer.short_count_pct = 0;
    strict_rate = 1;
    rate_start = cycle;
    repeat (2000) send_at_rate();
    rate_end = cycle;
    repeat (8) drive_cycle(0, 0);
    strict_rate = 0;
    $display("RATE: %0d flits in %0d cycles, %0d with exact latency", rate_flits,
             rate_end - rate_start, rate_checked);

    // full rate, long packets with padding and short used counts
    packer.min_len = 8;
    packer.max_len = 64;
    packer.long_pct = 5;
    packer.pad_pct = 3;
    packer.short_count_pct = 10;
    strict_rate = 1;
    repeat (2000) send_at_rate();
    repeat (8) drive_cycle(0, 0);
    strict_rate = 0;

    // held and duplicate flits between delivered ones, at full rate
    ready_pct   = 100;
    for (int n = 0; n < 200; n++) begin
      int pick;
      pick = $urandom_range(99);
      if (pick < 15) held_run(1 + $urandom_range(4));
      else if (pick < 30) duplicate();
      else send_at_rate();
    end
    drain();

    // mixed lengths, junk flits, gaps and backpressure
    packer.min_len = 1;
    packer.max_len = 16;
    packer.long_pct = 10;
    packer.pad_pct = 10;
    packer.class3_pct = 2;
    ready_pct = 70;
    for (int n = 0; n < 4000; n++) begin
      int pick;
      pick = $urandom_range(99);
      if (pick < 2) held_run(1 + $urandom_range(3));
      else if (pick < 4) duplicate();
      else drive_cycle(pick < 70, pick >= 70 && pick < 80);
    end
    ready_pct = 30;
    for (int n = 0; n < 2000; n++) begin
      int pick;
      pick = $urandom_range(99);
      drive_cycle(pick < 60, pick >= 90);
    end
    drain();

    // short packets only
    packer.min_len = 1;
    packer.max_len = 7;
    packer.long_pct = 0;
    ready_pct = 90;
    for (int n = 0; n < 1500; n++) drive_cycle($urandom_range(99) < 50, 0);
    drain();

    // link resets in mid-traffic
    packer.min_len  = 1;
    packer.max_len  = 40;
    packer.long_pct = 10;
    for (int r = 0; r < 6; r++) begin
      ready_pct = 60;
      for (int n = 0; n < 300 + $urandom_range(200); n++) drive_cycle($urandom_range(99) < 80, 0);
      link_down_up();
    end
    ready_pct = 80;
    for (int n = 0; n < 1000; n++) drive_cycle($urandom_range(99) < 80, 0);
    drain();

    // flits that open with padding, as on an idle link where a packet is
    // accepted after a slot's first share
    packer.min_len = 8;
    packer.max_len = 24;
    packer.long_pct = 0;
    packer.pad_pct = 0;
    packer.lead_pad = 56;
    packer.zero_pct = 30;
    packer.long_pct = 20;
    ready_pct = 100;
    for (int n = 0; n < 1500; n++) begin
      send_at_rate();
      repeat ($urandom_range(2) * FLIT_CYCLES) drive_cycle(0, 0);
    end
    packer.lead_pad = 0;
    packer.zero_pct = 0;
    packer.long_pct = 0;
    drain();

    // deep drain with arrivals at full rate, after a long stall
    packer.min_len = 8;
    packer.max_len = 32;
    packer.long_pct = 0;
    packer.pad_pct = 0;
    packer.short_count_pct = 0;
    packer.class3_pct = 0;
    ready_pct = 0;
    repeat (40) send_at_rate();
    ready_pct   = 100;
    drain_start = checked_flits;
    repeat (600) send_at_rate();
    $display("DRAIN: %0d of 600 flits delivered on arrival after the stall",
             checked_flits - drain_start);
    // the lag must be won back while the traffic goes on
    if (checked_flits == drain_start) fail("no flit delivered on arrival after the stall");
    repeat (8) drive_cycle(0, 0);
    drain();
    packer.long_pct = 10;

    // exact latency again after backpressure
    packer.min_len = 8;
    packer.max_len = 32;
    packer.pad_pct = 0;
    packer.short_count_pct = 0;
    packer.class3_pct = 0;
    repeat (50) drive_cycle(0, 0);
    strict_rate = 1;
    repeat (500) send_at_rate();
    repeat (8) drive_cycle(0, 0);
    strict_rate = 0;
    drain();

    repeat (10) @(negedge clk);
    for (int p = 0; p < 4; p++) begin
      if (got_hdr[p] != exp_hdr[p] || got_data[p] != exp_data[p])
        fail($sformatf(
             "pool %0d credits: %0d/%0d headers, %0d/%0d words",
             p,
             got_hdr[p],
             exp_hdr[p],
             got_data[p],
             exp_data[p]
             ));
    end
    if (got_protocol != exp_protocol)
      fail($sformatf("protocol events %0d expected %0d", got_protocol, exp_protocol));
    if (aborts_seen != aborts_expected)
      fail($sformatf("aborts %0d expected %0d", aborts_seen, aborts_expected));
    if (checked_latency == 0) fail("no flit was checked for latency");
    if (held_flits == 0 || duplicate_flits == 0) fail("no held or duplicate flit was sent");
    $display("ring: %0d cycles stored, %0d line reads, %0d cycles a line waited, peak %0d words",
             cyc_window, cyc_read, cyc_wait, max_level);
    if (cyc_read == 0 || cyc_wait == 0) fail("ring banks were not exercised");
    $display(
        "packets %0d, latency checks %0d beats of which %0d first beats, aborts %0d, protocol events %0d",
        packets_done, checked_latency, checked_flits, aborts_seen, got_protocol);
    $display("held %0d, duplicates %0d, flits cut by a link reset %0d", held_flits,
             duplicate_flits, cut_flits);
    if (late_first > 0)
      fail($sformatf(
           "%0d flits delivered on arrival had no body word in beat 0 and left after R6", late_first
           ));
    if (BEATS > 1) begin
      $display(
          "lead beats checked in R6, no packet open / packet open: k=1 %0d/%0d k=2 %0d/%0d k=3 %0d/%0d",
          lead_checked[1][0], lead_checked[1][1], lead_checked[2][0], lead_checked[2][1],
          lead_checked[3][0], lead_checked[3][1]);
      for (int k = 1; k < BEATS; k++)
      for (int o = 0; o < 2; o++)
      if (lead_checked[k][o] == 0)
        fail($sformatf("no flit with lead beat %0d and open packet %0d was checked in R6", k, o));
    end
    if (errors == 0) begin
      $display("PASS");
      $display("1 passed, 0 failed");
    end else begin
      $display("FAIL: %0d errors", errors);
      $display("0 passed, 1 failed");
    end
    $finish;
  end

endmodule
