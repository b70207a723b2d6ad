// CRC-64 register advanced over a whole number of message bytes.

`include "rgl_defs.vh"

module rgl_crc64_bytes #(
    parameter BYTES = 1
) (
    input  wire [       63:0] crc_in,
    input  wire [8*BYTES-1:0] data,    // byte 0 first, each byte MSB first
    output wire [       63:0] crc_out
);

  localparam DATA_BITS = 8 * BYTES;
  localparam IN_BITS = 64 + DATA_BITS;

  // Bit i of the mask is set when input bit i (register bits, then data) feeds output bit
  // out_bit. A message bit k steps before the end adds A^k P, A being one zero-input step
  // and P the polynomial, and so does register bit j with k = j + DATA_BITS - 64.
  function [IN_BITS-1:0] row_mask;
    input integer out_bit;
    integer byte_index;
    integer bit_index;
    integer state_bit;
    reg [63:0] poly;
    reg [63:0] effect;
    reg [7:0] byte_mask;
    reg [63:0] state_mask;
    begin
      poly = `RGL_CRC_POLY;
      row_mask = {IN_BITS{1'b0}};
      state_mask = 64'd0;
      effect = poly;
      for (byte_index = BYTES - 1; byte_index >= 0; byte_index = byte_index - 1) begin
        for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1) begin
          byte_mask[bit_index] = effect[out_bit];
          state_bit = 8 * (BYTES - 1 - byte_index) + bit_index + 64 - DATA_BITS;
          if (state_bit >= 0) state_mask[state_bit] = effect[out_bit];
          effect = {effect[62:0], 1'b0} ^ (effect[63] ? poly : 64'd0);
        end
        row_mask[64+8*byte_index+:8] = byte_mask;
      end
      for (state_bit = 0; state_bit + DATA_BITS <= 63; state_bit = state_bit + 1) begin
        state_mask[state_bit] = (state_bit + DATA_BITS == out_bit);
      end
      row_mask[63:0] = state_mask;
    end
  endfunction

  wire [IN_BITS-1:0] crc_data = {data, crc_in};

  genvar o;
  generate
    for (o = 0; o < 64; o = o + 1) begin : g_out
      localparam [IN_BITS-1:0] MASK = row_mask(o);
      assign crc_out[o] = ^(crc_data & MASK);
    end
  endgenerate

endmodule
