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
    return pkt;
  endfunction

  // words, used count, body words, whether any short packet touches it, class-3 prefixes
  function void build(output bit [`RGL_PAY_BITS-1:0] words, output bit [5:0] count,
                      output int body_words, output bit has_short, output bit has_class3,
                      output bit [31:0] first_body, output int stored_words);
    int used;
    bit first_seen;
    words = '0;
    body_words = 0;
    has_short = 0;
    has_class3 = 0;
    first_seen = 0;
    first_body = 32'd0;
    stored_words = 0;
    used = 59;
    if ($urandom_range(99) < short_count_pct) used = $urandom_range(59, 1);
    count = 6'(used);
    for (int w = 0; w < used; w++) begin
      if (open_words.size() == 0) begin
        if ($urandom_range(99) < pad_pct) begin
          words[32*w+:32] = 32'd0;
          continue;
        end else begin
          rx_packet pkt;
          pkt = new_packet();
          expected.push_back(pkt);
          words[32*w+:32] = pkt.prefix();
          stored_words++;
          if (pkt.pkt_class == 2'd3) has_class3 = 1;
          open_short = (pkt.body_len < 8);
          if (open_short) has_short = 1;
          foreach (pkt.body[i]) open_words.push_back(pkt.body[i]);
          continue;
        end
      end
      words[32*w+:32] = open_words.pop_front();
      if (open_short) has_short = 1;
      if (!first_seen) begin
        first_seen = 1;
        first_body = words[32*w+:32];
      end
      body_words++;
      stored_words++;
    end
  endfunction
endclass

// Flit record for the latency check
class flit_record;
  longint r2_cycle;
  int body_words;
  int words_before;
  bit has_short;
  bit has_class3;
  bit [31:0] first_body;
  int stored;
  bit bypassed;
  bit armed;
  int epoch;
endclass

module tb;
  parameter LANES = 16;
  localparam SEGMENTS = LANES / 2;
  localparam FLIT_CYCLES = (LANES >= 16) ? 1 : 4;  // flit cadence at full width

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg link_active = 1'b0;
  reg link_reset = 1'b0;
  reg in_valid = 1'b0;
  reg [`RGL_PAY_BITS-1:0] in_words = '0;
  reg [`RGL_COUNT_W-1:0] in_count = '0;
  reg in_deliver = 1'b0;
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
      .in_words      (in_words),
      .in_count      (in_count),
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
  flit_record flits[$];
  int errors = 0;
  int epoch = 0;
  int delivered_words = 0;  // body words of delivered flits in this epoch
  int exp_protocol = 0;
  int got_protocol = 0;
  longint exp_hdr[4];
  longint exp_data[4];
  longint got_hdr[4];
  longint got_data[4];
  int checked_latency = 0;
  int drain_start = 0;
  int eligible_misses = 0;
  longint last_progress = 0;
  int packets_done = 0;
  int aborts_seen = 0;
  int aborts_expected = 0;
  bit strict_rate = 0;
  int rate_flits = 0;
  int rate_checked = 0;
  int ready_pct = 100;
  int outstanding = 0;  // words held for packets not yet complete on m_rx, as credits allow
  localparam RING_WORDS = (LANES >= 16) ? 32768 : 8192;
  bit trace = 0;

  function automatic void fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  // DRIVER, deliver decision two cycles after the flit
  bit deliver_pipe[2];
  bit valid_pipe  [2];

  task automatic drive_cycle(input bit send, input bit junk);
    bit [`RGL_PAY_BITS-1:0] words;
    bit [5:0] count;
    int body;
    bit has_short;
    bit has_class3;
    bit [31:0] first_body;
    int stored;
    @(negedge clk);
    in_deliver = valid_pipe[1] && deliver_pipe[1];
    valid_pipe[1] = valid_pipe[0];
    deliver_pipe[1] = deliver_pipe[0];
    in_valid = 1'b0;
    valid_pipe[0] = 1'b0;
    deliver_pipe[0] = 1'b0;
    m_rx_ready = ($urandom_range(99) < ready_pct);
    if (junk) begin
      for (int w = 0; w < 59; w++) in_words[32*w+:32] = $urandom();
      in_count = 6'($urandom_range(63));
      in_valid = 1'b1;
      valid_pipe[0] = 1'b1;
    end else if (send && outstanding + 59 <= RING_WORDS) begin
      flit_record rec;
      rec = new();
      packer.build(words, count, body, has_short, has_class3, first_body, stored);
      outstanding += stored;
      in_words = words;
      in_count = count;
      in_valid = 1'b1;
      valid_pipe[0] = 1'b1;
      deliver_pipe[0] = 1'b1;
      rec.r2_cycle = cycle;
      if (trace) begin
        $display("flit r2 %0d count %0d body %0d first %08x", cycle, count, body, first_body);
        for (int w = 0; w < 12; w++) $display("  w%0d %08x", w, words[32*w+:32]);
      end
      rec.body_words = body;
      rec.words_before = delivered_words;
      rec.has_short = has_short;
      rec.first_body = first_body;
      rec.epoch = epoch;
      delivered_words += body;
      rec.has_class3 = has_class3;
      rec.stored = stored;
      flits.push_back(rec);
      if (strict_rate) rate_flits++;
    end
  endtask

  task automatic send_at_rate();
    drive_cycle(1, 0);
    repeat (FLIT_CYCLES - 1) drive_cycle(0, 0);
  endtask

  // MONITOR
  int presented = 0;  // body words loaded into m_rx this epoch
  bit prev_valid = 0;
  bit prev_accept = 0;
  bit mon_open = 0;
  rx_packet cur_pkt;
  int cur_index = 0;
  bit [31:0] beat_first_word;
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

  // LATENCY, R6 = R2 + 4
  function automatic void check_latency();
    begin
      foreach (flits[i]) begin
        flit_record rec;
        rec = flits[i];
        if (rec.epoch != epoch) continue;
        if (cycle == rec.r2_cycle + 3) begin
          if (rec.has_class3) exp_protocol++;
          // words of a flit that went to the ring stay there for two cycles before showing
          rec.bypassed = (presented == rec.words_before) && (!m_rx_valid || m_rx_ready) &&
              link_active;
          foreach (flits[k]) begin
            if (flits[k].epoch == epoch && flits[k].r2_cycle < rec.r2_cycle &&
                flits[k].r2_cycle >= rec.r2_cycle - 2 && !flits[k].bypassed &&
                flits[k].stored > 0)
              rec.bypassed = 0;
          end
          rec.armed = rec.bypassed && (rec.body_words > 0);
          if (strict_rate && rec.body_words > 0 && !rec.armed) begin
            eligible_misses++;
            fail("flit at full rate found the ring busy");
          end
        end
        if (cycle == rec.r2_cycle + 4 && rec.armed) begin
          checked_latency++;
          if (strict_rate) rate_checked++;
          if (!m_rx_valid || !m_rx_seg_valid[0] || m_rx_data[31:0] !== rec.first_body)
            fail($sformatf(
                 "flit from cycle %0d: first word not on m_rx 6 cycles after its last beat",
                 rec.r2_cycle - 2
                 ));
        end
      end
      while (flits.size() > 0 && cycle > flits[0].r2_cycle + 5) void'(flits.pop_front());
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
  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < 4; p++) begin
        got_hdr[p] += ret_hdr[4*p+:4];
        got_data[p] += ret_data[12*p+:12];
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
      if (ev_protocol) got_protocol++;
    end
  end

  // LINK RESET in mid-traffic
  task automatic link_down_up();
    @(negedge clk);
    m_rx_ready = 1'b1;
    in_valid = 1'b0;
    in_deliver = 1'b0;
    valid_pipe[0] = 0;
    valid_pipe[1] = 0;
    link_reset = 1'b1;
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
  int seed;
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
      drive_cycle(pick < 70, pick >= 70 && pick < 80);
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
    drain_start = checked_latency;
    repeat (600) send_at_rate();
    $display("DRAIN: %0d of 600 flits delivered on arrival after the stall",
             checked_latency - drain_start);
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
    $display("ring: %0d cycles stored, %0d line reads, %0d cycles a line waited, peak %0d words",
             cyc_window, cyc_read, cyc_wait, max_level);
    if (cyc_read == 0 || cyc_wait == 0) fail("ring banks were not exercised");
    $display("packets %0d, latency checks %0d, aborts %0d, protocol events %0d", packets_done,
             checked_latency, aborts_seen, got_protocol);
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
