// Receive ring write compaction of the small build: drops a beat's skipped words and closes the gaps.

`include "rgl_defs.vh"

module rgl_rx_beat_compact (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire                              link_reset,
    // R5 + b, beat that found earlier words stored
    input  wire                              wr_valid,
    input  wire [        `RGL_BEAT_BITS-1:0] wr_words,
    input  wire [       `RGL_BEAT_WORDS-1:0] wr_skip,
    input  wire [     2*`RGL_BEAT_WORDS-1:0] wr_tag,
    // W1, words kept
    output wire                              w1_valid,
    output wire [                       6:0] w1_count,
    // W2, compacted from word 0
    output reg                               w2_valid,
    output wire [                       6:0] w2_count,
    output reg  [`RGL_BEAT_WORDS*(32+2)-1:0] w2_data,
    output reg  [     2*`RGL_BEAT_WORDS-1:0] w2_flag      // takes a slot, rounds up
);

  localparam WORDS = `RGL_BEAT_WORDS;
  localparam EW = 34;  // tag and data

  localparam TAG_PREFIX = 2'd2;
  localparam TAG_LAST_SHORT = 2'd3;
  localparam LEVELS = 4;  // shifts of 1, 2, 4 and 8 words
  localparam SW = 5;  // drop count, 0 to 16

  integer                i;
  integer                b;

  // W0 DROP COUNTS, dropped words before each word, by a log-depth prefix sum
  reg     [WORDS*SW-1:0] drop_sum [0:LEVELS];
  reg     [WORDS*SW-1:0] w0_shift;
  reg     [         6:0] w0_n;

  always @* begin
    for (i = 0; i < WORDS; i = i + 1) begin
      drop_sum[0][SW*i+:SW] = {{(SW - 1) {1'b0}}, wr_skip[i]};
    end
    for (b = 0; b < LEVELS; b = b + 1) begin
      for (i = 0; i < WORDS; i = i + 1) begin
        if (i >= (1 << b)) begin
          drop_sum[b+1][SW*i+:SW] = drop_sum[b][SW*i+:SW] + drop_sum[b][SW*(i-(1<<b))+:SW];
        end else begin
          drop_sum[b+1][SW*i+:SW] = drop_sum[b][SW*i+:SW];
        end
      end
    end
    for (i = 0; i < WORDS; i = i + 1) begin
      w0_shift[SW*i+:SW] = (i == 0) ? {SW{1'b0}} : drop_sum[LEVELS][SW*(i-1)+:SW];
    end
    w0_n = WORDS[6:0] - {2'b00, drop_sum[LEVELS][SW*(WORDS-1)+:SW]};
  end

  // W1 REGISTERS, beat, keep mask and drop counts
  reg                w1_valid_reg;
  reg [WORDS*EW-1:0] w1_data_reg;
  reg [   WORDS-1:0] w1_keep_reg;
  reg [WORDS*SW-1:0] w1_shift_reg;
  reg [         6:0] w1_n_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      w1_valid_reg <= 1'b0;
    end else begin
      w1_valid_reg <= wr_valid && !link_reset;
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < WORDS; i = i + 1) begin
      w1_data_reg[EW*i+:EW] <= {wr_tag[2*i+:2], wr_words[32*i+:32]};
      w1_keep_reg[i] <= !wr_skip[i];
    end
    w1_shift_reg <= w0_shift;
    w1_n_reg <= w0_n;
  end

  assign w1_valid = w1_valid_reg;
  assign w1_count = w1_valid_reg ? w1_n_reg : 7'd0;

  // W1 COMPACTION, shifts toward word 0 by the count of dropped words before each word
  reg [WORDS*EW-1:0] cmp_data [0:LEVELS];
  reg [   WORDS-1:0] cmp_valid[0:LEVELS];
  reg [WORDS*SW-1:0] cmp_shift[0:LEVELS];

  always @* begin
    cmp_data[0]  = w1_data_reg;
    cmp_shift[0] = w1_shift_reg;
    for (i = 0; i < WORDS; i = i + 1) begin
      cmp_valid[0][i] = w1_keep_reg[i] && w1_valid_reg;
    end
    for (b = 0; b < LEVELS; b = b + 1) begin
      for (i = 0; i < WORDS; i = i + 1) begin
        if ((i + (1 << b) < WORDS) && cmp_valid[b][(i+(1<<b))%WORDS] &&
            cmp_shift[b][SW*((i+(1<<b))%WORDS)+b]) begin
          cmp_valid[b+1][i] = 1'b1;
          cmp_data[b+1][EW*i+:EW] = cmp_data[b][EW*((i+(1<<b))%WORDS)+:EW];
          cmp_shift[b+1][SW*i+:SW] = cmp_shift[b][SW*((i+(1<<b))%WORDS)+:SW];
        end else begin
          cmp_valid[b+1][i] = cmp_valid[b][i] && !cmp_shift[b][SW*i+b];
          cmp_data[b+1][EW*i+:EW] = cmp_data[b][EW*i+:EW];
          cmp_shift[b+1][SW*i+:SW] = cmp_shift[b][SW*i+:SW];
        end
      end
    end
  end

  // W2 REGISTERS, compacted words
  reg [6:0] w2_n_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      w2_valid <= 1'b0;
      w2_n_reg <= 7'd0;
    end else begin
      w2_valid <= w1_valid_reg && (w1_count != 7'd0) && !link_reset;
      w2_n_reg <= link_reset ? 7'd0 : w1_count;
    end
  end

  always @(posedge clk) begin
    w2_data <= cmp_data[LEVELS];
  end

  // W2 scan flags, formed here so that the merged source starts from a register
  reg [2*WORDS-1:0] flag_next;
  reg [        1:0] flag_tag;

  always @* begin
    for (i = 0; i < WORDS; i = i + 1) begin
      flag_tag = cmp_data[LEVELS][EW*i+32+:2];
      flag_next[2*i] = flag_tag != TAG_PREFIX;
      flag_next[2*i+1] = (flag_tag == TAG_LAST_SHORT) ||
          (flag_tag == TAG_PREFIX && cmp_data[LEVELS][EW*i+`RGL_PFX_MARK] && cmp_data[LEVELS][EW*i+:`RGL_LEN_W] < 8'd7);
    end
  end

  always @(posedge clk) begin
    w2_flag <= flag_next;
  end

  assign w2_count = w2_valid ? w2_n_reg : 7'd0;

endmodule
