// Transmit packer: client beats into the payload shares of new flits.

`include "rgl_defs.vh"

module rgl_tx_packer #(
    parameter LANES = 16
) (
    input wire clk,
    input wire rst_n,

    // CLIENT
    input  wire                               s_tx_valid,
    output wire                               s_tx_ready,
    input  wire [(LANES/2)*`RGL_SEG_BITS-1:0] s_tx_data,
    input  wire [              (LANES/2)-1:0] s_tx_seg_valid,
    input  wire [              (LANES/2)-1:0] s_tx_start,
    input  wire [              (LANES/2)-1:0] s_tx_end,
    input  wire [            (LANES/2)*3-1:0] s_tx_offset,
    input  wire [            (LANES/2)*3-1:0] s_tx_empty,
    input  wire [ (LANES/2)*`RGL_CLASS_W-1:0] s_tx_class,
    input  wire [   (LANES/2)*`RGL_LEN_W-1:0] s_tx_length,

    // FLOW CONTROL AND REPLAY
    input wire [2:0] credit_ready,
    input wire [2:0] credit_pool,
    input wire       link_active,
    input wire       link_reset,
    input wire       row_free,

    // FRAMING, T1
    input wire                    tx_run,
    input wire                    tx_slot_start,
    input wire                    tx_slot_end,
    input wire [             3:0] tx_share,
    input wire [`RGL_WIDTH_W-1:0] tx_width,
    input wire                    slot_new,

    // FLIT OR BEAT, T2
    output wire [(LANES >= 16 ? `RGL_PAY_BITS : `RGL_BEAT_BITS)-1:0] flit_words,
    output wire [                                  `RGL_COUNT_W-1:0] flit_count,
    output wire                                                      share_valid,
    output wire [                                               3:0] share,
    output wire                                                      flit_done,
    output wire [                                   `RGL_BEAT_W-1:0] beat,
    output wire                                                      beat_done,
    output wire                                                      beat_early
);

  localparam SEGMENTS = LANES / 2;
  localparam WORD_W = 32;
  localparam SEG_WORDS = `RGL_SEG_WORDS;
  localparam SLOTS = SEG_WORDS + 1;  // segment words and one prefix
  localparam BEAT_MAX = SEGMENTS * SLOTS;
  localparam PAY = `RGL_PAY_WORDS;
  localparam SHARE_MAX = (4 * LANES < PAY) ? 4 * LANES : PAY;
  // A beat is accepted only while the queue, with a beat in stage 1 counted
  // as full, holds less than THRESHOLD words. THRESHOLD is the smallest value
  // that keeps every share full behind a client that sends beats of at least
  // SHARE_MAX words, and DEPTH is the most that can then be queued.
  localparam integer THRESHOLD = BEAT_MAX + SHARE_MAX;
  localparam DEPTH = THRESHOLD + BEAT_MAX - 1;
  localparam QW = ($clog2(DEPTH + 1) > 7) ? $clog2(DEPTH + 1) : 7;
  localparam OW = $clog2(BEAT_MAX + 1);
  localparam RW = $clog2(SHARE_MAX);
  localparam CW = 4;  // words of one segment, 0 to 9
  localparam WIDTHS = (LANES > 8) ? 4 : $clog2(LANES) + 1;
  localparam BASES = PAY / 4 + 1;  // share bases are multiples of 4 words
  localparam SUM_LEVELS = $clog2(SEGMENTS);
  localparam SPAN_SHIFT = $clog2(4 * LANES);
  localparam integer SPAN_FULL = 4 * LANES;  // share of a full-width beat
  localparam integer LIMIT_STAGED = THRESHOLD - BEAT_MAX;
  // The small build places shares into one 16-word beat of the flit.
  localparam SMALL = (LANES >= 16) ? 0 : 1;
  localparam OUT_WORDS = SMALL ? `RGL_BEAT_WORDS : PAY;
  localparam BEAT_BASES = `RGL_BEAT_WORDS / 4;

  integer                             s;
  integer                             k;
  integer                             j;
  integer                             d;
  integer                             c;
  integer                             p;
  integer                             m;

  // CONTROL STATE
  reg                                 client_open_reg;  // client stream inside a packet
  reg                                 drop_reg;  // dropping the rest of a packet after link reset
  reg                                 below_reg;  // queue below threshold
  reg     [                   QW-1:0] queue_count_reg;
  reg     [                   OW-1:0] stage_count_reg;
  reg                                 closed_reg;  // flit closed after a short share
  reg     [         `RGL_COUNT_W-1:0] count_reg;
  reg                                 share_valid_reg;
  reg     [                      3:0] share_reg;
  reg                                 done_reg;
  reg     [          `RGL_BEAT_W-1:0] beat_reg;
  reg                                 beat_done_reg;
  reg                                 beat_early_reg;  // x1, the beat is protected in T2

  // DATAPATH STATE
  reg     [SEGMENTS*SLOTS*WORD_W-1:0] stage_words_reg;
  reg     [          SEGMENTS*OW-1:0] stage_offset_reg;
  reg     [         DEPTH*WORD_W-1:0] queue_reg;
  reg     [     OUT_WORDS*WORD_W-1:0] flit_reg;

  // T0: ACCEPT
  reg     [                      2:0] starts_class;
  reg                                 starts_reserved;
  wire                                credit_ok;
  wire                                accept;
  wire                                open_now;
  wire                                keep;
  reg                                 open_after;

  always @(*) begin
    starts_class = 3'd0;
    starts_reserved = 1'b0;
    for (s = 0; s < SEGMENTS; s = s + 1) begin
      if (s_tx_seg_valid[s] && s_tx_start[s]) begin
        for (c = 0; c < 3; c = c + 1) begin
          if (s_tx_class[s*`RGL_CLASS_W+:`RGL_CLASS_W] == c[1:0]) starts_class[c] = 1'b1;
        end
        if (s_tx_class[s*`RGL_CLASS_W+:`RGL_CLASS_W] == 2'd3) starts_reserved = 1'b1;
      end
    end
  end

  assign credit_ok = ~starts_reserved & (&(~starts_class | credit_ready));
  assign s_tx_ready = rst_n & (drop_reg | (link_active & row_free & below_reg & credit_ok));
  assign accept = s_tx_valid & s_tx_ready;

  // packet state after the beat
  always @(*) begin
    open_after = client_open_reg;
    for (s = 0; s < SEGMENTS; s = s + 1) begin
      if (s_tx_seg_valid[s]) begin
        if (s_tx_start[s]) begin
          open_after = ~s_tx_end[s] | (s_tx_offset[s*3+:3] != 3'd0);
        end else if (s_tx_end[s]) begin
          open_after = 1'b0;
        end
      end
    end
  end

  assign open_now = accept ? open_after : client_open_reg;
  assign keep = accept & ~drop_reg & ~link_reset;

  // T0: PREFIX INSERTION
  reg  [SEGMENTS*SLOTS*WORD_W-1:0] expand;
  reg  [          SEGMENTS*CW-1:0] seg_words;
  reg  [               WORD_W-1:0] prefix;
  reg  [                      2:0] offset;
  reg  [                   CW-1:0] used;
  reg                              pool;
  wire [                      3:0] pool_table;
  reg  [         `RGL_CLASS_W-1:0] class_code;

  assign pool_table = {1'b0, credit_pool};  // reserved class, never accepted

  always @(*) begin
    expand = {SEGMENTS * SLOTS * WORD_W{1'b0}};
    seg_words = {SEGMENTS * CW{1'b0}};
    for (s = 0; s < SEGMENTS; s = s + 1) begin
      class_code = s_tx_class[s*`RGL_CLASS_W+:`RGL_CLASS_W];
      pool = pool_table[class_code];
      prefix = {WORD_W{1'b0}};
      prefix[`RGL_PFX_MARK] = 1'b1;
      prefix[`RGL_PFX_CLASS] = class_code;
      prefix[`RGL_PFX_POOL] = pool;
      prefix[`RGL_PFX_LEN] = s_tx_length[s*`RGL_LEN_W+:`RGL_LEN_W];
      offset = s_tx_offset[s*3+:3];
      used = SEG_WORDS - {1'b0, s_tx_empty[s*3+:3]} + {3'd0, s_tx_start[s]};
      if (!s_tx_seg_valid[s]) used = {CW{1'b0}};
      seg_words[s*CW+:CW] = used;
      for (k = 0; k < SLOTS; k = k + 1) begin
        if (k < used) begin
          if (s_tx_start[s] && k[3:0] == {1'b0, offset}) begin
            expand[(s*SLOTS+k)*WORD_W+:WORD_W] = prefix;
          end else if (s_tx_start[s] && k[3:0] > {1'b0, offset}) begin
            expand[(s*SLOTS+k)*WORD_W+:WORD_W] = s_tx_data[s*`RGL_SEG_BITS+(k-1)*WORD_W+:WORD_W];
          end else if (k < SEG_WORDS) begin
            expand[(s*SLOTS+k)*WORD_W+:WORD_W] = s_tx_data[s*`RGL_SEG_BITS+k*WORD_W+:WORD_W];
          end
        end
      end
    end
  end

  // T0: SEGMENT OFFSETS, log-depth prefix sum
  reg [SEGMENTS*OW-1:0] sum_level;
  reg [SEGMENTS*OW-1:0] sum_prev;
  reg [SEGMENTS*OW-1:0] seg_offset;
  reg [         OW-1:0] beat_count;

  always @(*) begin
    for (s = 0; s < SEGMENTS; s = s + 1) begin
      sum_level[s*OW+:OW] = {{(OW - CW) {1'b0}}, seg_words[s*CW+:CW]};
    end
    for (d = 0; d < SUM_LEVELS; d = d + 1) begin
      sum_prev = sum_level;
      for (s = 0; s < SEGMENTS; s = s + 1) begin
        if (s >= (1 << d)) begin
          sum_level[s*OW+:OW] = sum_prev[s*OW+:OW] + sum_prev[(s-(1<<d))*OW+:OW];
        end
      end
    end
    seg_offset = {sum_level[0+:(SEGMENTS-1)*OW], {OW{1'b0}}};
    beat_count = sum_level[(SEGMENTS-1)*OW+:OW];
  end

  // STAGE 1
  always @(posedge clk) begin
    stage_words_reg  <= keep ? expand : {SEGMENTS * SLOTS * WORD_W{1'b0}};
    stage_offset_reg <= seg_offset;
  end

  // T1: COMPACTION, segment words to one contiguous stream
  reg [SEGMENTS*BEAT_MAX-1:0] offset_hot;
  reg [  BEAT_MAX*WORD_W-1:0] compact;

  always @(*) begin
    for (s = 0; s < SEGMENTS; s = s + 1) begin
      for (j = 0; j < BEAT_MAX; j = j + 1) begin
        offset_hot[s*BEAT_MAX+j] = (stage_offset_reg[s*OW+:OW] == j[OW-1:0]);
      end
    end
    compact = {BEAT_MAX * WORD_W{1'b0}};
    for (j = 0; j < BEAT_MAX; j = j + 1) begin
      for (s = 0; s < SEGMENTS; s = s + 1) begin
        for (k = 0; k < SLOTS; k = k + 1) begin
          if (k <= j && j - k <= s * SLOTS) begin
            compact[j*WORD_W+:WORD_W] = compact[j*WORD_W+:WORD_W] |
                ({WORD_W{offset_hot[s*BEAT_MAX+j-k]}} &
                 stage_words_reg[(s*SLOTS+k)*WORD_W+:WORD_W]);
          end
        end
      end
    end
  end

  // T1: QUEUE, less the words placed in the last cycle
  // The queue register takes the stream before placement and the placed words are shifted
  // out here a cycle later, so slot_new, which arrives late, never reaches the queue
  // register. One shift leg per share size: the full share and the last share of each width.
  reg  [             WIDTHS-1:0] drop_full_reg;
  reg  [             WIDTHS-1:0] drop_last_reg;
  wire [WIDTHS*DEPTH*WORD_W-1:0] leg_left;
  reg  [       DEPTH*WORD_W-1:0] queue_kept;

  genvar g;
  generate
    for (g = 0; g < WIDTHS; g = g + 1) begin : g_width
      localparam SPAN = (4 * LANES) >> g;
      localparam LAST = PAY - SPAN * ((PAY - 1) / SPAN);
      wire [DEPTH*WORD_W-1:0] full_left;
      wire [DEPTH*WORD_W-1:0] last_left;

      if (SPAN < PAY) begin : g_full
        assign full_left = queue_reg >> (WORD_W * SPAN);
      end else begin : g_single
        assign full_left = {DEPTH * WORD_W{1'b0}};
      end
      assign last_left = queue_reg >> (WORD_W * LAST);
      assign leg_left[g*DEPTH*WORD_W+:DEPTH*WORD_W] =
          ({DEPTH * WORD_W{drop_full_reg[g]}} & full_left) |
          ({DEPTH * WORD_W{drop_last_reg[g]}} & last_left);
    end
  endgenerate

  always @(*) begin
    if (drop_full_reg == {WIDTHS{1'b0}} && drop_last_reg == {WIDTHS{1'b0}}) begin
      queue_kept = queue_reg;
    end else begin
      queue_kept = {DEPTH * WORD_W{1'b0}};
      for (c = 0; c < WIDTHS; c = c + 1) begin
        queue_kept = queue_kept | leg_left[c*DEPTH*WORD_W+:DEPTH*WORD_W];
      end
    end
  end

  // T1: STREAM, queued words then the stage-1 beat
  // Words above the queue count are zero, so the beat is merged by OR.
  wire [DEPTH*WORD_W-1:0] stage_shifted;
  wire [DEPTH*WORD_W-1:0] stream;

  assign stage_shifted = {{(DEPTH - BEAT_MAX) * WORD_W{1'b0}}, compact} << (WORD_W * queue_count_reg);
  assign stream = queue_kept | stage_shifted;

  // read window, a shorter shifter for the share
  localparam WIN_SRC = (BEAT_MAX < SHARE_MAX) ? BEAT_MAX : SHARE_MAX;
  wire [SHARE_MAX*WORD_W-1:0] window_stage;
  wire [SHARE_MAX*WORD_W-1:0] window;
  wire                        queue_long;

  assign queue_long = (queue_count_reg >> RW) != {QW{1'b0}};
  assign window_stage = queue_long ? {SHARE_MAX * WORD_W{1'b0}} :
      ({{(SHARE_MAX - WIN_SRC) * WORD_W{1'b0}}, compact[0+:WIN_SRC*WORD_W]} <<
       (WORD_W * queue_count_reg[RW-1:0]));
  assign window = queue_kept[0+:SHARE_MAX*WORD_W] | window_stage;

  // T1: SHARE GEOMETRY, from registered framing
  wire [      9:0] share_base_full;
  wire [      5:0] share_base;
  wire [      7:0] share_span;  // 4W words
  wire [      5:0] share_size;
  wire             share_last;
  wire             share_none;  // a last beat that carries no payload word
  wire [      6:0] share_end;
  reg  [BASES-1:0] base_hot;

  assign share_base_full = ({6'd0, tx_share} << SPAN_SHIFT) >> tx_width;
  assign share_base = share_base_full[5:0];
  assign share_span = SPAN_FULL[7:0] >> tx_width;
  assign share_last = (share_base_full + {2'd0, share_span}) >= PAY;
  assign share_end = {1'b0, share_base} + {1'b0, share_size};
  assign share_none = share_base_full >= PAY;
  assign share_size = share_none ? 6'd0 : share_last ? PAY - share_base : share_span[5:0];

  always @(*) begin
    for (m = 0; m < BASES; m = m + 1) begin
      base_hot[m] = (share_base[5:2] == m[3:0]) && (share_base[1:0] == 2'd0);
    end
  end

  // T1: BEAT OF THE SHARE
  // On the large build a share is never part of a 64-byte beat.
  wire [`RGL_BEAT_W-1:0] beat_now;
  wire                   beat_last;
  wire [            3:0] share_after = share_base_full[3:0] + share_span[3:0];

  assign beat_now  = SMALL ? share_base_full[5:4] : {`RGL_BEAT_W{1'b0}};
  assign beat_last = SMALL ? share_after[3:0] == 4'd0 : 1'b0;

  // T1: PLACEMENT
  wire          slot_first;
  wire          closed_now;
  wire          place;
  wire [QW-1:0] available;
  wire          short;
  wire [   5:0] placed;
  wire          stream_open;

  assign slot_first = tx_run & tx_slot_start;
  assign closed_now = closed_reg & ~slot_first;
  // Everything below is computed for both outcomes of slot_new, which arrives late from
  // the slot scheduler, and selected by it just ahead of the registers.
  wire          place_if;  // place when the slot is new data
  wire [   5:0] placed_if;
  wire [   5:0] count_end;
  wire [QW-1:0] count_if;
  wire [QW-1:0] count_idle;

  assign place_if = tx_run & ~closed_now & ~link_reset & ~share_none;
  assign place = place_if & slot_new;
  assign available = queue_count_reg + {{(QW - OW) {1'b0}}, stage_count_reg};
  assign short = available < {{(QW - 6) {1'b0}}, share_size};
  assign placed_if = place_if ? (short ? available[5:0] : share_size) : 6'd0;
  assign placed = slot_new ? placed_if : 6'd0;
  assign count_end = share_base + placed_if;
  assign stream_open = client_open_reg & ~drop_reg;
  assign count_if = available - {{(QW - 6) {1'b0}}, placed_if};
  assign count_idle = available;

  reg [OUT_WORDS*WORD_W-1:0] flit_next;
  reg [OUT_WORDS*WORD_W-1:0] flit_if;
  reg [OUT_WORDS*WORD_W-1:0] flit_idle;
  reg [          WORD_W-1:0] share_word;

  generate
    if (!SMALL) begin : g_flit
      always @(*) begin
        for (p = 0; p < PAY; p = p + 1) begin
          share_word = {WORD_W{1'b0}};
          for (m = 0; m < BASES; m = m + 1) begin
            if (4 * m <= p && p - 4 * m < SHARE_MAX) begin
              share_word = share_word | ({WORD_W{base_hot[m]}} & window[(p-4*m)*WORD_W+:WORD_W]);
            end
          end
          if (slot_first || !rst_n) begin
            flit_idle[p*WORD_W+:WORD_W] = {WORD_W{1'b0}};
          end else begin
            flit_idle[p*WORD_W+:WORD_W] = flit_reg[p*WORD_W+:WORD_W];
          end
          if (place_if && p[6:0] >= {1'b0, share_base} && p[6:0] < share_end) begin
            flit_if[p*WORD_W+:WORD_W] = share_word;
          end else begin
            flit_if[p*WORD_W+:WORD_W] = flit_idle[p*WORD_W+:WORD_W];
          end
        end
        flit_next = slot_new ? flit_if : flit_idle;
      end
    end else begin : g_beat
      // BEAT REGISTER
      // The first share of each beat clears the register, so words past the
      // last placed one stay zero in every beat of the flit.
      wire [           3:0] beat_offset = share_base[3:0];
      wire [           4:0] beat_end = {1'b0, beat_offset} + share_size[4:0];
      wire                  beat_first = tx_run & (beat_offset == 4'd0) & ~share_none;
      reg  [BEAT_BASES-1:0] word_base_hot;

      // the flit-wide placement of the large build
      // verilator lint_off UNUSEDSIGNAL
      wire                  unused_flit = ^{share_end, base_hot};
      // verilator lint_on UNUSEDSIGNAL

      always @(*) begin
        for (m = 0; m < BEAT_BASES; m = m + 1) begin
          word_base_hot[m] = beat_offset[3:2] == m[1:0];
        end
        for (p = 0; p < OUT_WORDS; p = p + 1) begin
          share_word = {WORD_W{1'b0}};
          for (m = 0; m < BEAT_BASES; m = m + 1) begin
            if (4 * m <= p) begin
              share_word = share_word | ({WORD_W{word_base_hot[m]}} & window[(p-4*m)*WORD_W+:WORD_W]);
            end
          end
          if (beat_first || !rst_n) begin
            flit_idle[p*WORD_W+:WORD_W] = {WORD_W{1'b0}};
          end else begin
            flit_idle[p*WORD_W+:WORD_W] = flit_reg[p*WORD_W+:WORD_W];
          end
          if (place_if && p[4:0] >= {1'b0, beat_offset} && p[4:0] < beat_end) begin
            flit_if[p*WORD_W+:WORD_W] = share_word;
          end else begin
            flit_if[p*WORD_W+:WORD_W] = flit_idle[p*WORD_W+:WORD_W];
          end
        end
        flit_next = slot_new ? flit_if : flit_idle;
      end
    end
  endgenerate

  always @(posedge clk) begin
    flit_reg <= flit_next;
  end

  // T1: QUEUE UPDATE
  reg  [DEPTH*WORD_W-1:0] queue_next;
  wire [      WIDTHS-1:0] width_hot;
  wire [      WIDTHS-1:0] drop_full_next;
  wire [      WIDTHS-1:0] drop_last_next;

  always @(*) begin
    if (link_reset || !rst_n) begin
      queue_next = {DEPTH * WORD_W{1'b0}};
    end else begin
      queue_next = stream;
    end
  end

  generate
    for (g = 0; g < WIDTHS; g = g + 1) begin : g_drop
      assign width_hot[g] = tx_width == g;
    end
  endgenerate

  assign drop_full_next = {WIDTHS{place & ~share_last}} & width_hot;
  assign drop_last_next = {WIDTHS{place & share_last}} & width_hot;

  always @(posedge clk) begin
    queue_reg <= queue_next;
  end

  // CONTROL REGISTERS
  wire [QW-1:0] queue_count_next;
  wire below_if;
  wire below_idle;

  assign queue_count_next = slot_new ? count_if : count_idle;
  assign below_if = keep ? (count_if < LIMIT_STAGED[QW-1:0]) : (count_if < THRESHOLD[QW-1:0]);
  assign below_idle = keep ? (count_idle < LIMIT_STAGED[QW-1:0]) : (count_idle < THRESHOLD[QW-1:0]);

  always @(posedge clk) begin
    if (!rst_n) begin
      client_open_reg <= 1'b0;
      drop_reg        <= 1'b0;
      below_reg       <= 1'b1;
      queue_count_reg <= {QW{1'b0}};
      stage_count_reg <= {OW{1'b0}};
      closed_reg      <= 1'b0;
      count_reg       <= {`RGL_COUNT_W{1'b0}};
      drop_full_reg   <= {WIDTHS{1'b0}};
      drop_last_reg   <= {WIDTHS{1'b0}};
      share_valid_reg <= 1'b0;
      share_reg       <= 4'd0;
      done_reg        <= 1'b0;
      beat_reg        <= {`RGL_BEAT_W{1'b0}};
      beat_done_reg   <= 1'b0;
      beat_early_reg  <= 1'b0;
    end else begin
      client_open_reg <= open_now;
      drop_reg        <= link_reset ? open_now : (drop_reg & open_now);
      stage_count_reg <= keep ? beat_count : {OW{1'b0}};
      drop_full_reg   <= link_reset ? {WIDTHS{1'b0}} : drop_full_next;
      drop_last_reg   <= link_reset ? {WIDTHS{1'b0}} : drop_last_next;
      share_valid_reg <= tx_run;
      share_reg       <= tx_share;
      done_reg        <= tx_run & tx_slot_end;
      beat_reg        <= beat_now;
      beat_done_reg   <= tx_run & beat_last;
      beat_early_reg  <= SMALL && tx_width == `RGL_WIDTH_QUARTER;

      if (link_reset) begin
        queue_count_reg <= {QW{1'b0}};
        below_reg       <= 1'b1;
      end else begin
        queue_count_reg <= queue_count_next;
        below_reg       <= slot_new ? below_if : below_idle;
      end

      if (link_reset) begin
        closed_reg <= 1'b1;
      end else if (place && short && stream_open) begin
        closed_reg <= 1'b1;
      end else begin
        closed_reg <= closed_now;
      end

      // The running slot keeps its words and count over a link reset, so that a
      // flit already started on phy_tx ends with a CRC over what was sent.
      if (placed != 6'd0) begin
        count_reg <= count_end;
      end else if (slot_first) begin
        count_reg <= {`RGL_COUNT_W{1'b0}};
      end
    end
  end

  // OUTPUTS
  assign flit_words = flit_reg;
  assign flit_count = count_reg;
  assign share_valid = share_valid_reg;
  assign share = share_reg;
  assign flit_done = done_reg;
  assign beat = beat_reg;
  assign beat_done = beat_done_reg;
  assign beat_early = beat_early_reg;

endmodule
