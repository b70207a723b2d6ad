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
  localparam TREE = 8;  // operands of the carry-save tree, SEGMENTS at most

  integer s;
  integer p;
  integer step;

  // The sums are taken straight from the m_rx output register, so a return reaches the
  // credit limits in the cycle the beat is taken.
  wire    done = beat_done & ~link_reset;
  reg [1:0] open_pool_reg;
  reg [8:0] open_words_reg;  // words of the open packet, prefix included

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

  // OWNER OF EACH END
  // An end belongs to the packet that starts at word 0 of its segment, else to the last
  // start before it, else to the packet open from the last beat. Each owner is picked by
  // a mask of later starts, as a chain of eight selects is too slow for the sums below.
  reg     [           SEGMENTS-1:0] starts;
  reg     [           SEGMENTS-1:0] end_hit;
  reg     [SEGMENTS*`RGL_POOLS-1:0] end_in_pool;
  reg     [         `RGL_POOLS-1:0] cur_in_pool;
  reg     [         SEGMENTS*9-1:0] end_words;
  reg     [         SEGMENTS*9-1:0] start_words;
  reg     [                    1:0] cur_pool;
  reg     [                    8:0] cur_words;
  reg                               later;
  reg                               pick;
  reg                               none;
  integer                           j;
  integer                           k;

  always @* begin
    for (s = 0; s < SEGMENTS; s = s + 1) begin
      starts[s] = seg_valid[s] && seg_start[s];
      start_words[9*s+:9] = {1'b0, seg_length[8*s+:8]} + 9'd1;
    end
    for (s = 0; s <= SEGMENTS; s = s + 1) begin
      // owner of words before segment s
      cur_pool = 2'd0;
      cur_words = 9'd0;
      cur_in_pool = {`RGL_POOLS{1'b0}};
      none = 1'b1;
      for (j = 0; j < s; j = j + 1) begin
        later = 1'b0;
        for (k = j + 1; k < s; k = k + 1) later = later | starts[k];
        pick = starts[j] && !later;
        none = none && !starts[j];
        cur_pool = cur_pool | ({2{pick}} & seg_pool[2*j+:2]);
        cur_words = cur_words | ({9{pick}} & start_words[9*j+:9]);
        for (p = 0; p < `RGL_POOLS; p = p + 1) begin
          cur_in_pool[p] = cur_in_pool[p] | (pick && seg_pool[2*j+:2] == p[1:0]);
        end
      end
      cur_pool  = cur_pool | ({2{none}} & open_pool_reg);
      cur_words = cur_words | ({9{none}} & open_words_reg);
      for (p = 0; p < `RGL_POOLS; p = p + 1) begin
        cur_in_pool[p] = cur_in_pool[p] | (none && open_pool_reg == p[1:0]);
      end
      if (s < SEGMENTS) begin
        end_hit[s] = seg_valid[s] && seg_end[s];
        for (p = 0; p < `RGL_POOLS; p = p + 1) begin
          if (starts[s] && seg_offset[3*s+:3] == 3'd0) begin
            end_in_pool[`RGL_POOLS*s+p] = end_hit[s] && seg_pool[2*s+:2] == p[1:0];
          end else begin
            end_in_pool[`RGL_POOLS*s+p] = end_hit[s] && cur_in_pool[p];
          end
        end
        if (starts[s] && seg_offset[3*s+:3] == 3'd0) begin
          end_words[9*s+:9] = start_words[9*s+:9];
        end else begin
          end_words[9*s+:9] = cur_words;
        end
      end
    end
  end

  // PER POOL SUMS
  // Data terms go through a carry-save tree of full-adder rows, eight operands down to two.
  reg [           SUM_W-1:0] data_term[    0:TREE-1];
  reg [                 3:0] hdr_term [0:SEGMENTS-1];
  reg [           SUM_W-1:0] row      [         0:5];
  reg [           SUM_W-1:0] row_carry[         0:5];
  reg [    `RGL_POOLS*4-1:0] hdr_sum;
  reg [`RGL_POOLS*SUM_W-1:0] data_sum;

  always @* begin
    for (p = 0; p < `RGL_POOLS; p = p + 1) begin
      for (s = 0; s < TREE; s = s + 1) begin
        data_term[s] = {SUM_W{1'b0}};
        if (s < SEGMENTS) begin
          if (end_in_pool[`RGL_POOLS*s+p]) begin
            data_term[s] = {{(SUM_W - 9) {1'b0}}, end_words[9*s+:9]};
          end
        end
      end
      for (s = 0; s < SEGMENTS; s = s + 1) begin
        hdr_term[s] = {3'd0, end_in_pool[`RGL_POOLS*s+p]};
      end

      // 8 to 6, 6 to 4, 4 to 3, 3 to 2
      row[0] = data_term[0] ^ data_term[1] ^ data_term[2];
      row_carry[0] = ((data_term[0] & data_term[1]) | (data_term[0] & data_term[2]) |
                      (data_term[1] & data_term[2])) << 1;
      row[1] = data_term[3] ^ data_term[4] ^ data_term[5];
      row_carry[1] = ((data_term[3] & data_term[4]) | (data_term[3] & data_term[5]) |
                      (data_term[4] & data_term[5])) << 1;
      row[2] = row[0] ^ row_carry[0] ^ row[1];
      row_carry[2] = ((row[0] & row_carry[0]) | (row[0] & row[1]) | (row_carry[0] & row[1])) << 1;
      row[3] = row_carry[1] ^ data_term[6] ^ data_term[7];
      row_carry[3] = ((row_carry[1] & data_term[6]) | (row_carry[1] & data_term[7]) |
                      (data_term[6] & data_term[7])) << 1;
      row[4] = row[2] ^ row_carry[2] ^ row[3];
      row_carry[4] = ((row[2] & row_carry[2]) | (row[2] & row[3]) | (row_carry[2] & row[3])) << 1;
      row[5] = row[4] ^ row_carry[4] ^ row_carry[3];
      row_carry[5] = ((row[4] & row_carry[4]) | (row[4] & row_carry[3]) |
                      (row_carry[4] & row_carry[3])) << 1;
      data_sum[SUM_W*p+:SUM_W] = prefix_add(row[5], row_carry[5]);

      for (step = 1; step < SEGMENTS; step = step * 2) begin
        for (s = 0; s + step < SEGMENTS; s = s + 2 * step) begin
          hdr_term[s] = hdr_term[s] + hdr_term[s+step];
        end
      end
      hdr_sum[4*p+:4] = hdr_term[0];
    end
    // non-posted header credits follow the client's release instead
    hdr_sum[4*`RGL_CLASS_NP+:4] = 4'd0;
  end

  assign ret_hdr  = done ? hdr_sum : {(`RGL_POOLS * 4) {1'b0}};
  assign ret_data = done ? data_sum : {(`RGL_POOLS * SUM_W) {1'b0}};

  always @(posedge clk) begin
    if (done) begin
      open_pool_reg  <= cur_pool;
      open_words_reg <= cur_words;
    end
  end

endmodule
