// Receive FEC correction and CRC check of a flit that arrives in 64-byte beats.

`include "rgl_defs.vh"

module rgl_rx_beat_fec #(
    parameter LANES = 4  // small build, 64-byte beats
) (
    input wire clk,
    input wire rst_n,

    // BEAT IN, LAST BEAT IN R1
    input wire [LANES*`RGL_LANE_BITS-1:0] s_beat_data,
    input wire                            s_beat_valid,
    input wire [                     1:0] s_beat_index,

    // CORRECTED BEATS, BEAT b IN R2+b
    output wire [LANES*`RGL_LANE_BITS-1:0] m_beat_data,
    output wire                            m_beat_valid,
    output wire [                     1:0] m_beat_index,
    output wire [        `RGL_COUNT_W-1:0] flit_count,    // R2, with beat 0

    // LEAD BEAT, R2: the first beat with a payload word that is not zero, when beat 0 has none
    output wire                            m_lead_valid,
    output wire [                     1:0] m_lead_index,
    output wire [LANES*`RGL_LANE_BITS-1:0] m_lead_data,

    // CHECK RESULT, R4
    output wire                 lp_valid,
    output wire                 good,
    output wire [`RGL_LP_W-1:0] lp,
    output wire                 ev_corrected,
    output wire                 ev_bad
);

  `include "rgl_gf.vh"

  localparam BEAT_BITS = LANES * `RGL_LANE_BITS;
  localparam BEAT_BYTES = BEAT_BITS / 8;
  localparam BEATS = `RGL_FLIT_BYTES / BEAT_BYTES;
  localparam integer LAST_BEAT_I = BEATS - 1;
  localparam [1:0] LAST_BEAT = LAST_BEAT_I[1:0];
  localparam LAST_BASE = (BEATS - 1) * BEAT_BYTES;  // flit byte of the last beat's byte 0
  localparam CRC_OFFSET = `RGL_CRC_BYTE - LAST_BASE;
  localparam LP_OFFSET = `RGL_LP_BYTE - LAST_BASE;
  localparam LP_BYTES = `RGL_LP_W / 8;
  localparam FIELD_BYTES = `RGL_FEC_BYTE - `RGL_CRC_BYTE;
  localparam CLASSES = `RGL_RS_INTERLEAVES;
  localparam ORDER = 255;  // of alpha
  localparam DEGREE_W = 7;  // symbols per interleave below 128
  localparam DEGREES_N = 1 << DEGREE_W;

  // BEAT GEOMETRY
  // Beat byte o of beat b is flit byte b * BEAT_BYTES + o, in interleave of that mod 3.
  // Offsets of one residue class r share an interleave in every beat.
  function integer interleave_of;
    input integer beat;
    input integer class_index;
    begin
      interleave_of = (beat * BEAT_BYTES + class_index) % CLASSES;
    end
  endfunction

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

  function integer symbols_of;
    input integer interleave;
    begin
      symbols_of = (`RGL_FLIT_BYTES - interleave + CLASSES - 1) / CLASSES;
    end
  endfunction

  // degree in its interleave of the last byte of class r in beat b
  function integer last_degree;
    input integer beat;
    input integer class_index;
    integer flit_byte;
    integer interleave;
    begin
      flit_byte   = beat * BEAT_BYTES + BEAT_BYTES - 1 - ((BEAT_BYTES - 1 - class_index) % CLASSES);
      interleave  = flit_byte % CLASSES;
      last_degree = symbols_of(interleave) - 1 - (flit_byte - interleave) / CLASSES;
    end
  endfunction

  // entry v: the exponent of v as a power of alpha (entry 0 unused)
  function [8*256-1:0] log_table;
    input integer order;
    integer i;
    reg [7:0] power;
    begin
      log_table = {8 * 256{1'b0}};
      power = 8'h01;
      for (i = 0; i < order; i = i + 1) begin
        log_table[8*power+:8] = i[7:0];
        power = gf_xtime(power);
      end
    end
  endfunction

  localparam [8*256-1:0] LOG = log_table(ORDER);

  // product with a constant matrix from gf_const_matrix
  function [7:0] gf_apply;
    input [63:0] matrix;
    input [7:0] operand;
    integer q;
    begin
      gf_apply = 8'd0;
      for (q = 0; q < 8; q = q + 1) gf_apply[q] = ^(operand & matrix[8*q+:8]);
    end
  endfunction

  wire first = s_beat_index == 2'd0;
  wire last = s_beat_index == LAST_BEAT;
  wire flit_end = s_beat_valid & last;  // R1

  // BEAT STORE
  // Beat b is kept as received until R1, when every beat is corrected and written back, and
  // then corrected until it leaves in R2+b. At one beat per cycle the next flit's beat b
  // arrives in R2+b, just after.
  wire [BEATS*BEAT_BITS-1:0] stored;
  wire [BEATS*BEAT_BITS-1:0] fixed;  // R1

  genvar gb;
  generate
    for (gb = 0; gb < BEATS; gb = gb + 1) begin : g_store
      reg [BEAT_BITS-1:0] beat_reg;
      always @(posedge clk) begin
        if (flit_end) beat_reg <= fixed[BEAT_BITS*gb+:BEAT_BITS];
        else if (s_beat_valid && s_beat_index == gb) beat_reg <= s_beat_data;
      end
      assign stored[BEAT_BITS*gb+:BEAT_BITS] = beat_reg;
    end
  endgenerate

  // SYNDROMES
  // Per interleave S0' = S0 + T0 and S1' = S1 alpha^k + T1, k the interleave's symbols in
  // the beat and T0, T1 the terms of its class of offsets.
  wire [23:0] term0;
  wire [23:0] term1;
  reg  [23:0] s0_acc_reg;
  reg  [23:0] s1_acc_reg;
  wire [23:0] s0_next;
  wire [23:0] s1_next;
  wire [23:0] s0_final;  // R1
  wire [23:0] s1_final;

  rgl_rs_beat_syndrome #(
      .BYTES(BEAT_BYTES)
  ) u_syndrome (
      .data (s_beat_data),
      .term0(term0),
      .term1(term1)
  );

  genvar j;
  genvar r;
  generate
    for (j = 0; j < CLASSES; j = j + 1) begin : g_accumulate
      wire [8*BEATS-1:0] candidate0;
      wire [8*BEATS-1:0] candidate1;
      for (gb = 0; gb < BEATS; gb = gb + 1) begin : g_beat
        localparam R = class_of(gb, j);
        localparam [63:0] SHIFT = gf_const_matrix(gf_alpha_pow(class_bytes(R)));
        if (gb == 0) begin : g_first
          assign candidate0[7:0] = term0[8*R+7:8*R];
          assign candidate1[7:0] = term1[8*R+7:8*R];
        end else begin : g_later
          assign candidate0[8*gb+7:8*gb] = s0_acc_reg[8*j+7:8*j] ^ term0[8*R+7:8*R];
          assign candidate1[8*gb+7:8*gb] = gf_apply(
              SHIFT, s1_acc_reg[8*j+7:8*j]
          ) ^ term1[8*R+7:8*R];
        end
      end
      assign s0_next[8*j+7:8*j]  = candidate0[8*s_beat_index+:8];
      assign s1_next[8*j+7:8*j]  = candidate1[8*s_beat_index+:8];
      assign s0_final[8*j+7:8*j] = candidate0[8*(BEATS-1)+:8];
      assign s1_final[8*j+7:8*j] = candidate1[8*(BEATS-1)+:8];
    end
  endgenerate

  always @(posedge clk) begin
    if (s_beat_valid) begin
      s0_acc_reg <= s0_next;
      s1_acc_reg <= s1_next;
    end
  end

  // CRC
  reg  [63:0] crc_reg;
  wire [63:0] crc_beat;
  wire [63:0] crc_last;
  wire [63:0] crc_field;  // received, most significant byte first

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
      assign crc_field[63-8*gy:56-8*gy] = s_beat_data[8*(CRC_OFFSET+gy)+7:8*(CRC_OFFSET+gy)];
    end
  endgenerate

  always @(posedge clk) begin
    if (s_beat_valid) crc_reg <= crc_beat;
  end

  // R2 REGISTERS
  // Loaded in R1 and held until the next flit's R1, at least a flit's beats later.
  reg [23:0] s0_reg;
  reg [23:0] s1_reg;
  reg [63:0] check_reg;  // CRC(received) ^ received field
  reg [`RGL_LP_W-1:0] lp_r2_reg;
  wire [`RGL_LP_W-1:0] lp_fixed;

  always @(posedge clk) begin
    if (flit_end) begin
      s0_reg    <= s0_final;
      s1_reg    <= s1_final;
      check_reg <= crc_last ^ crc_field;
      lp_r2_reg <= lp_fixed;
    end
  end

  // CORRECTION, R1
  // One bank of compares per beat corrects all four beats in R1, beats 0 to 2 from their
  // registers and beat 3 as it comes, from the syndromes as they complete. For class r of
  // beat b the bank takes S1 and S0 of its interleave and D, the degree of the class's last
  // byte in the beat.
  generate
    for (gb = 0; gb < BEATS; gb = gb + 1) begin : g_correct
      localparam integer D0 = last_degree(gb, 0);
      localparam integer D1 = last_degree(gb, 1);
      localparam integer D2 = last_degree(gb, 2);
      localparam [23:0] DEGREES = {D2[7:0], D1[7:0], D0[7:0]};
      wire [23:0] syndrome1;
      wire [23:0] value;
      for (r = 0; r < CLASSES; r = r + 1) begin : g_class
        localparam J = interleave_of(gb, r);
        assign syndrome1[8*r+7:8*r] = s1_final[8*J+7:8*J];
        assign value[8*r+7:8*r] = s0_final[8*J+7:8*J];
      end

      rgl_rs_beat_correct #(
          .CHUNK  (BEAT_BYTES),
          .FIRST  (0),
          .BYTES  (BEAT_BYTES),
          .DEGREES(DEGREES)
      ) u_correct (
          .data     (gb == BEATS - 1 ? s_beat_data : stored[BEAT_BITS*gb+:BEAT_BITS]),
          .syndrome1(syndrome1),
          .value    (value),
          .fixed    (fixed[BEAT_BITS*gb+:BEAT_BITS])
      );
    end
  endgenerate

  // The link payload is corrected by compares of its own, for the used-word count in R2.
  localparam integer LP_D0 = last_degree(BEATS - 1, 0);
  localparam integer LP_D1 = last_degree(BEATS - 1, 1);
  localparam integer LP_D2 = last_degree(BEATS - 1, 2);
  localparam [23:0] LP_DEGREES = {LP_D2[7:0], LP_D1[7:0], LP_D0[7:0]};
  wire [23:0] lp_syndrome1;
  wire [23:0] lp_value;

  generate
    for (r = 0; r < CLASSES; r = r + 1) begin : g_lp_class
      localparam JL = interleave_of(BEATS - 1, r);
      assign lp_syndrome1[8*r+7:8*r] = s1_final[8*JL+7:8*JL];
      assign lp_value[8*r+7:8*r] = s0_final[8*JL+7:8*JL];
    end
  endgenerate

  rgl_rs_beat_correct #(
      .CHUNK  (BEAT_BYTES),
      .FIRST  (LP_OFFSET),
      .BYTES  (LP_BYTES),
      .DEGREES(LP_DEGREES)
  ) u_correct_lp (
      .data     (s_beat_data[8*LP_OFFSET+:`RGL_LP_W]),
      .syndrome1(lp_syndrome1),
      .value    (lp_value),
      .fixed    (lp_fixed)
  );

  // LEAD BEAT, R2
  // The corrected beats are all in the store in R2, so the lead is found there and not
  // behind the correction in R1. Words past the used-word count are zero, so only the
  // payload words are tested, not the link payload, CRC and parity of beat 3.
  localparam LAST_PAY_BITS = 32 * `RGL_PAY_WORDS - 8 * LAST_BASE;
  reg valid_r2_reg;

  wire [BEATS-1:0] payload_set;
  generate
    for (gb = 0; gb < BEATS; gb = gb + 1) begin : g_zero
      localparam PAY_BITS = (gb == BEATS - 1) ? LAST_PAY_BITS : BEAT_BITS;
      assign payload_set[gb] = |stored[BEAT_BITS*gb+:PAY_BITS];
    end
  endgenerate

  wire lead = ~payload_set[0] & |payload_set[BEATS-1:1];
  wire [1:0] lead_index = payload_set[1] ? 2'd1 : (payload_set[2] ? 2'd2 : 2'd3);

  assign m_lead_valid = valid_r2_reg & lead;
  assign m_lead_index = lead_index;
  assign m_lead_data  = stored[BEAT_BITS*lead_index+:BEAT_BITS];

  // IN-ORDER BEATS, R2 TO R5
  // Beat 0 is registered from its correction in R1, the later beats from the corrected store.
  reg run_reg;
  reg [1:0] run_beat_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg <= 1'b0;
      run_beat_reg <= 2'd0;
    end else if (flit_end) begin
      run_reg <= 1'b1;
      run_beat_reg <= 2'd1;
    end else if (run_reg) begin
      run_reg <= run_beat_reg != LAST_BEAT;
      run_beat_reg <= run_beat_reg + 2'd1;
    end
  end

  reg [BEAT_BITS-1:0] out_data_reg;
  reg [1:0] out_index_reg;
  reg out_valid_reg;

  always @(posedge clk) begin
    if (flit_end || run_reg) begin
      out_data_reg  <= flit_end ? fixed[BEAT_BITS-1:0] : stored[BEAT_BITS*run_beat_reg+:BEAT_BITS];
      out_index_reg <= flit_end ? 2'd0 : run_beat_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) out_valid_reg <= 1'b0;
    else out_valid_reg <= flit_end | run_reg;
  end

  assign m_beat_data  = out_data_reg;
  assign m_beat_valid = out_valid_reg;
  assign m_beat_index = out_index_reg;
  assign flit_count   = lp_r2_reg[`RGL_LP_COUNT];

  // LOCATE, R2
  // alpha^k = S1 / S0 through the log table. An interleave is uncorrectable when exactly
  // one syndrome is zero or when k falls outside the shortened code.
  wire [CLASSES-1:0] fix_r2;
  wire [CLASSES-1:0] bad_r2;
  wire [DEGREE_W*CLASSES-1:0] degree_r2;
  reg [DEGREES_N*CLASSES-1:0] degree_hot_r2;
  integer entry;  // one-hot entry of the three interleaves

  generate
    for (j = 0; j < CLASSES; j = j + 1) begin : g_locate
      localparam integer SYMBOLS_I = symbols_of(j);
      localparam [7:0] SYMBOLS = SYMBOLS_I[7:0];
      wire [7:0] syndrome0 = s0_reg[8*j+7:8*j];
      wire [7:0] syndrome1 = s1_reg[8*j+7:8*j];
      wire [7:0] log0 = LOG[8*syndrome0+:8];
      wire [7:0] log1 = LOG[8*syndrome1+:8];
      wire [8:0] difference = {1'b0, log1} - {1'b0, log0};
      // a negative difference wraps by 256 and is brought back by 255
      wire [7:0] degree = difference[8] ? difference[7:0] - 8'd1 : difference[7:0];
      wire zero0 = ~|syndrome0;
      wire zero1 = ~|syndrome1;
      wire in_code = degree < SYMBOLS;

      assign fix_r2[j] = ~zero0 & ~zero1 & in_code;
      assign bad_r2[j] = (zero0 ^ zero1) | (~zero0 & ~zero1 & ~in_code);
      assign degree_r2[DEGREE_W*j+DEGREE_W-1:DEGREE_W*j] = degree[DEGREE_W-1:0];
    end
  endgenerate

  always @(*) begin
    for (entry = 0; entry < DEGREES_N * CLASSES; entry = entry + 1) begin
      degree_hot_r2[entry] = degree_r2[DEGREE_W*(entry>>DEGREE_W)+:DEGREE_W] ==
          entry[DEGREE_W-1:0];
    end
  end

  // R3 REGISTERS
  // The degree is kept one-hot for the CRC term's table.
  reg [DEGREES_N*CLASSES-1:0] degree_hot_reg;
  reg [CLASSES-1:0] fix_reg;
  reg bad_r3_reg;
  reg valid_r3_reg;

  always @(posedge clk) begin
    if (valid_r2_reg) begin
      degree_hot_reg <= degree_hot_r2;
      fix_reg        <= fix_r2;
      bad_r3_reg     <= |bad_r2;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_r2_reg <= 1'b0;
      valid_r3_reg <= 1'b0;
    end else begin
      valid_r2_reg <= flit_end;
      valid_r3_reg <= valid_r2_reg;
    end
  end

  // CRC CHECK, R3
  // Each correction adds its position's constant times its value to the check.
  wire [64*CLASSES-1:0] terms;

  generate
    for (j = 0; j < CLASSES; j = j + 1) begin : g_term
      rgl_rx_beat_crc_term #(
          .INTERLEAVE(j)
      ) u_term (
          .degree_hot(degree_hot_reg[DEGREES_N*j+:DEGREES_N]),
          .value ({8{fix_reg[j]}} & s0_reg[8*j+7:8*j]),
          .term  (terms[64*j+63:64*j])
      );
    end
  endgenerate

  wire [63:0] check = check_reg ^ terms[63:0] ^ terms[127:64] ^ terms[191:128];

  // A reserved used-word count is treated as a bad flit, so no unit acts on it.
  wire [`RGL_COUNT_W-1:0] count_r3 = lp_r2_reg[`RGL_LP_COUNT];
  wire reserved_count = (count_r3 > 6'd59) & (count_r3 != `RGL_COUNT_INIT);
  wire pass = valid_r3_reg & ~bad_r3_reg & ~|check & ~reserved_count;

  // R4 REGISTERS
  reg [`RGL_LP_W-1:0] lp_reg;
  reg lp_valid_reg;
  reg good_reg;
  reg corrected_reg;
  reg bad_reg;

  always @(posedge clk) begin
    if (valid_r3_reg) lp_reg <= lp_r2_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      lp_valid_reg  <= 1'b0;
      good_reg      <= 1'b0;
      corrected_reg <= 1'b0;
      bad_reg       <= 1'b0;
    end else begin
      lp_valid_reg  <= valid_r3_reg;
      good_reg      <= pass;
      corrected_reg <= pass & (|fix_reg);
      bad_reg       <= valid_r3_reg & ~pass;
    end
  end

  assign lp_valid = lp_valid_reg;
  assign good = good_reg;
  assign lp = lp_reg;
  assign ev_corrected = corrected_reg;
  assign ev_bad = bad_reg;

endmodule
