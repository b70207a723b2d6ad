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
    // arrival in R5, written to the ring; offered in M whenever the ring is the source
    input  wire                wr_valid,
    input  wire                wr_offer,
    input  wire [WORDS*32-1:0] wr_words,
    input  wire [   WORDS-1:0] wr_skip,
    input  wire [ 2*WORDS-1:0] wr_tag,
    input  wire [   WORDS-1:0] wr_add,
    input  wire [   WORDS-1:0] wr_round,
    // ring state
    input  wire                take,
    input  wire [   PTR_W-1:0] fill,
    input  wire [         6:0] w1_n,
    input  wire [WORDS*34-1:0] w2_data,
    input  wire [ WORDS*2-1:0] w2_flag,             // takes a slot, rounds up
    input  wire [      NSRC:0] chunk_hot,           // chunk count, one-hot
    input  wire [    NSRC-1:0] chunk_present,
    input  wire [ NSRC*32-1:0] chunk_words,
    input  wire [  NSRC*2-1:0] chunk_tag,
    input  wire [    NSRC-1:0] chunk_add,
    input  wire [    NSRC-1:0] chunk_round,
    // merged-source fields of the next cycle, picked by the count
    input  wire                complete_next,
    input  wire [         8:0] shift_w2_next,
    input  wire [         8:0] shift_w1_next,
    input  wire [         8:0] shift_arrival_next,
    input  wire [         2:0] reach_next,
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
    output wire [         8:0] base_w2,             // amounts of the next cycle for a count of 0
    output wire [         8:0] base_w1,
    output wire [         8:0] base_arrival,
    // registered fields, with L1 for the bound checker
    output wire [         6:0] carry,
    output wire                complete,
    output wire [         8:0] shift_w2,
    output wire [         8:0] shift_w1,
    output wire [         8:0] shift_arrival,
    output wire                w1_valid,
    output wire [         6:0] w1_length,
    output wire [   WORDS-1:0] w2_keep,
    output wire [         2:0] enable
);

  localparam EW = 37;  // word, tag, slot, round-up, live
  localparam DW = EW - 2;  // word, tag, live
  localparam SW = $clog2(NSRC + WORDS);  // shift amount bits
  localparam LEVELS = $clog2(WORDS + 1);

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

  // OFFSETS, nine-bit two's complement, registered a cycle ahead
  // The amounts (NSRC less the position of each later part) and the chunk's
  // complete flag are picked by the count's column in rgl_rx_ring_take, so
  // the shifters and the scan start from registers.
  reg       complete_reg;
  reg [8:0] shift_w2_reg;
  reg [8:0] shift_w1_reg;
  reg [8:0] shift_arrival_reg;
  reg [6:0] chunk_count;

  always @* begin
    chunk_count = 7'd0;
    for (i = 0; i <= NSRC; i = i + 1) begin
      if (chunk_hot[i]) begin
        chunk_count = chunk_count | i[6:0];
      end
    end
  end

  // the low fill bits are exact whenever the chunk is complete
  wire            fill_high = |fill[PTR_W-1:7];
  wire [     6:0] fill_low = fill[6:0];
  wire [     6:0] w1_len = w1c_valid_reg ? w1c_len_reg : 7'd0;
  wire [     6:0] wr_len = wr_valid ? arrival_len : 7'd0;
  wire            carry_zero = (carry_reg == 7'd0);
  wire [     8:0] offset_arrival = NSRC[8:0] - shift_arrival_reg;
  // Each part's shifter is enabled by a register (a complete chunk, an amount
  // that lands an entry in M and, for the W1 copy, a write), because the
  // enable drives every bit of the part.
  reg  [     2:0] enable_reg;
  wire            reach_arrival = enable_reg[2];

  // the arrival's entries in M end at NSRC - shift + WORDS, before NSRC - shift without it
  reg  [NSRC-1:0] below_arrival;
  reg  [NSRC-1:0] below_end;

  always @* begin
    for (i = 0; i < NSRC; i = i + 1) begin
      below_arrival[i] = shift_arrival[8] || (shift_arrival + i[8:0] < NSRC[8:0]);
      below_end[i] = shift_arrival[8] || (shift_arrival + i[8:0] < NSRC[8:0] + WORDS[8:0]);
    end
  end

  // W2 words with their scan flags and live bits
  // The W2 count is known as the W1 count a cycle earlier, so the mask of
  // W2's words is a register and does not wait for the count at the shifter.
  reg [   WORDS-1:0] w2_keep_reg;
  reg [WORDS*EW-1:0] w2_part;

  always @(posedge clk) begin
    if (!rst_n) begin
      w2_keep_reg <= {WORDS{1'b0}};
    end else begin
      for (i = 0; i < WORDS; i = i + 1) begin
        w2_keep_reg[i] <= !link_reset && (i[6:0] < w1_n);
      end
    end
  end

  always @* begin
    for (i = 0; i < WORDS; i = i + 1) begin
      w2_part[EW*i+:EW] = {EW{w2_keep_reg[i]}} & {1'b1, w2_flag[2*i+1], w2_flag[2*i], w2_data[34*i+:34]};
    end
  end

  // The slot and round-up flags start the formatter's scan, so each part's
  // flags have a shifter of their own, driven by copies of its amount and
  // enable, and the select trees of the words do not delay them.
  reg [WORDS*DW-1:0] w2_data_part;
  reg [WORDS*DW-1:0] w1_data_part;
  reg [WORDS*DW-1:0] arrival_data_part;
  reg [ WORDS*2-1:0] w2_flag_part;
  reg [ WORDS*2-1:0] w1_flag_part;
  reg [ WORDS*2-1:0] arrival_flag_part;

  always @* begin
    for (i = 0; i < WORDS; i = i + 1) begin
      w2_data_part[DW*i+:DW] = {w2_part[EW*i+36], w2_part[EW*i+:34]};
      w1_data_part[DW*i+:DW] = {w1c_data_reg[EW*i+36], w1c_data_reg[EW*i+:34]};
      arrival_data_part[DW*i+:DW] = {arrival_data[EW*i+36], arrival_data[EW*i+:34]};
      w2_flag_part[2*i+:2] = w2_part[EW*i+34+:2];
      w1_flag_part[2*i+:2] = w1c_data_reg[EW*i+34+:2];
      arrival_flag_part[2*i+:2] = arrival_data[EW*i+34+:2];
    end
  end

  wire [NSRC*DW-1:0] w2_out;
  wire [NSRC*DW-1:0] w1_out;
  wire [NSRC*DW-1:0] arrival_out;
  wire [ NSRC*2-1:0] w2_flag_out;
  wire [ NSRC*2-1:0] w1_flag_out;
  wire [ NSRC*2-1:0] arrival_flag_out;

  // copies of shift_*_reg and enable_reg for the flag shifters
  (* keep *)reg  [     SW-1:0] flag_shift_w2_reg;
  (* keep *)reg  [     SW-1:0] flag_shift_w1_reg;
  (* keep *)reg  [     SW-1:0] flag_shift_arrival_reg;
  (* keep *)reg  [        2:0] flag_enable_reg;

  rgl_rx_ring_shift #(
      .IN (WORDS),
      .OUT(NSRC),
      .EW (DW),
      .AW (SW)
  ) u_shift_w2 (
      .in_data (w2_data_part),
      .amount  (shift_w2[SW-1:0]),
      .enable  (enable_reg[0]),
      .out_data(w2_out)
  );

  rgl_rx_ring_shift #(
      .IN (WORDS),
      .OUT(NSRC),
      .EW (DW),
      .AW (SW)
  ) u_shift_w1 (
      .in_data (w1_data_part),
      .amount  (shift_w1[SW-1:0]),
      .enable  (enable_reg[1]),
      .out_data(w1_out)
  );

  rgl_rx_ring_shift #(
      .IN (WORDS),
      .OUT(NSRC),
      .EW (DW),
      .AW (SW)
  ) u_shift_a (
      .in_data (arrival_data_part),
      .amount  (shift_arrival[SW-1:0]),
      .enable  (enable_reg[2] && wr_offer),
      .out_data(arrival_out)
  );

  rgl_rx_ring_shift #(
      .IN (WORDS),
      .OUT(NSRC),
      .EW (2),
      .AW (SW)
  ) u_flag_w2 (
      .in_data (w2_flag_part),
      .amount  (flag_shift_w2_reg),
      .enable  (flag_enable_reg[0]),
      .out_data(w2_flag_out)
  );

  rgl_rx_ring_shift #(
      .IN (WORDS),
      .OUT(NSRC),
      .EW (2),
      .AW (SW)
  ) u_flag_w1 (
      .in_data (w1_flag_part),
      .amount  (flag_shift_w1_reg),
      .enable  (flag_enable_reg[1]),
      .out_data(w1_flag_out)
  );

  rgl_rx_ring_shift #(
      .IN (WORDS),
      .OUT(NSRC),
      .EW (2),
      .AW (SW)
  ) u_flag_a (
      .in_data (arrival_flag_part),
      .amount  (flag_shift_arrival_reg),
      .enable  (flag_enable_reg[2] && wr_offer),
      .out_data(arrival_flag_out)
  );

  // MERGE, the parts never overlap
  reg [NSRC*DW-1:0] ext;
  reg [ NSRC*2-1:0] ext_flag;
  reg [   NSRC-1:0] ext_present;
  reg [   NSRC-1:0] merged_present;
  reg [   NSRC-1:0] merged_live;
  reg [NSRC*32-1:0] merged_words;
  reg [ NSRC*2-1:0] merged_tag;
  reg [   NSRC-1:0] merged_add;
  reg [   NSRC-1:0] merged_round;

  always @* begin
    ext = w2_out | w1_out | arrival_out;
    ext_flag = w2_flag_out | w1_flag_out | arrival_flag_out;
    for (i = 0; i < NSRC; i = i + 1) begin
      ext_present[i] = complete_reg && (below_arrival[i] || (wr_offer && below_end[i]));
      merged_present[i] = chunk_present[i] || ext_present[i];
      merged_live[i] = chunk_present[i] || ext[DW*i+34];
      merged_words[32*i+:32] = ({32{chunk_present[i]}} & chunk_words[32*i+:32]) | ext[DW*i+:32];
      merged_tag[2*i+:2] = ({2{chunk_present[i]}} & chunk_tag[2*i+:2]) | ext[DW*i+32+:2];
      merged_add[i] = (chunk_present[i] && chunk_add[i]) || ext_flag[2*i];
      merged_round[i] = (chunk_present[i] && chunk_round[i]) || ext_flag[2*i+1];
    end
  end

  assign m_present = merged_present;
  assign m_live    = merged_live;
  assign m_words   = merged_words;
  assign m_tag     = merged_tag;
  assign m_add     = merged_add;
  assign m_round   = merged_round;

  // COUNTS
  reg [6:0] w1_room;
  reg [6:0] w1_taken;
  reg [6:0] w1_carried;
  reg [6:0] arrival_taken;
  reg [8:0] arrival_room;

  always @* begin
    // Kept words of the W1 copy below the cut at NSRC. The prefix count does
    // not grow past the raw length, so the cut needs no compare with it.
    w1_room = (!shift_w1[8] && shift_w1 < 9'd128) ? shift_w1[6:0] : 7'd0;
    w1_taken = 7'd0;
    w1_carried = 7'd0;
    for (i = 0; i <= WORDS; i = i + 1) begin
      if (complete_reg && w1c_valid_reg && (w1_room == i[6:0] || (i == WORDS && w1_room > WORDS[6:0]))) begin
        w1_taken = w1c_kept_reg[7*i+:7];
      end
      if (w1c_valid_reg && carry_reg == i[6:0]) begin
        w1_carried = w1c_kept_reg[7*i+:7];
      end
    end
    // raw entries of the arrival in M, counted next cycle
    arrival_room  = shift_arrival;
    arrival_taken = 7'd0;
    // a take is never made while the link is down, so the offer is the write then
    if (wr_offer && reach_arrival) begin
      arrival_taken = (arrival_room > WORDS[8:0]) ? WORDS[6:0] : arrival_room[6:0];
    end
    carry_next = take ? arrival_taken : 7'd0;
  end

  // A complete chunk and the W2 words in M make min(NSRC, fill) together,
  // so the chunk count does not pass through an adder and back out.
  wire [6:0] placed_taken = !complete_reg ? chunk_count : (fill_low > NSRC[6:0]) ? NSRC[6:0] : fill_low;

  assign take_count = placed_taken + w1_taken;
  assign stay_count = w1_carried;
  // With no carry the W1 copy starts at fill, so NSRC - fill is the W1 amount
  // already registered, and with a carry fill is zero. The words that reach
  // W2 and the arrival written start that much later in the next cycle.
  wire [7:0] entering = {1'b0, w1_n} + {1'b0, wr_len};

  assign base_w2      = carry_zero ? shift_w1_reg : NSRC[8:0];
  assign base_w1      = base_w2 - {2'b00, w1_n};
  assign base_arrival = base_w2 - {1'b0, entering};

  // NEXT AMOUNTS, the column's pick unless the take reaches into the arrival
  // Such a take leaves nothing older, so the W1 copy (this arrival) then
  // starts at -t1 whatever the column.
  // formed from the arrival's count alone, so the take only picks them
  wire [8:0] carry_shift_w1 = NSRC[8:0] + {2'b00, arrival_taken};
  wire [8:0] carry_shift_arrival = carry_shift_w1 - {2'b00, wr_len};
  wire carry_reach_w1 = arrival_taken < WORDS[6:0];
  wire carry_start = take && (arrival_taken != 7'd0);
  wire carry_reach_arrival = !carry_shift_arrival[8] && (carry_shift_arrival < (NSRC + WORDS)) &&
      (carry_shift_arrival != 9'd0);

  always @(posedge clk) begin
    if (!rst_n) begin
      complete_reg <= 1'b1;
      shift_w2_reg <= NSRC[8:0];
      shift_w1_reg <= NSRC[8:0];
      shift_arrival_reg <= NSRC[8:0];
      enable_reg <= 3'b101;
      flag_shift_w2_reg <= NSRC[SW-1:0];
      flag_shift_w1_reg <= NSRC[SW-1:0];
      flag_shift_arrival_reg <= NSRC[SW-1:0];
      flag_enable_reg <= 3'b101;
    end else if (link_reset) begin
      complete_reg <= 1'b1;
      shift_w2_reg <= NSRC[8:0];
      shift_w1_reg <= NSRC[8:0];
      shift_arrival_reg <= NSRC[8:0];
      enable_reg <= 3'b101;
      flag_shift_w2_reg <= NSRC[SW-1:0];
      flag_shift_w1_reg <= NSRC[SW-1:0];
      flag_shift_arrival_reg <= NSRC[SW-1:0];
      flag_enable_reg <= 3'b101;
    end else begin
      complete_reg <= complete_next;
      shift_w2_reg <= shift_w2_next;
      enable_reg[0] <= complete_next && reach_next[0];
      flag_shift_w2_reg <= shift_w2_next[SW-1:0];
      flag_enable_reg[0] <= complete_next && reach_next[0];
      if (carry_start) begin
        shift_w1_reg <= carry_shift_w1;
        shift_arrival_reg <= carry_shift_arrival;
        enable_reg[1] <= carry_reach_w1;
        enable_reg[2] <= carry_reach_arrival;
        flag_shift_w1_reg <= carry_shift_w1[SW-1:0];
        flag_shift_arrival_reg <= carry_shift_arrival[SW-1:0];
        flag_enable_reg[1] <= carry_reach_w1;
        flag_enable_reg[2] <= carry_reach_arrival;
      end else begin
        shift_w1_reg <= shift_w1_next;
        shift_arrival_reg <= shift_arrival_next;
        enable_reg[1] <= complete_next && reach_next[1] && wr_valid;
        enable_reg[2] <= complete_next && reach_next[2];
        flag_shift_w1_reg <= shift_w1_next[SW-1:0];
        flag_shift_arrival_reg <= shift_arrival_next[SW-1:0];
        flag_enable_reg[1] <= complete_next && reach_next[1] && wr_valid;
        flag_enable_reg[2] <= complete_next && reach_next[2];
      end
    end
  end

  assign carry         = carry_reg;
  assign complete      = complete_reg;
  assign shift_w2      = shift_w2_reg;
  assign shift_w1      = shift_w1_reg;
  assign shift_arrival = shift_arrival_reg;
  assign w1_valid      = w1c_valid_reg;
  assign w1_length     = w1_len;
  assign w2_keep       = w2_keep_reg;
  assign enable        = enable_reg;

  always @* begin
    for (i = 0; i <= NSRC; i = i + 1) begin
      take_hot[i] = (take_count == i[6:0]);
      stay_hot[i] = (stay_count == i[6:0]);
    end
  end

  // EMPTY, nothing left to take after this cycle
  assign empty_take = complete_reg && (fill_low <= NSRC[6:0]) && (offset_arrival <= NSRC[8:0]) &&
      (!wr_valid || (offset_arrival + {2'b00, arrival_len} <= NSRC[8:0]));
  assign empty_stay = !fill_high && (fill_low == 7'd0) && (w1_len <= carry_reg) && (!wr_valid || arrival_len == 7'd0);

endmodule
