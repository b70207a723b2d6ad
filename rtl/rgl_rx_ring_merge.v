// Receive ring merged source: the chunk, then W2, the ring's copy of W1 and the arrival, with the take's counts.

`include "rgl_defs.vh"

module rgl_rx_ring_merge #(
    parameter NSRC  = 64,
    parameter WORDS = 59,  // raw entries of an arrival, a flit or a beat
    parameter PTR_W = 17
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                link_reset,
    // arrival in R5, written to the ring
    input  wire                wr_valid,
    input  wire [WORDS*32-1:0] wr_words,
    input  wire [   WORDS-1:0] wr_skip,
    input  wire [ 2*WORDS-1:0] wr_tag,
    input  wire [   WORDS-1:0] wr_add,
    input  wire [   WORDS-1:0] wr_round,
    // ring state
    input  wire                take,
    input  wire [   PTR_W-1:0] fill,
    input  wire [         6:0] w2_n,
    input  wire [WORDS*34-1:0] w2_data,
    input  wire [      NSRC:0] chunk_hot,      // chunk count, one-hot
    input  wire [    NSRC-1:0] chunk_present,
    input  wire [ NSRC*32-1:0] chunk_words,
    input  wire [  NSRC*2-1:0] chunk_tag,
    input  wire [    NSRC-1:0] chunk_add,
    input  wire [    NSRC-1:0] chunk_round,
    // merged source
    output wire [    NSRC-1:0] m_present,
    output wire [    NSRC-1:0] m_live,
    output wire [ NSRC*32-1:0] m_words,
    output wire [  NSRC*2-1:0] m_tag,
    output wire [    NSRC-1:0] m_add,
    output wire [    NSRC-1:0] m_round,
    // counts of a take and of a cycle without one
    output reg  [      NSRC:0] take_hot,
    output reg  [      NSRC:0] stay_hot,
    output wire [         6:0] take_count,
    output wire [         6:0] stay_count,
    output wire                empty_take,
    output wire                empty_stay,
    output wire [         6:0] carry
);

  localparam EW = 37;  // word, tag, slot, round-up, live
  localparam SW = $clog2(NSRC + WORDS);  // shift amount bits
  localparam LEVELS = $clog2(WORDS + 1);

  localparam TAG_PREFIX = 2'd2;
  localparam TAG_LAST_SHORT = 2'd3;

  integer                   i;
  integer                   b;

  // ARRIVAL KEPT COUNTS, kept entries before each raw entry and the raw length
  reg     [(WORDS+1)*7-1:0] arrival_kept;
  reg     [(WORDS+1)*7-1:0] kept_sum                             [0:LEVELS];
  reg     [      WORDS-1:0] arrival_last;  // the last kept entry
  reg     [            6:0] arrival_len;

  always @* begin
    for (i = 0; i <= WORDS; i = i + 1) begin
      kept_sum[0][7*i+:7] = (i == 0) ? 7'd0 : {6'd0, !wr_skip[(i+WORDS-1)%WORDS]};
    end
    for (b = 0; b < LEVELS; b = b + 1) begin
      for (i = 0; i <= WORDS; i = i + 1) begin
        if (i >= (1 << b)) begin
          kept_sum[b+1][7*i+:7] = kept_sum[b][7*i+:7] + kept_sum[b][7*(i-(1<<b))+:7];
        end else begin
          kept_sum[b+1][7*i+:7] = kept_sum[b][7*i+:7];
        end
      end
    end
    arrival_kept = kept_sum[LEVELS];
    arrival_len  = 7'd0;
    for (i = 0; i < WORDS; i = i + 1) begin
      arrival_last[i] = !wr_skip[i] && ((wr_skip | ({WORDS{1'b1}} >> (WORDS - 1 - i))) == {WORDS{1'b1}});
      if (arrival_last[i]) begin
        arrival_len = arrival_len | (i[6:0] + 7'd1);
      end
    end
  end

  // W1 COPY of the arrival written to the ring, and its entries taken as an arrival
  reg                   w1c_valid_reg;
  reg [   WORDS*EW-1:0] w1c_data_reg;
  reg [(WORDS+1)*7-1:0] w1c_kept_reg;
  reg [            6:0] w1c_len_reg;
  reg [            6:0] carry_reg;
  reg [            6:0] carry_next;
  reg [   WORDS*EW-1:0] arrival_data;

  always @* begin
    for (i = 0; i < WORDS; i = i + 1) begin
      // a skipped entry is zero, so a part's tail never reaches the next part
      arrival_data[EW*i+:EW] = {EW{!wr_skip[i]}} &
          {1'b1, wr_round[i], wr_add[i], wr_tag[2*i+:2], wr_words[32*i+:32]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      w1c_valid_reg <= 1'b0;
      carry_reg <= 7'd0;
    end else if (link_reset) begin
      w1c_valid_reg <= 1'b0;
      carry_reg <= 7'd0;
    end else begin
      w1c_valid_reg <= wr_valid;
      carry_reg <= carry_next;
    end
  end

  always @(posedge clk) begin
    w1c_data_reg <= arrival_data;
    w1c_kept_reg <= arrival_kept;
    w1c_len_reg  <= arrival_len;
  end

  // OFFSETS, nine-bit two's complement, from registers
  reg [6:0] chunk_count;

  always @* begin
    chunk_count = 7'd0;
    for (i = 0; i <= NSRC; i = i + 1) begin
      if (chunk_hot[i]) begin
        chunk_count = chunk_count | i[6:0];
      end
    end
  end

  wire fill_high = |fill[PTR_W-1:7];
  wire [6:0] fill_low = fill[6:0];
  wire [8:0] placed_left = {2'b00, fill_low} - {2'b00, w2_n};  // placed words not taken, wp - rp
  wire placed_some = !placed_left[8] && (placed_left != 9'd0);
  // Every placed word not taken is in the chunk; only then do later places follow.
  wire                complete = !fill_high && (placed_some ? (placed_left == {2'b00, chunk_count}) : (chunk_count == 7'd0));
  wire carry_zero = (carry_reg == 7'd0);
  wire [6:0] w1_len = w1c_valid_reg ? w1c_len_reg : 7'd0;
  // a carry is left only when nothing older is, so fill is then zero
  wire [8:0] offset_w1 = carry_zero ? {2'b00, fill_low} : 9'd0 - {2'b00, carry_reg};
  wire [8:0] offset_arrival = offset_w1 + {2'b00, w1_len};
  wire [8:0] arrival_end = offset_arrival + (wr_valid ? WORDS[8:0] : 9'd0);

  // SHIFTS, amount = NSRC less the part's position
  wire [8:0] shift_w2 = NSRC[8:0] - placed_left;
  wire [8:0] shift_w1 = NSRC[8:0] - offset_w1;
  wire [8:0] shift_arrival = NSRC[8:0] - offset_arrival;
  wire reach_w2 = !shift_w2[8] && (shift_w2 < (NSRC + WORDS));
  wire reach_w1 = !shift_w1[8] && (shift_w1 < (NSRC + WORDS));
  wire                reach_arrival = !shift_arrival[8] && (shift_arrival < (NSRC + WORDS)) && (shift_arrival != 9'd0);

  // W2 words with their scan flags and live bits
  reg [WORDS*EW-1:0] w2_part;
  reg [1:0] w2_tag;

  always @* begin
    for (i = 0; i < WORDS; i = i + 1) begin
      w2_tag = w2_data[34*i+32+:2];
      w2_part[EW*i+:EW] = {EW{i[6:0] < w2_n}} & {
        1'b1,
        (w2_tag == TAG_LAST_SHORT) || (w2_tag == TAG_PREFIX && w2_data[34*i+`RGL_PFX_MARK] &&
                                       w2_data[34*i+:`RGL_LEN_W] < 8'd7),
        w2_tag != TAG_PREFIX,
        w2_data[34*i+:34]
      };
    end
  end

  wire [NSRC*EW-1:0] w2_out;
  wire [NSRC*EW-1:0] w1_out;
  wire [NSRC*EW-1:0] arrival_out;

  rgl_rx_ring_shift #(
      .IN (WORDS),
      .OUT(NSRC),
      .EW (EW),
      .AW (SW)
  ) u_shift_w2 (
      .in_data (w2_part),
      .amount  (shift_w2[SW-1:0]),
      .enable  (complete && reach_w2),
      .out_data(w2_out)
  );

  rgl_rx_ring_shift #(
      .IN (WORDS),
      .OUT(NSRC),
      .EW (EW),
      .AW (SW)
  ) u_shift_w1 (
      .in_data (w1c_data_reg),
      .amount  (shift_w1[SW-1:0]),
      .enable  (complete && reach_w1 && w1c_valid_reg),
      .out_data(w1_out)
  );

  rgl_rx_ring_shift #(
      .IN (WORDS),
      .OUT(NSRC),
      .EW (EW),
      .AW (SW)
  ) u_shift_a (
      .in_data (arrival_data),
      .amount  (shift_arrival[SW-1:0]),
      .enable  (complete && reach_arrival && wr_valid),
      .out_data(arrival_out)
  );

  // MERGE, the parts never overlap
  reg [NSRC*EW-1:0] ext;
  reg [   NSRC-1:0] ext_present;
  reg [   NSRC-1:0] merged_present;
  reg [   NSRC-1:0] merged_live;
  reg [NSRC*32-1:0] merged_words;
  reg [ NSRC*2-1:0] merged_tag;
  reg [   NSRC-1:0] merged_add;
  reg [   NSRC-1:0] merged_round;

  always @* begin
    ext = w2_out | w1_out | arrival_out;
    for (i = 0; i < NSRC; i = i + 1) begin
      ext_present[i] = complete && ({2'b00, i[6:0]} < arrival_end);
      merged_present[i] = chunk_present[i] || ext_present[i];
      merged_live[i] = chunk_present[i] || ext[EW*i+36];
      merged_words[32*i+:32] = ({32{chunk_present[i]}} & chunk_words[32*i+:32]) | ext[EW*i+:32];
      merged_tag[2*i+:2] = ({2{chunk_present[i]}} & chunk_tag[2*i+:2]) | ext[EW*i+32+:2];
      merged_add[i] = (chunk_present[i] && chunk_add[i]) || ext[EW*i+34];
      merged_round[i] = (chunk_present[i] && chunk_round[i]) || ext[EW*i+35];
    end
  end

  assign m_present = merged_present;
  assign m_live    = merged_live;
  assign m_words   = merged_words;
  assign m_tag     = merged_tag;
  assign m_add     = merged_add;
  assign m_round   = merged_round;

  // COUNTS
  reg [6:0] w2_taken;
  reg [6:0] w1_room;
  reg [6:0] w1_cut;
  reg [6:0] w1_taken;
  reg [6:0] w1_carried;
  reg [6:0] arrival_taken;
  reg [8:0] arrival_room;

  always @* begin
    // W2 words in M
    w2_taken = 7'd0;
    if (complete) begin
      w2_taken = ((fill_low > NSRC[6:0]) ? NSRC[6:0] : fill_low) - chunk_count;
    end
    // raw entries of the W1 copy below the cut
    w1_room = (!shift_w1[8] && shift_w1 < 9'd128) ? shift_w1[6:0] : 7'd0;
    w1_cut  = carry_reg;
    if (complete && fill_low < NSRC[6:0]) begin
      w1_cut = (w1_len < w1_room) ? w1_len : w1_room;
    end
    w1_taken   = 7'd0;
    w1_carried = 7'd0;
    for (i = 0; i <= WORDS; i = i + 1) begin
      if (w1c_valid_reg && w1_cut == i[6:0]) begin
        w1_taken = w1c_kept_reg[7*i+:7];
      end
      if (w1c_valid_reg && carry_reg == i[6:0]) begin
        w1_carried = w1c_kept_reg[7*i+:7];
      end
    end
    // raw entries of the arrival in M, counted next cycle
    arrival_room  = shift_arrival;
    arrival_taken = 7'd0;
    if (complete && wr_valid && reach_arrival) begin
      arrival_taken = (arrival_room > WORDS[8:0]) ? WORDS[6:0] : arrival_room[6:0];
    end
    carry_next = take ? arrival_taken : 7'd0;
  end

  assign take_count = chunk_count + w2_taken + w1_taken;
  assign stay_count = w1_carried;
  assign carry      = carry_reg;

  always @* begin
    for (i = 0; i <= NSRC; i = i + 1) begin
      take_hot[i] = (take_count == i[6:0]);
      stay_hot[i] = (stay_count == i[6:0]);
    end
  end

  // EMPTY, nothing left to take after this cycle
  assign empty_take = complete && (fill_low <= NSRC[6:0]) && (offset_arrival <= NSRC[8:0]) &&
      (!wr_valid || (offset_arrival + {2'b00, arrival_len} <= NSRC[8:0]));
  assign empty_stay = !fill_high && (fill_low == 7'd0) && (w1_len <= carry_reg) && (!wr_valid || arrival_len == 7'd0);

endmodule
