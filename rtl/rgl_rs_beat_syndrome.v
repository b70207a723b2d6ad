// RS syndrome terms of one beat, per residue class of the beat offset modulo three.

`include "rgl_defs.vh"

module rgl_rs_beat_syndrome #(
    parameter BYTES = 64  // beat bytes
) (
    input  wire [8*BYTES-1:0] data,   // beat byte 0 at [7:0]
    output wire [       23:0] term0,  // class r at [8r+7:8r], sum of its bytes
    output wire [       23:0] term1   // class r, each byte times alpha^degree in the beat
);

  `include "rgl_gf.vh"

  localparam CLASSES = `RGL_RS_INTERLEAVES;

  // Offsets r, r+3, ... of a beat belong to one interleave. The class's last offset has
  // degree 0 within the beat and each earlier symbol one more.
  function integer last_offset;
    input integer class_index;
    begin
      last_offset = BYTES - 1 - ((BYTES - 1 - class_index) % CLASSES);
    end
  endfunction

  // bit 8o+t is set when output bit out_bit takes bit t of beat byte o
  function [8*BYTES-1:0] term0_mask;
    input integer class_index;
    input integer out_bit;
    integer offset;
    begin
      term0_mask = {8 * BYTES{1'b0}};
      for (offset = class_index; offset < BYTES; offset = offset + CLASSES) begin
        term0_mask[8*offset+out_bit] = 1'b1;
      end
    end
  endfunction

  function [8*BYTES-1:0] term1_mask;
    input integer class_index;
    input [2:0] out_bit;
    integer offset;
    integer t;
    reg [7:0] column;
    begin
      term1_mask = {8 * BYTES{1'b0}};
      for (offset = class_index; offset < BYTES; offset = offset + CLASSES) begin
        column = gf_alpha_pow((last_offset(class_index) - offset) / CLASSES);
        for (t = 0; t < 8; t = t + 1) begin
          term1_mask[8*offset+t] = column[out_bit];
          column = gf_xtime(column);
        end
      end
    end
  endfunction

  genvar r;
  genvar q;
  generate
    for (r = 0; r < CLASSES; r = r + 1) begin : g_class
      for (q = 0; q < 8; q = q + 1) begin : g_bit
        localparam [8*BYTES-1:0] MASK0 = term0_mask(r, q);
        localparam [8*BYTES-1:0] MASK1 = term1_mask(r, q);
        assign term0[8*r+q] = ^(data & MASK0);
        assign term1[8*r+q] = ^(data & MASK1);
      end
    end
  endgenerate

endmodule
