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

  // SYNDROMES AND NIBBLE PARITIES
  // Bit q of alpha^d * S0 is the parity of S0 under row q of a constant matrix, taken as
  // the parity of its low nibble plus that of its high nibble. Each of the 30 nibble
  // parities is a tree of its own over the codeword, and S0 is eight of them. Taken as a
  // few gates after S0 instead, they waited on the buffer tree of S0, which also drives
  // every corrected byte, and the correction missed the clock.
  wire [15:0] parity_low;  // bit m: parity of S0[3:0] & m
  wire [15:0] parity_high;  // bit m: parity of S0[7:4] & m
  wire [ 7:0] syndrome0;
  wire [ 7:0] syndrome1;

  genvar m;
  genvar q;
  genvar s;
  generate
    for (m = 0; m < 16; m = m + 1) begin : g_nibble
      localparam [3:0] MASK = m;
      assign parity_low[m]  = ^(codeword &{SYMBOLS{4'b0000, MASK}});
      assign parity_high[m] = ^(codeword &{SYMBOLS{MASK, 4'b0000}});
    end

    for (q = 0; q < 8; q = q + 1) begin : g_syndrome
      localparam [8*SYMBOLS-1:0] S1_MASK = s1_mask(q);
      assign syndrome1[q] = ^(codeword & S1_MASK);
    end
  endgenerate

  assign syndrome0 = {
    parity_high[8],
    parity_high[4],
    parity_high[2],
    parity_high[1],
    parity_low[8],
    parity_low[4],
    parity_low[2],
    parity_low[1]
  };
  assign syndrome0_set = |syndrome0;
  assign syndrome1_set = |syndrome1;

  // LOCATE AND CORRECT
  // Symbol s of degree d is in error when alpha^d * S0 equals S1.
  generate
    for (s = 0; s < SYMBOLS; s = s + 1) begin : g_symbol
      localparam [63:0] MATRIX = gf_const_matrix(gf_alpha_pow(SYMBOLS - 1 - s));
      wire [7:0] expected;
      wire match;
      for (q = 0; q < 8; q = q + 1) begin : g_bit
        localparam [7:0] ROW = MATRIX[8*q+7:8*q];
        assign expected[q] = parity_low[ROW[3:0]] ^ parity_high[ROW[7:4]];
      end
      assign match = expected == syndrome1;
      assign located[s] = syndrome0_set & match;
      if (s < SYMBOLS - 2) begin : g_data
        assign data[8*s+7:8*s] = match ? codeword[8*s+7:8*s] ^ syndrome0 : codeword[8*s+7:8*s];
      end
    end
  endgenerate

endmodule
