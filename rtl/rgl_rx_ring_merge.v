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
  reg     [(WORDS+1)*7-1:0] a_kept;
  reg     [(WORDS+1)*7-1:0] kept_sum                       [0:LEVELS];
  reg     [      WORDS-1:0] a_last;  // the last kept entry
  reg     [            6:0] a_len;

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
    a_kept = kept_sum[LEVELS];
    a_len  = 7'd0;
    for (i = 0; i < WORDS; i = i + 1) begin
      a_last[i] = !wr_skip[i] && ((wr_skip | ({WORDS{1'b1}} >> (WORDS - 1 - i))) == {WORDS{1'b1}});
      if (a_last[i]) begin
        a_len = a_len | (i[6:0] + 7'd1);
      end
    end
  end

  // W1 COPY of the arrival written to the ring, and its entries taken as an arrival
  reg                   w1c_valid_reg;
  reg [   WORDS*EW-1:0] w1c_data_reg;
  reg [(WORDS+1)*7-1:0] w1c_kept_reg;
  reg [            6:0] w1c_len_reg;
  reg [            6:0] t1_reg;
  reg [            6:0] t1_next;
  reg [   WORDS*EW-1:0] a_data;

  always @* begin
    for (i = 0; i < WORDS; i = i + 1) begin
      // a skipped entry is zero, so a part's tail never reaches the next part
      a_data[EW*i+:EW] = {EW{!wr_skip[i]}} &
          {1'b1, wr_round[i], wr_add[i], wr_tag[2*i+:2], wr_words[32*i+:32]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      w1c_valid_reg <= 1'b0;
      t1_reg <= 7'd0;
    end else if (link_reset) begin
      w1c_valid_reg <= 1'b0;
      t1_reg <= 7'd0;
    end else begin
      w1c_valid_reg <= wr_valid;
      t1_reg <= t1_next;
    end
  end

  always @(posedge clk) begin
    w1c_data_reg <= a_data;
    w1c_kept_reg <= a_kept;
    w1c_len_reg  <= a_len;
  end

  // OFFSETS, nine-bit two's complement, from registers
  reg [6:0] c_bin;

  always @* begin
    c_bin = 7'd0;
    for (i = 0; i <= NSRC; i = i + 1) begin
      if (chunk_hot[i]) begin
        c_bin = c_bin | i[6:0];
      end
    end
  end

  wire                fill_big = |fill[PTR_W-1:7];
  wire [         6:0] f7 = fill[6:0];
  wire [         8:0] s9 = {2'b00, f7} - {2'b00, w2_n};  // placed words not taken, wp - rp
  wire                s_pos = !s9[8] && (s9 != 9'd0);
  // Every placed word not taken is in the chunk; only then do later places follow.
  wire                complete = !fill_big && (s_pos ? (s9 == {2'b00, c_bin}) : (c_bin == 7'd0));
  wire                t1_zero = (t1_reg == 7'd0);
  wire [         6:0] len1 = w1c_valid_reg ? w1c_len_reg : 7'd0;
  // t1 is not zero only when nothing older is left, so fill is then zero
  wire [         8:0] o1 = t1_zero ? {2'b00, f7} : 9'd0 - {2'b00, t1_reg};
  wire [         8:0] oa = o1 + {2'b00, len1};
  wire [         8:0] a_end = oa + (wr_valid ? WORDS[8:0] : 9'd0);

  // SHIFTS, amount = NSRC less the part's position
  wire [         8:0] amt2 = NSRC[8:0] - s9;
  wire [         8:0] amt1 = NSRC[8:0] - o1;
  wire [         8:0] amta = NSRC[8:0] - oa;
  wire                in2 = !amt2[8] && (amt2 < (NSRC + WORDS));
  wire                in1 = !amt1[8] && (amt1 < (NSRC + WORDS));
  wire                ina = !amta[8] && (amta < (NSRC + WORDS)) && (amta != 9'd0);

  // W2 words with their scan flags and live bits
  reg  [WORDS*EW-1:0] w2_part;
  reg  [         1:0] w2_tag;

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
  wire [NSRC*EW-1:0] a_out;

  rgl_rx_ring_shift #(
      .IN (WORDS),
      .OUT(NSRC),
      .EW (EW),
      .AW (SW)
  ) u_shift_w2 (
      .in_data (w2_part),
      .amount  (amt2[SW-1:0]),
      .enable  (complete && in2),
      .out_data(w2_out)
  );

  rgl_rx_ring_shift #(
      .IN (WORDS),
      .OUT(NSRC),
      .EW (EW),
      .AW (SW)
  ) u_shift_w1 (
      .in_data (w1c_data_reg),
      .amount  (amt1[SW-1:0]),
      .enable  (complete && in1 && w1c_valid_reg),
      .out_data(w1_out)
  );

  rgl_rx_ring_shift #(
      .IN (WORDS),
      .OUT(NSRC),
      .EW (EW),
      .AW (SW)
  ) u_shift_a (
      .in_data (a_data),
      .amount  (amta[SW-1:0]),
      .enable  (complete && ina && wr_valid),
      .out_data(a_out)
  );

  // MERGE, the parts never overlap
  reg [NSRC*EW-1:0] ext;
  reg [   NSRC-1:0] ext_present;
  reg [   NSRC-1:0] mp;
  reg [   NSRC-1:0] ml;
  reg [NSRC*32-1:0] mw;
  reg [ NSRC*2-1:0] mt;
  reg [   NSRC-1:0] ma;
  reg [   NSRC-1:0] mr;

  always @* begin
    ext = w2_out | w1_out | a_out;
    for (i = 0; i < NSRC; i = i + 1) begin
      ext_present[i] = complete && ({2'b00, i[6:0]} < a_end);
      mp[i] = chunk_present[i] || ext_present[i];
      ml[i] = chunk_present[i] || ext[EW*i+36];
      mw[32*i+:32] = ({32{chunk_present[i]}} & chunk_words[32*i+:32]) | ext[EW*i+:32];
      mt[2*i+:2] = ({2{chunk_present[i]}} & chunk_tag[2*i+:2]) | ext[EW*i+32+:2];
      ma[i] = (chunk_present[i] && chunk_add[i]) || ext[EW*i+34];
      mr[i] = (chunk_present[i] && chunk_round[i]) || ext[EW*i+35];
    end
  end

  assign m_present = mp;
  assign m_live    = ml;
  assign m_words   = mw;
  assign m_tag     = mt;
  assign m_add     = ma;
  assign m_round   = mr;

  // COUNTS
  reg [6:0] k2;
  reg [6:0] room1;
  reg [6:0] cut1;
  reg [6:0] k1;
  reg [6:0] kstay;
  reg [6:0] ta;
  reg [8:0] room_a;

  always @* begin
    // W2 words in M
    k2 = 7'd0;
    if (complete) begin
      k2 = ((f7 > NSRC[6:0]) ? NSRC[6:0] : f7) - c_bin;
    end
    // raw entries of the W1 copy below the cut
    room1 = (!amt1[8] && amt1 < 9'd128) ? amt1[6:0] : 7'd0;
    cut1  = t1_reg;
    if (complete && f7 < NSRC[6:0]) begin
      cut1 = (len1 < room1) ? len1 : room1;
    end
    k1 = 7'd0;
    kstay = 7'd0;
    for (i = 0; i <= WORDS; i = i + 1) begin
      if (w1c_valid_reg && cut1 == i[6:0]) begin
        k1 = w1c_kept_reg[7*i+:7];
      end
      if (w1c_valid_reg && t1_reg == i[6:0]) begin
        kstay = w1c_kept_reg[7*i+:7];
      end
    end
    // raw entries of the arrival in M, counted next cycle
    room_a = amta;
    ta = 7'd0;
    if (complete && wr_valid && ina) begin
      ta = (room_a > WORDS[8:0]) ? WORDS[6:0] : room_a[6:0];
    end
    t1_next = take ? ta : 7'd0;
  end

  assign take_count = c_bin + k2 + k1;
  assign stay_count = kstay;
  assign carry      = t1_reg;

  always @* begin
    for (i = 0; i <= NSRC; i = i + 1) begin
      take_hot[i] = (take_count == i[6:0]);
      stay_hot[i] = (stay_count == i[6:0]);
    end
  end

  // EMPTY, nothing left to take after this cycle
  assign empty_take = complete && (f7 <= NSRC[6:0]) && (oa <= NSRC[8:0]) &&
      (!wr_valid || (oa + {2'b00, a_len} <= NSRC[8:0]));
  assign empty_stay = !fill_big && (f7 == 7'd0) && (len1 <= t1_reg) && (!wr_valid || a_len == 7'd0);

endmodule
