// Change of the CRC check caused by correcting one symbol of an RS interleave.

`include "rgl_defs.vh"

module rgl_rx_beat_crc_term #(
    parameter INTERLEAVE = 0
) (
    input  wire [127:0] degree_hot,  // of the corrected symbol in its interleave, one-hot
    input  wire [  7:0] value,       // the correction
    output wire [ 63:0] term         // to XOR into CRC(received) ^ received CRC field
);

  localparam CLASSES = `RGL_RS_INTERLEAVES;
  localparam SYMBOLS = (`RGL_FLIT_BYTES - INTERLEAVE + CLASSES - 1) / CLASSES;
  localparam ENTRIES = 128;
  localparam STEP_BITS = 8 * CLASSES;  // between neighbouring symbols of an interleave
  localparam FOLDS_N = 7;  // product bits above the register

  // one message bit of the CRC: multiply by x mod the polynomial
  function [63:0] crc_xtime;
    input [63:0] a;
    begin
      crc_xtime = {a[62:0], 1'b0} ^ (a[63] ? `RGL_CRC_POLY : 64'd0);
    end
  endfunction

  // POSITION TABLE
  // With bytes 0..249 read as one polynomial (byte 242 onward being the CRC field), the
  // check CRC(received) ^ field is linear in the flit bytes, and a change e at byte p adds
  // e(x) * x^(8 * (249 - p)) mod P. Entry k is that constant for the symbol of degree k.
  // Degrees 0 and 1 are the parity bytes, outside both the message and the field.
  function [64*ENTRIES-1:0] position_table;
    input integer interleave;
    integer k;
    integer byte_index;
    integer i;
    reg [63:0] power;
    begin
      position_table = {64 * ENTRIES{1'b0}};
      byte_index = interleave + CLASSES * (SYMBOLS - 3);
      power = 64'd1;
      for (i = 0; i < 8 * (`RGL_FEC_BYTE - 1 - byte_index); i = i + 1) power = crc_xtime(power);
      for (k = 2; k < SYMBOLS; k = k + 1) begin
        position_table[64*k+:64] = power;
        for (i = 0; i < STEP_BITS; i = i + 1) power = crc_xtime(power);
      end
    end
  endfunction

  // entry i: x^(64+i) mod P
  function [64*FOLDS_N-1:0] fold_table;
    input integer count;
    integer i;
    reg [63:0] power;
    begin
      power = `RGL_CRC_POLY;
      fold_table = {64 * FOLDS_N{1'b0}};
      for (i = 0; i < count; i = i + 1) begin
        fold_table[64*i+:64] = power;
        power = crc_xtime(power);
      end
    end
  endfunction

  localparam [64*ENTRIES-1:0] POSITIONS = position_table(INTERLEAVE);
  localparam [64*FOLDS_N-1:0] FOLDS = fold_table(FOLDS_N);

  // PRODUCT
  // The degree comes one-hot from a register, so each constant bit is an OR of the entries
  // that set it and no decode sits in this cycle.
  reg [63:0] constant;
  reg [63+FOLDS_N:0] product;
  reg [63:0] folded;
  integer entry;
  integer value_bit;
  integer fold;

  always @(*) begin
    constant = 64'd0;
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      if (degree_hot[entry]) constant = constant | POSITIONS[64*entry+:64];
    end
    product = {(64 + FOLDS_N) {1'b0}};
    for (value_bit = 0; value_bit < 8; value_bit = value_bit + 1) begin
      if (value[value_bit]) product = product ^ ({{FOLDS_N{1'b0}}, constant} << value_bit);
    end
    folded = product[63:0];
    for (fold = 0; fold < FOLDS_N; fold = fold + 1) begin
      if (product[64+fold]) folded = folded ^ FOLDS[64*fold+:64];
    end
  end

  assign term = folded;

endmodule
