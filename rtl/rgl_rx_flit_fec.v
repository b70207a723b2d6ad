// Receive FEC correction and CRC check of a whole flit with a fixed depth of three cycles.

`include "rgl_defs.vh"

module rgl_rx_flit_fec (
    input wire clk,
    input wire rst_n,
    input wire link_reset,

    // FLIT IN, R1
    input wire [`RGL_FLIT_BITS-1:0] rx_flit,
    input wire                      rx_flit_valid,

    // CORRECTED PAYLOAD, R2
    output wire [`RGL_PAY_BITS-1:0] flit_words,
    output wire [ `RGL_COUNT_W-1:0] flit_count,
    output wire                     flit_valid,

    // CHECK RESULT, R4
    output wire                 lp_valid,
    output wire                 good,
    output wire [`RGL_LP_W-1:0] lp,
    output wire                 ev_corrected,
    output wire                 ev_bad
);

  localparam CHECKED_BYTES = `RGL_FEC_BYTE;  // data bytes of the RS code
  localparam TAIL_BYTES = `RGL_FEC_BYTE - `RGL_LP_BYTE;

  // Flits are checked around a link reset too. The units that own link state decide what
  // to do with the result.
  // verilator lint_off UNUSEDSIGNAL
  wire unused_reset = link_reset;
  // verilator lint_on UNUSEDSIGNAL

  // CORRECT, R1
  // The locate flags are registered and reduced in R2, which keeps the OR over every
  // symbol out of the correction cycle.
  localparam SYMBOLS0 = (`RGL_FLIT_BYTES + `RGL_RS_INTERLEAVES - 1) / `RGL_RS_INTERLEAVES;
  localparam SYMBOLS1 = (`RGL_FLIT_BYTES + `RGL_RS_INTERLEAVES - 2) / `RGL_RS_INTERLEAVES;
  localparam LOCATE_BITS = SYMBOLS0 + 2 * SYMBOLS1;

  wire [8*CHECKED_BYTES-1:0] fixed;
  wire [LOCATE_BITS-1:0] located;
  wire [`RGL_RS_INTERLEAVES-1:0] syndrome0_set;
  wire [`RGL_RS_INTERLEAVES-1:0] syndrome1_set;
  wire [`RGL_RS_INTERLEAVES-1:0] interleave_fixed;  // R2
  reg [LOCATE_BITS-1:0] located_reg;

  genvar j;
  genvar s;
  generate
    for (j = 0; j < `RGL_RS_INTERLEAVES; j = j + 1) begin : g_interleave
      localparam SYMBOLS = j == 0 ? SYMBOLS0 : SYMBOLS1;
      localparam LOCATE_BASE = j == 0 ? 0 : SYMBOLS0 + (j - 1) * SYMBOLS1;
      wire [8*SYMBOLS-1:0] codeword;
      wire [8*(SYMBOLS-2)-1:0] data;

      for (s = 0; s < SYMBOLS; s = s + 1) begin : g_symbol
        localparam POS = j + `RGL_RS_INTERLEAVES * s;
        assign codeword[8*s+7:8*s] = rx_flit[8*POS+7:8*POS];
        if (s < SYMBOLS - 2) begin : g_data
          assign fixed[8*POS+7:8*POS] = data[8*s+7:8*s];
        end
      end

      rgl_rs_correct #(
          .SYMBOLS(SYMBOLS)
      ) u_correct (
          .codeword     (codeword),
          .data         (data),
          .located      (located[LOCATE_BASE+SYMBOLS-1:LOCATE_BASE]),
          .syndrome0_set(syndrome0_set[j]),
          .syndrome1_set(syndrome1_set[j])
      );

      assign interleave_fixed[j] = |located_reg[LOCATE_BASE+SYMBOLS-1:LOCATE_BASE];
    end
  endgenerate

  // R2 REGISTERS
  reg [`RGL_PAY_BITS-1:0] words_reg;
  reg [8*TAIL_BYTES-1:0] tail_reg;
  reg [`RGL_RS_INTERLEAVES-1:0] syndrome0_reg;
  reg [`RGL_RS_INTERLEAVES-1:0] syndrome1_reg;
  reg valid_r2_reg;

  always @(posedge clk) begin
    if (rx_flit_valid) begin
      words_reg     <= fixed[`RGL_PAY_BITS-1:0];
      tail_reg      <= fixed[8*CHECKED_BYTES-1:`RGL_PAY_BITS];
      located_reg   <= located;
      syndrome0_reg <= syndrome0_set;
      syndrome1_reg <= syndrome1_set;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) valid_r2_reg <= 1'b0;
    else valid_r2_reg <= rx_flit_valid;
  end

  assign flit_words = words_reg;
  assign flit_count = tail_reg[`RGL_LP_COUNT];
  assign flit_valid = valid_r2_reg;

  // DECODE OUTCOME, R2
  // An interleave is uncorrectable when S0 is set and no symbol was located, or when S1
  // alone is set.
  wire fixed_r2 = |interleave_fixed;
  wire bad_r2 = |((syndrome0_reg & ~interleave_fixed) | (~syndrome0_reg & syndrome1_reg));

  // CRC, R2
  wire [`RGL_LP_W-1:0] lp_r2 = tail_reg[`RGL_LP_W-1:0];
  wire [63:0] crc;
  wire [63:0] crc_received;

  rgl_crc64_bytes #(
      .BYTES(`RGL_CRC_MSG_BYTES)
  ) u_crc (
      .crc_in (`RGL_CRC_INIT),
      .data   ({lp_r2, words_reg}),
      .crc_out(crc)
  );

  genvar b;
  generate
    for (b = 0; b < 8; b = b + 1) begin : g_crc_byte
      assign crc_received[63-8*b:56-8*b] = tail_reg[`RGL_LP_W+8*b+7:`RGL_LP_W+8*b];
    end
  endgenerate

  // R3 REGISTERS
  reg [63:0] crc_diff_reg;
  reg [`RGL_LP_W-1:0] lp_r3_reg;
  reg fixed_r3_reg;
  reg bad_r3_reg;
  reg valid_r3_reg;

  always @(posedge clk) begin
    if (valid_r2_reg) begin
      crc_diff_reg <= crc ^ crc_received;
      lp_r3_reg    <= lp_r2;
      fixed_r3_reg <= fixed_r2;
      bad_r3_reg   <= bad_r2;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) valid_r3_reg <= 1'b0;
    else valid_r3_reg <= valid_r2_reg;
  end

  // COMPARE, R3
  // A reserved used-word count is treated as a bad flit, so no unit acts on it.
  wire [`RGL_COUNT_W-1:0] count_r3 = lp_r3_reg[`RGL_LP_COUNT];
  wire reserved_count = (count_r3 > 6'd59) & (count_r3 != `RGL_COUNT_INIT);
  wire pass = valid_r3_reg & ~bad_r3_reg & ~|crc_diff_reg & ~reserved_count;

  // R4 REGISTERS
  reg [`RGL_LP_W-1:0] lp_reg;
  reg lp_valid_reg;
  reg good_reg;
  reg corrected_reg;
  reg bad_reg;

  always @(posedge clk) begin
    if (valid_r3_reg) lp_reg <= lp_r3_reg;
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
      corrected_reg <= pass & fixed_r3_reg;
      bad_reg       <= valid_r3_reg & ~pass;
    end
  end

  assign lp_valid = lp_valid_reg;
  assign good = good_reg;
  assign lp = lp_reg;
  assign ev_corrected = corrected_reg;
  assign ev_bad = bad_reg;

endmodule
