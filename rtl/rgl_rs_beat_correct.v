// Single-symbol correction of a run of beat bytes from the syndromes of their interleaves.

`include "rgl_defs.vh"

module rgl_rs_beat_correct #(
    parameter CHUNK = 64,  // beat bytes
    parameter FIRST = 0,   // beat offset of data byte 0
    parameter BYTES = 64,
    parameter [23:0] DEGREES = 24'd0  // class r at [8r+7:8r], D of its last byte
) (
    input  wire [8*BYTES-1:0] data,
    input  wire [       23:0] syndrome1,  // class r, S1 of its interleave
    input  wire [       23:0] value,      // class r, S0 of its interleave
    output wire [8*BYTES-1:0] fixed
);

  `include "rgl_gf.vh"

  localparam CLASSES = `RGL_RS_INTERLEAVES;

  function integer last_offset;
    input integer class_index;
    begin
      last_offset = CHUNK - 1 - ((CHUNK - 1 - class_index) % CLASSES);
    end
  endfunction

  // LOCATE AND CORRECT
  // D is the degree of the class's last byte in its interleave. A byte d symbols before it
  // has degree D + d, so it is in error when alpha^(D + d) * S0 equals S1, one constant
  // product per byte. With S0 zero the match adds nothing.
  genvar gy;
  genvar q;
  generate
    for (gy = 0; gy < BYTES; gy = gy + 1) begin : g_byte
      localparam OFFSET = FIRST + gy;
      localparam R = OFFSET % CLASSES;
      localparam integer DEGREE = {24'd0, DEGREES[8*R+:8]} + (last_offset(R) - OFFSET) / CLASSES;
      localparam [63:0] MATRIX = gf_const_matrix(gf_alpha_pow(DEGREE));
      wire [7:0] expected;
      wire hit;
      for (q = 0; q < 8; q = q + 1) begin : g_bit
        assign expected[q] = ^(value[8*R+7:8*R] & MATRIX[8*q+7:8*q]);
      end
      assign hit = expected == syndrome1[8*R+7:8*R];
      assign fixed[8*gy+7:8*gy] = data[8*gy+7:8*gy] ^ ({8{hit}} & value[8*R+7:8*R]);
    end
  endgenerate

endmodule
