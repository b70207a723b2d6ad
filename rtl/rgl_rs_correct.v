// Single-symbol correction of one shortened RS interleave with roots alpha^0 and alpha^1.

`include "rgl_defs.vh"

module rgl_rs_correct #(
    parameter SYMBOLS = 86
) (
    input  wire [    8*SYMBOLS-1:0] codeword,       // symbol 0 has the highest degree
    output wire [8*(SYMBOLS-2)-1:0] data,           // corrected, parity dropped
    output wire [      SYMBOLS-1:0] located,        // symbol corrected
    output wire                     syndrome0_set,
    output wire                     syndrome1_set
);

  `include "rgl_gf.vh"

  // bit 8s+t is set when S1 bit q takes bit t of symbol s
  function [8*SYMBOLS-1:0] s1_mask;
    input [2:0] out_bit;
    integer symbol;
    integer col;
    reg [7:0] power;
    reg [7:0] column;
    begin
      s1_mask = {8 * SYMBOLS{1'b0}};
      power   = 8'h01;
      for (symbol = SYMBOLS - 1; symbol >= 0; symbol = symbol - 1) begin
        column = power;
        for (col = 0; col < 8; col = col + 1) begin
          s1_mask[8*symbol+col] = column[out_bit];
          column = gf_xtime(column);
        end
        power = gf_xtime(power);
      end
    end
  endfunction

  // SYNDROMES
  wire [7:0] syndrome0;
  wire [7:0] syndrome1;

  genvar q;
  genvar s;
  generate
    for (q = 0; q < 8; q = q + 1) begin : g_syndrome
      localparam [8*SYMBOLS-1:0] S0_MASK = {SYMBOLS{8'h01 << q}};
      localparam [8*SYMBOLS-1:0] S1_MASK = s1_mask(q);
      assign syndrome0[q] = ^(codeword & S0_MASK);
      assign syndrome1[q] = ^(codeword & S1_MASK);
    end
  endgenerate

  assign syndrome0_set = |syndrome0;
  assign syndrome1_set = |syndrome1;

  // LOCATE AND CORRECT
  // Symbol s is in error when alpha^degree * S0 equals S1. A constant multiply and compare
  // per symbol keeps the locate flat instead of going through a log table.

  generate
    for (s = 0; s < SYMBOLS; s = s + 1) begin : g_symbol
      localparam [63:0] MATRIX = gf_const_matrix(gf_alpha_pow(SYMBOLS - 1 - s));
      wire [7:0] expected;
      for (q = 0; q < 8; q = q + 1) begin : g_bit
        assign expected[q] = ^(syndrome0 & MATRIX[8*q+7:8*q]);
      end
      assign located[s] = syndrome0_set & (expected == syndrome1);
      if (s < SYMBOLS - 2) begin : g_data
        assign data[8*s+7:8*s] = codeword[8*s+7:8*s] ^ ({8{located[s]}} & syndrome0);
      end
    end
  endgenerate


endmodule
