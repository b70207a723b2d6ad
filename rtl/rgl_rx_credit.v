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

  integer                  s;
  integer                  p;
  integer                  step;

  // The sums are taken straight from the m_rx output register, so a return reaches the
  // credit limits in the cycle the beat is taken.
  wire                   done = beat_done & ~link_reset;
  reg  [            1:0] open_pool_reg;
  reg  [            7:0] open_length_reg;

  // PER POOL SUMS
  reg [              1:0] cur_pool;
  reg [              7:0] cur_length;
  reg [     SEGMENTS-1:0] end_hit;
  reg [   SEGMENTS*2-1:0] end_pool;
  reg [   SEGMENTS*9-1:0] end_words;
  reg [             11:0] data_term  [0:SEGMENTS-1];
  reg [              3:0] hdr_term   [0:SEGMENTS-1];
  reg [ `RGL_POOLS*4-1:0] hdr_sum;
  reg [`RGL_POOLS*12-1:0] data_sum;

  // per pool sums by adder trees, the owner of each end by a short select chain
  always @* begin
    cur_pool   = open_pool_reg;
    cur_length = open_length_reg;
    for (s = 0; s < SEGMENTS; s = s + 1) begin
      end_hit[s] = seg_valid[s] && seg_end[s];
      if (seg_valid[s] && seg_start[s] && seg_offset[3*s+:3] == 3'd0) begin
        end_pool[2*s+:2]  = seg_pool[2*s+:2];
        end_words[9*s+:9] = {1'b0, seg_length[8*s+:8]} + 9'd1;
      end else begin
        end_pool[2*s+:2]  = cur_pool;
        end_words[9*s+:9] = {1'b0, cur_length} + 9'd1;
      end
      if (seg_valid[s] && seg_start[s]) begin
        cur_pool   = seg_pool[2*s+:2];
        cur_length = seg_length[8*s+:8];
      end
    end
    for (p = 0; p < `RGL_POOLS; p = p + 1) begin
      for (s = 0; s < SEGMENTS; s = s + 1) begin
        if (end_hit[s] && end_pool[2*s+:2] == p[1:0]) begin
          data_term[s] = {3'd0, end_words[9*s+:9]};
          hdr_term[s]  = 4'd1;
        end else begin
          data_term[s] = 12'd0;
          hdr_term[s]  = 4'd0;
        end
      end
      for (step = 1; step < SEGMENTS; step = step * 2) begin
        for (s = 0; s + step < SEGMENTS; s = s + 2 * step) begin
          data_term[s] = data_term[s] + data_term[s+step];
          hdr_term[s]  = hdr_term[s] + hdr_term[s+step];
        end
      end
      data_sum[12*p+:12] = data_term[0];
      hdr_sum[4*p+:4] = hdr_term[0];
    end
    // non-posted header credits follow the client's release instead
    hdr_sum[4*`RGL_CLASS_NP+:4] = 4'd0;
  end

  assign ret_hdr  = done ? hdr_sum : {(`RGL_POOLS * 4) {1'b0}};
  assign ret_data = done ? data_sum : {(`RGL_POOLS * 12) {1'b0}};

  always @(posedge clk) begin
    if (done) begin
      open_pool_reg   <= cur_pool;
      open_length_reg <= cur_length;
    end
  end

endmodule
