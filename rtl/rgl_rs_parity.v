// Contribution of a run of flit bytes to the six RS parity bytes.

`include "rgl_defs.vh"

module rgl_rs_parity #(
    parameter FIRST = 0,  // flit index of data byte 0
    parameter BYTES = 1
) (
    input  wire [8*BYTES-1:0] data,
    output wire [       47:0] parity  // flit byte 250+k at [8k+7:8k]
);

  `include "rgl_gf.vh"

  localparam PARITY_BYTES = `RGL_FLIT_BYTES - `RGL_FEC_BYTE;

  function integer interleave_symbols;
    input integer interleave;
    begin
      interleave_symbols = (`RGL_FLIT_BYTES - interleave + `RGL_RS_INTERLEAVES - 1) /
          `RGL_RS_INTERLEAVES;
    end
  endfunction

  // Remainders x^d mod g(x) = t1 x + t0 are stepped up one degree per symbol, with
  // g(x) = x^2 + 3x + 2, so x^(d+1) mod g = (3 t1 + t0) x + 2 t1.
  function [8*BYTES-1:0] row_mask;
    input integer out_bit;
    integer parity_byte;
    integer interleave;
    integer symbols;
    integer flit_byte;
    integer degree;
    integer t;
    reg high;
    reg [7:0] term1;
    reg [7:0] term0;
    reg [7:0] next1;
    reg [7:0] column;
    begin
      row_mask = {8 * BYTES{1'b0}};
      parity_byte = `RGL_FEC_BYTE + out_bit / 8;
      interleave = parity_byte % `RGL_RS_INTERLEAVES;
      symbols = interleave_symbols(interleave);
      high = (symbols - 1 - parity_byte / `RGL_RS_INTERLEAVES) == 1;
      term1 = 8'h03;
      term0 = 8'h02;
      for (degree = 2; degree < symbols; degree = degree + 1) begin
        flit_byte = interleave + `RGL_RS_INTERLEAVES * (symbols - 1 - degree);
        if (flit_byte >= FIRST && flit_byte < FIRST + BYTES) begin
          column = high ? term1 : term0;
          for (t = 0; t < 8; t = t + 1) begin
            row_mask[8*(flit_byte-FIRST)+t] = column[out_bit%8];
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
    for (o = 0; o < 8 * PARITY_BYTES; o = o + 1) begin : g_out
      localparam [8*BYTES-1:0] MASK = row_mask(o);
      assign parity[o] = ^(data & MASK);
    end
  endgenerate

endmodule
