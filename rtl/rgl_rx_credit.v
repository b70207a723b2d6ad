// Receive credit release: per-pool header and data counts of the packets that left m_rx.

`include "rgl_defs.vh"

module rgl_rx_credit #(
    parameter SEGMENTS = 8
) (
    input  wire                     clk,
    input  wire                     link_reset,
    // beat leaving m_rx
    input  wire                     beat_done,
    input  wire [     SEGMENTS-1:0] seg_valid,
    input  wire [     SEGMENTS-1:0] seg_start,
    input  wire [     SEGMENTS-1:0] seg_end,
    input  wire [   SEGMENTS*3-1:0] seg_offset,
    input  wire [   SEGMENTS*2-1:0] seg_pool,
    input  wire [   SEGMENTS*8-1:0] seg_length,
    // credit release, in the cycle the beat leaves
    output wire [ `RGL_POOLS*4-1:0] ret_hdr,
    output wire [`RGL_POOLS*12-1:0] ret_data
);

  localparam SUM_W = 12;
  localparam TERMS = 9;  // a packet per segment and the open packet, SEGMENTS + 1 at most

  integer s;
  integer k;
  integer p;

  // The sums are taken straight from the m_rx output register, so a return reaches the
  // credit limits in the cycle the beat is taken.
  wire done = beat_done & ~link_reset;
  reg [1:0] open_pool_reg;
  reg [8:0] open_words_reg;  // words of the last packet started, prefix included

  // Sum of two words by a parallel prefix carry network, as a ripple adder here would not
  // leave flow control time to add the sum to a limit in the same cycle.
  function [SUM_W-1:0] prefix_add;
    input [SUM_W-1:0] a;
    input [SUM_W-1:0] b;
    reg [SUM_W-1:0] gen;
    reg [SUM_W-1:0] prop;
    reg [SUM_W-1:0] gen_next;
    reg [SUM_W-1:0] prop_next;
    integer bit_index;
    integer span;
    begin
      gen  = a & b;
      prop = a ^ b;
      for (span = 1; span < SUM_W; span = span * 2) begin
        gen_next  = gen;
        prop_next = prop;
        for (bit_index = span; bit_index < SUM_W; bit_index = bit_index + 1) begin
          gen_next[bit_index]  = gen[bit_index] | (prop[bit_index] & gen[bit_index-span]);
          prop_next[bit_index] = prop[bit_index] & prop[bit_index-span];
        end
        gen  = gen_next;
        prop = prop_next;
      end
      prefix_add = a ^ b ^ {gen[SUM_W-2:0], 1'b0};
    end
  endfunction

  // PACKETS ENDED BY THE BEAT
  // Every m_rx beat keeps the segment rules, so each end is counted at the start of its
  // packet instead of being matched to its owner. A packet started in the beat ends in it
  // when an end follows in a later segment, or in its own segment from word 0, and the
  // packet open from the last beat ends when an end comes before the first start.
  reg [SEGMENTS-1:0] starts;
  reg [SEGMENTS-1:0] start_first;  // a start at word 0
  reg [SEGMENTS-1:0] end_hit;
  reg [SEGMENTS-1:0] end_later;
  reg [SEGMENTS-1:0] start_before;
  reg [SEGMENTS-1:0] ended;
  reg [SEGMENTS*9-1:0] start_words;
  reg open_ended;

  always @* begin
    for (s = 0; s < SEGMENTS; s = s + 1) begin
      starts[s] = seg_valid[s] && seg_start[s];
      start_first[s] = starts[s] && seg_offset[3*s+:3] == 3'd0;
      end_hit[s] = seg_valid[s] && seg_end[s];
      start_words[9*s+:9] = {1'b0, seg_length[8*s+:8]} + 9'd1;
    end
    open_ended = 1'b0;
    for (s = 0; s < SEGMENTS; s = s + 1) begin
      end_later[s] = 1'b0;
      for (k = s + 1; k < SEGMENTS; k = k + 1) end_later[s] = end_later[s] | end_hit[k];
      start_before[s] = 1'b0;
      for (k = 0; k < s; k = k + 1) start_before[s] = start_before[s] | starts[k];
      ended[s]   = starts[s] && (end_later[s] || (end_hit[s] && start_first[s]));
      open_ended = open_ended | (end_hit[s] && !start_before[s] && !start_first[s]);
    end
  end

  // PER POOL SUMS
  // The data terms go through a carry-save tree of full-adder rows, nine operands down to two.
  reg [           SUM_W-1:0] term         [0:TERMS-1];
  reg [           SUM_W-1:0] row          [      0:6];
  reg [           SUM_W-1:0] row_carry    [      0:6];
  reg [    `RGL_POOLS*4-1:0] hdr_sum;
  reg [`RGL_POOLS*SUM_W-1:0] data_sum;
  reg [                 3:0] count;
  reg                        open_in_pool;

  always @* begin
    for (p = 0; p < `RGL_POOLS; p = p + 1) begin
      open_in_pool = open_ended && open_pool_reg == p[1:0];
      count = {3'd0, open_in_pool};
      for (s = 0; s < TERMS; s = s + 1) begin
        term[s] = {SUM_W{1'b0}};
        if (s < SEGMENTS) begin
          if (ended[s] && seg_pool[2*s+:2] == p[1:0]) begin
            term[s] = {{(SUM_W - 9) {1'b0}}, start_words[9*s+:9]};
            count   = count + 4'd1;
          end
        end
      end
      if (open_in_pool) term[TERMS-1] = {{(SUM_W - 9) {1'b0}}, open_words_reg};

      // 9 to 6, 6 to 4, 4 to 3, 3 to 2
      row[0] = term[0] ^ term[1] ^ term[2];
      row_carry[0] = ((term[0] & term[1]) | (term[0] & term[2]) | (term[1] & term[2])) << 1;
      row[1] = term[3] ^ term[4] ^ term[5];
      row_carry[1] = ((term[3] & term[4]) | (term[3] & term[5]) | (term[4] & term[5])) << 1;
      row[2] = term[6] ^ term[7] ^ term[8];
      row_carry[2] = ((term[6] & term[7]) | (term[6] & term[8]) | (term[7] & term[8])) << 1;
      row[3] = row[0] ^ row_carry[0] ^ row[1];
      row_carry[3] = ((row[0] & row_carry[0]) | (row[0] & row[1]) | (row_carry[0] & row[1])) << 1;
      row[4] = row_carry[1] ^ row[2] ^ row_carry[2];
      row_carry[4] = ((row_carry[1] & row[2]) | (row_carry[1] & row_carry[2]) |
                      (row[2] & row_carry[2])) << 1;
      row[5] = row[3] ^ row_carry[3] ^ row[4];
      row_carry[5] = ((row[3] & row_carry[3]) | (row[3] & row[4]) | (row_carry[3] & row[4])) << 1;
      row[6] = row[5] ^ row_carry[5] ^ row_carry[4];
      row_carry[6] = ((row[5] & row_carry[5]) | (row[5] & row_carry[4]) |
                      (row_carry[5] & row_carry[4])) << 1;
      data_sum[SUM_W*p+:SUM_W] = prefix_add(row[6], row_carry[6]);
      hdr_sum[4*p+:4] = count;
    end
    // non-posted header credits follow the client's release instead
    hdr_sum[4*`RGL_CLASS_NP+:4] = 4'd0;
  end

  assign ret_hdr  = done ? hdr_sum : {(`RGL_POOLS * 4) {1'b0}};
  assign ret_data = done ? data_sum : {(`RGL_POOLS * SUM_W) {1'b0}};

  // OPEN PACKET, the beat's last start
  reg [1:0] last_pool;
  reg [8:0] last_words;

  always @* begin
    last_pool  = open_pool_reg;
    last_words = open_words_reg;
    for (s = 0; s < SEGMENTS; s = s + 1) begin
      if (starts[s]) begin
        last_pool  = seg_pool[2*s+:2];
        last_words = start_words[9*s+:9];
      end
    end
  end

  always @(posedge clk) begin
    if (done) begin
      open_pool_reg  <= last_pool;
      open_words_reg <= last_words;
    end
  end

endmodule
