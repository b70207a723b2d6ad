// CRC-64 and RS parity of a flit accumulated beat by beat and written into its last beat.

`include "rgl_defs.vh"

module rgl_tx_beat_protect #(
    parameter LANES = 4  // small build, 64-byte beats
) (
    input wire clk,
    input wire rst_n,

    // BEAT IN
    input wire [LANES*`RGL_LANE_BITS-1:0] s_beat_data,   // last beat: bytes up to 241
    input wire                            s_beat_valid,
    input wire [                     1:0] s_beat_index,

    // PROTECTED BEAT, ONE CYCLE LATER
    output wire [LANES*`RGL_LANE_BITS-1:0] m_beat_data,
    output wire                            m_beat_valid,
    output wire [                     1:0] m_beat_index
);

  `include "rgl_gf.vh"

  localparam BEAT_BITS = LANES * `RGL_LANE_BITS;
  localparam BEAT_BYTES = BEAT_BITS / 8;
  localparam BEATS = `RGL_FLIT_BYTES / BEAT_BYTES;
  localparam integer LAST_BEAT_I = BEATS - 1;
  localparam [1:0] LAST_BEAT = LAST_BEAT_I[1:0];
  localparam LAST_BASE = (BEATS - 1) * BEAT_BYTES;  // flit byte of the last beat's byte 0
  localparam CRC_OFFSET = `RGL_CRC_BYTE - LAST_BASE;  // CRC message bytes in the last beat
  localparam UPPER_BYTES = BEAT_BYTES - CRC_OFFSET;
  localparam FIELD_BYTES = `RGL_FEC_BYTE - `RGL_CRC_BYTE;
  localparam PARITY_BYTES = `RGL_FLIT_BYTES - `RGL_FEC_BYTE;
  localparam CLASSES = `RGL_RS_INTERLEAVES;
  localparam ORDER = 255;  // of x modulo g, whose roots 1 and alpha have order dividing 255

  // BEAT GEOMETRY
  // Beat byte o of beat b is flit byte b * BEAT_BYTES + o, in interleave of that mod 3.
  function integer class_of;
    input integer beat;
    input integer interleave;
    begin
      class_of = (interleave + CLASSES - (beat * BEAT_BYTES) % CLASSES) % CLASSES;
    end
  endfunction

  function integer class_bytes;
    input integer class_index;
    begin
      class_bytes = (BEAT_BYTES - class_index + CLASSES - 1) / CLASSES;
    end
  endfunction

  // Remainder t1 x + t0 times x^count mod g, as a matrix: bit 16o+i is set when output bit
  // o takes input bit i.
  function [15:0] remainder_step;
    input [15:0] remainder;
    begin
      remainder_step = {gf_mul(8'h03, remainder[15:8]) ^ remainder[7:0], gf_xtime(remainder[15:8])};
    end
  endfunction

  function [255:0] shift_matrix;
    input integer count;
    integer i;
    integer o;
    integer n;
    reg [15:0] column;
    begin
      shift_matrix = 256'd0;
      for (i = 0; i < 16; i = i + 1) begin
        column = 16'd1 << i;
        for (n = 0; n < count; n = n + 1) column = remainder_step(column);
        for (o = 0; o < 16; o = o + 1) shift_matrix[16*o+i] = column[o];
      end
    end
  endfunction

  wire first = s_beat_index == 2'd0;
  wire last = s_beat_index == LAST_BEAT;

  // CRC
  reg [63:0] crc_reg;
  wire [63:0] crc_beat;
  wire [63:0] crc_last;
  wire [63:0] crc_field;  // most significant byte first

  rgl_crc64_bytes #(
      .BYTES(BEAT_BYTES)
  ) u_crc_beat (
      .crc_in (first ? `RGL_CRC_INIT : crc_reg),
      .data   (s_beat_data),
      .crc_out(crc_beat)
  );

  rgl_crc64_bytes #(
      .BYTES(CRC_OFFSET)
  ) u_crc_last (
      .crc_in (crc_reg),
      .data   (s_beat_data[8*CRC_OFFSET-1:0]),
      .crc_out(crc_last)
  );

  genvar gy;
  generate
    for (gy = 0; gy < FIELD_BYTES; gy = gy + 1) begin : g_field
      assign crc_field[8*gy+7:8*gy] = crc_last[63-8*gy:56-8*gy];
    end
  endgenerate

  always @(posedge clk) begin
    if (s_beat_valid) crc_reg <= crc_beat;
  end

  // RS REMAINDER TERMS
  // The CRC field of the last beat comes late, so its term has a tree of its own.
  wire [47:0] lower_term;
  wire [47:0] upper_term;
  wire [47:0] field_term;

  rgl_rs_beat_remainder #(
      .CHUNK(BEAT_BYTES),
      .FIRST(0),
      .BYTES(CRC_OFFSET)
  ) u_lower (
      .data(s_beat_data[8*CRC_OFFSET-1:0]),
      .term(lower_term)
  );

  rgl_rs_beat_remainder #(
      .CHUNK(BEAT_BYTES),
      .FIRST(CRC_OFFSET),
      .BYTES(UPPER_BYTES)
  ) u_upper (
      .data(s_beat_data[BEAT_BITS-1:8*CRC_OFFSET]),
      .term(upper_term)
  );

  rgl_rs_beat_remainder #(
      .CHUNK(BEAT_BYTES),
      .FIRST(CRC_OFFSET),
      .BYTES(FIELD_BYTES)
  ) u_field (
      .data(crc_field),
      .term(field_term)
  );

  wire [47:0] beat_term = lower_term ^ upper_term;
  wire [47:0] last_term = lower_term ^ field_term;

  // REMAINDER UPDATE
  // Per interleave the remainder of m(x) x^2 mod g is advanced by the beat's symbols:
  // R' = R x^k + (beat term), k the interleave's symbols in the beat. The last beat is
  // taken with its parity bytes as zero symbols, which leaves parity * x^2, so parity is
  // that times x^-2 = x^253.
  reg  [47:0] remainder_reg;
  wire [47:0] remainder_next;
  wire [47:0] parity_x2;
  wire [47:0] parity;  // interleave j at [16j+15:16j]

  genvar j;
  genvar go;
  genvar gb;
  generate
    for (j = 0; j < CLASSES; j = j + 1) begin : g_interleave
      wire [15:0] held = remainder_reg[16*j+15:16*j];
      wire [16*BEATS-1:0] candidate;

      for (gb = 0; gb < BEATS; gb = gb + 1) begin : g_beat
        localparam R = class_of(gb, j);
        localparam [255:0] SHIFT = shift_matrix(class_bytes(R));
        wire [15:0] shifted;
        wire [15:0] term = (gb == BEATS - 1) ? last_term[16*R+15:16*R] : beat_term[16*R+15:16*R];
        for (go = 0; go < 16; go = go + 1) begin : g_bit
          assign shifted[go] = (gb == 0) ? 1'b0 : ^(held & SHIFT[16*go+15:16*go]);
        end
        assign candidate[16*gb+15:16*gb] = shifted ^ term;
      end

      assign remainder_next[16*j+15:16*j] = candidate[16*s_beat_index+:16];
      assign parity_x2[16*j+15:16*j] = candidate[16*(BEATS-1)+:16];

      localparam [255:0] UNSHIFT = shift_matrix(ORDER - 2);
      for (go = 0; go < 16; go = go + 1) begin : g_parity
        assign parity[16*j+go] = ^(parity_x2[16*j+15:16*j] & UNSHIFT[16*go+15:16*go]);
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (s_beat_valid) remainder_reg <= remainder_next;
  end

  // LAST BEAT
  // Parity byte p holds the x^1 coefficient of interleave p mod 3 when it is that
  // interleave's first parity byte.
  wire [8*PARITY_BYTES-1:0] parity_bytes;

  generate
    for (gy = 0; gy < PARITY_BYTES; gy = gy + 1) begin : g_parity_byte
      localparam J = (`RGL_FEC_BYTE + gy) % CLASSES;
      localparam HIGH = gy < CLASSES;
      assign parity_bytes[8*gy+7:8*gy] = HIGH ? parity[16*J+15:16*J+8] : parity[16*J+7:16*J];
    end
  endgenerate

  wire [BEAT_BITS-1:0] last_beat = {parity_bytes, crc_field, s_beat_data[8*CRC_OFFSET-1:0]};

  // OUTPUT REGISTER
  reg [BEAT_BITS-1:0] beat_data_reg;
  reg [1:0] beat_index_reg;
  reg beat_valid_reg;

  always @(posedge clk) begin
    if (s_beat_valid) begin
      beat_data_reg  <= last ? last_beat : s_beat_data;
      beat_index_reg <= s_beat_index;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) beat_valid_reg <= 1'b0;
    else beat_valid_reg <= s_beat_valid;
  end

  assign m_beat_data  = beat_data_reg;
  assign m_beat_valid = beat_valid_reg;
  assign m_beat_index = beat_index_reg;

endmodule
