// RS remainder terms of a run of beat bytes, per residue class of the beat offset modulo three.

`include "rgl_defs.vh"

module rgl_rs_beat_remainder #(
    parameter CHUNK = 64,  // beat bytes
    parameter FIRST = 0,   // beat offset of data byte 0
    parameter BYTES = 64
) (
    input  wire [8*BYTES-1:0] data,
    output wire [       47:0] term   // class r at [16r+15:16r], x^1 coefficient on top
);

  `include "rgl_gf.vh"

  localparam CLASSES = `RGL_RS_INTERLEAVES;

  function integer last_offset;
    input integer class_index;
    begin
      last_offset = CHUNK - 1 - ((CHUNK - 1 - class_index) % CLASSES);
    end
  endfunction

  // A byte of degree d in its class adds byte * (x^(d+2) mod g) to the class remainder,
  // g(x) = x^2 + 3x + 2. Stepping t1 x + t0 up one degree gives (3 t1 + t0) x + 2 t1.
  function [8*BYTES-1:0] row_mask;
    input integer out_bit;
    integer class_index;
    integer offset;
    integer degree;
    integer t;
    reg high;
    reg [7:0] term1;
    reg [7:0] term0;
    reg [7:0] next1;
    reg [7:0] column;
    begin
      row_mask = {8 * BYTES{1'b0}};
      class_index = out_bit / 16;
      high = (out_bit % 16) >= 8;
      term1 = 8'h03;
      term0 = 8'h02;
      for (degree = 0; degree < CHUNK; degree = degree + 1) begin
        offset = last_offset(class_index) - CLASSES * degree;
        if (offset >= FIRST && offset < FIRST + BYTES) begin
          column = high ? term1 : term0;
          for (t = 0; t < 8; t = t + 1) begin
            row_mask[8*(offset-FIRST)+t] = column[out_bit%8];
            column = gf_xtime(column);
          end
        end
        next1 = gf_mul(8'h03, term1) ^ term0;
        term0 = gf_xtime(term1);
        term1 = next1;
      end
    end
  endfunction

  genvar o;
  generate
    for (o = 0; o < 48; o = o + 1) begin : g_out
      localparam [8*BYTES-1:0] MASK = row_mask(o);
      assign term[o] = ^(data & MASK);
    end
  endgenerate

endmodule
