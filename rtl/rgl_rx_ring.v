// Receive ring: compaction, staging lines, two line-parity banks, read window and merged source.

`include "rgl_defs.vh"

module rgl_rx_ring #(
    parameter LANES = 16,
    parameter NSRC  = 72,
    parameter WORDS = 59   // words of a write, a flit or a beat
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                link_reset,
    // R5 flit or beat that found earlier words stored
    input  wire                wr_valid,
    input  wire                wr_offer,       // in R5, written or not
    input  wire [WORDS*32-1:0] wr_words,
    input  wire [   WORDS-1:0] wr_skip,
    input  wire [ 2*WORDS-1:0] wr_tag,
    input  wire [   WORDS-1:0] wr_add,
    input  wire [   WORDS-1:0] wr_round,
    // formatter source
    output wire                empty,
    output wire [    NSRC-1:0] src_present,    // entry of the merged source
    output wire [    NSRC-1:0] src_live,       // and it holds a word
    output wire [ NSRC*32-1:0] src_words,
    output wire [  NSRC*2-1:0] src_tag,
    output wire [    NSRC-1:0] src_add,        // takes a client slot if present
    output wire [    NSRC-1:0] src_round,      // rounds up to a segment
    input  wire                take,           // the whole merged source
    // checker view
    output wire [        17:0] level,
    output wire                stage_conflict
);

  localparam CHUNK = (LANES / 2) * `RGL_SEG_WORDS;  // one beat's slots
  localparam RING_WORDS = (LANES >= 16) ? `RGL_L_RING_WORDS : `RGL_S_RING_WORDS;
  localparam LINE_WORDS = 64;
  localparam LINES = RING_WORDS / LINE_WORDS;
  localparam BANK_DEPTH = LINES / 2;
  localparam AW = $clog2(BANK_DEPTH);
  localparam PTR_W = $clog2(RING_WORDS) + 2;  // spare bits for wrap compares
  localparam LN_W = PTR_W - 6;
  localparam EW = 34;  // tag and data
  localparam LINE_W = LINE_WORDS * EW;

  localparam TAG_PREFIX = 2'd2;
  localparam TAG_LAST_SHORT = 2'd3;

  integer                b;

  // W0 TO W2 COMPACTION
  // the ring keeps its own copy of W1 (rgl_rx_ring_merge)
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   w1_valid_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [         6:0] w1_n;
  wire                   w2_valid_reg;
  wire    [         6:0] w2_n;
  wire    [WORDS*EW-1:0] w2_data_reg;
  wire    [ 2*WORDS-1:0] w2_flag_reg;

  generate
    if (WORDS == `RGL_PAY_WORDS) begin : g_flit
      rgl_rx_compact u_compact (
          .clk       (clk),
          .rst_n     (rst_n),
          .link_reset(link_reset),
          .wr_valid  (wr_valid),
          .wr_words  (wr_words),
          .wr_skip   (wr_skip),
          .wr_tag    (wr_tag),
          .w1_valid  (w1_valid_reg),
          .w1_count  (w1_n),
          .w2_valid  (w2_valid_reg),
          .w2_count  (w2_n),
          .w2_data   (w2_data_reg),
          .w2_flag   (w2_flag_reg)
      );
    end else begin : g_beat
      rgl_rx_beat_compact u_compact (
          .clk       (clk),
          .rst_n     (rst_n),
          .link_reset(link_reset),
          .wr_valid  (wr_valid),
          .wr_words  (wr_words),
          .wr_skip   (wr_skip),
          .wr_tag    (wr_tag),
          .w1_valid  (w1_valid_reg),
          .w1_count  (w1_n),
          .w2_valid  (w2_valid_reg),
          .w2_count  (w2_n),
          .w2_data   (w2_data_reg),
          .w2_flag   (w2_flag_reg)
      );
    end
  endgenerate

  // POINTERS
  reg  [ PTR_W-1:0] wp_reg;
  reg  [ PTR_W-1:0] rp_reg;
  reg  [  LN_W-1:0] cl_reg;  // lines below are in the banks
  wire [  LN_W-1:0] wp_line = wp_reg[PTR_W-1:6];
  wire [       5:0] wp_off = wp_reg[5:0];
  wire [  LN_W-1:0] rp_line = rp_reg[PTR_W-1:6];
  wire [       5:0] rp_off = rp_reg[5:0];

  // EMPTY, registered from the next pointers so the formatter's source select starts early
  reg               empty_reg;
  // words stored, kept as a register so no pointer subtract sits before the take
  reg  [ PTR_W-1:0] fill_reg;  // wp + W2 words - rp, so the take needs no add before it
  wire [ PTR_W-1:0] fill_next = fill_reg;
  wire              fill_high = fill_next[PTR_W-1:9] != {(PTR_W - 9) {1'b0}};
  wire [PTR_W-10:0] fill_high_less = fill_next[PTR_W-1:9] - 1'b1;
  wire [PTR_W-10:0] fill_high_more = fill_next[PTR_W-1:9] + 1'b1;

  // placed words not taken; W2 words taken early make the difference negative
  wire [ PTR_W-1:0] placed_left = fill_reg - {{(PTR_W - 7) {1'b0}}, w2_n};
  assign level = (fill_reg < {{(PTR_W - 7) {1'b0}}, w2_n}) ? 18'd0 :
      {{(18 - PTR_W) {1'b0}}, placed_left};

  // next state for the count of words taken, one-hot
  reg     [      4:0] cand_ok;  // lines rp_line to rp_line + 4 can enter the window
  // a count of one beat at most moves the window one line, so the high bit is never set
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [      1:0] advance;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [      5:0] off_next;
  wire    [ NSRC-1:0] present_next;
  wire    [      8:0] fill_low_next;
  wire                fill_less;
  wire                fill_more;
  integer             c;
  reg     [   NSRC:0] chunk_hot;
  wire    [   NSRC:0] take_hot;
  wire    [   NSRC:0] stay_hot;
  wire    [   NSRC:0] count_hot = take ? take_hot : stay_hot;
  // read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [      6:0] take_count;
  wire    [      6:0] stay_count;
  wire    [      6:0] carry;
  wire                complete;
  wire    [      8:0] shift_w2;
  wire    [      8:0] shift_w1;
  wire    [      8:0] shift_arrival;
  wire                w1_copy_valid;
  wire    [      6:0] w1_length;
  wire    [WORDS-1:0] w2_keep;
  wire    [      2:0] enable;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                empty_take;
  wire                empty_stay;
  wire    [      8:0] base_w2;
  wire    [      8:0] base_w1;
  wire    [      8:0] base_arrival;
  wire                complete_next;
  wire    [      8:0] shift_w2_next;
  wire    [      8:0] shift_w1_next;
  wire    [      8:0] shift_arrival_next;
  wire    [      2:0] reach_next;
  // the chunk is a run from entry 0, so its count is where the run ends
  reg     [ NSRC-1:0] present_reg;

  always @* begin
    for (c = 0; c <= NSRC; c = c + 1) begin
      chunk_hot[c] = (c == 0 || present_reg[(c+NSRC-1)%NSRC]) && (c == NSRC || !present_reg[c%NSRC]);
    end
  end

  rgl_rx_ring_take #(
      .NSRC (NSRC),
      .CHUNK(CHUNK),
      .WORDS(WORDS)
  ) u_take (
      .rp_off            (rp_off),
      .fill_low          (fill_next[8:0]),
      .fill_high         (fill_high),
      .w1_n              (w1_n),
      .base_w2           (base_w2),
      .base_w1           (base_w1),
      .base_arrival      (base_arrival),
      .cand_ok           (cand_ok[3:0]),
      .count_hot         (count_hot),
      .advance           (advance),
      .off_next          (off_next),
      .fill_low_next     (fill_low_next),
      .fill_less         (fill_less),
      .fill_more         (fill_more),
      .present_next      (present_next),
      .complete_next     (complete_next),
      .shift_w2_next     (shift_w2_next),
      .shift_w1_next     (shift_w1_next),
      .shift_arrival_next(shift_arrival_next),
      .reach_next        (reach_next)
  );

  wire empty_next = take ? empty_take : empty_stay;

  // words of the next chunk, as a registered thermometer
  always @(posedge clk) begin
    if (!rst_n) begin
      present_reg <= {NSRC{1'b0}};
    end else if (link_reset) begin
      present_reg <= {NSRC{1'b0}};
    end else begin
      present_reg <= present_next;
    end
  end

  assign empty = empty_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      empty_reg <= 1'b1;
    end else if (link_reset) begin
      empty_reg <= 1'b1;
    end else begin
      empty_reg <= empty_next;
    end
  end

  // W2 PLACEMENT into lines wp_line and wp_line + 1
  reg  [    2*LINE_W-1:0] place_data;
  reg  [2*LINE_WORDS-1:0] place_mask;
  reg  [2*LINE_WORDS-1:0] w2_mask_reg;
  wire                    line_done = w2_valid_reg && ({1'b0, wp_off} + w2_n >= 7'd64);
  wire                    spill = w2_valid_reg && ({1'b0, wp_off} + w2_n > 7'd64);

  always @* begin
    // word shifter, one stage per offset bit
    place_data = {{(2 * LINE_W - WORDS * EW) {1'b0}}, w2_data_reg};
    for (b = 0; b < 6; b = b + 1) begin
      if (wp_off[b]) begin
        place_data = place_data << (EW * (1 << b));
      end
    end
    place_mask = w2_mask_reg;
  end

  // the W2 word mask is formed a stage early, from the W1 count and the next write offset
  wire [             5:0] mask_off = wp_off + w2_n[5:0];
  reg  [2*LINE_WORDS-1:0] mask_next;

  always @* begin
    mask_next = ({{(2 * LINE_WORDS - WORDS) {1'b0}}, {WORDS{1'b1}}} >> (WORDS[6:0] - w1_n)) << mask_off;
    if (w1_n == 7'd0 || link_reset) begin
      mask_next = {(2 * LINE_WORDS) {1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      w2_mask_reg <= {(2 * LINE_WORDS) {1'b0}};
    end else begin
      w2_mask_reg <= mask_next;
    end
  end

  // STAGING LINES, buffer index = line parity
  reg     [LINE_W-1:0] sb_data_reg                                    [0:1];
  reg     [  LN_W-1:0] sb_line_reg                                    [0:1];
  reg     [       1:0] sb_used_reg;
  reg     [       1:0] sb_full_reg;  // complete, waiting for its bank

  reg     [LINE_W-1:0] view_data                                      [0:1];
  reg     [  LN_W-1:0] view_line                                      [0:1];
  reg     [       1:0] view_valid;
  reg     [       1:0] wr_req;
  reg     [       1:0] wr_done;
  reg     [       1:0] rd_bank;
  reg     [       1:0] conflict;
  reg     [      63:0] lane_mask;
  reg     [LINE_W-1:0] lane_data;
  integer              j;
  integer              k;

  always @* begin
    for (j = 0; j < 2; j = j + 1) begin
      view_data[j] = sb_data_reg[j];
      view_line[j] = sb_line_reg[j];
      view_valid[j] = sb_used_reg[j];
      wr_req[j] = sb_full_reg[j];
      conflict[j] = 1'b0;
      if (wp_line[0] == j[0]) begin
        lane_mask = place_mask[63:0];
        lane_data = place_data[LINE_W-1:0];
        view_line[j] = wp_line;
        if (!(sb_used_reg[j] && sb_line_reg[j] == wp_line)) begin
          view_data[j] = {LINE_W{1'b0}};
        end
        view_valid[j] = sb_used_reg[j] || (w2_n != 7'd0);
        if (line_done) begin
          wr_req[j] = 1'b1;
        end
      end else begin
        lane_mask = place_mask[127:64];
        lane_data = place_data[2*LINE_W-1:LINE_W];
        if (spill) begin
          conflict[j]   = sb_full_reg[j] && rd_bank[j];
          view_line[j]  = wp_line + 1'b1;
          view_data[j]  = {LINE_W{1'b0}};
          view_valid[j] = 1'b1;
        end
      end
      for (k = 0; k < LINE_WORDS; k = k + 1) begin
        if (lane_mask[k]) begin
          view_data[j][EW*k+:EW] = lane_data[EW*k+:EW];
        end
      end
      wr_done[j] = wr_req[j] && !rd_bank[j];
    end
  end

  assign stage_conflict = |conflict;

  // write data: a waiting line keeps its buffer contents
  wire [LINE_W-1:0] bank_wdata0 = (sb_full_reg[0] || !(line_done && wp_line[0] == 1'b0)) ?
      sb_data_reg[0] : view_data[0];
  wire [LINE_W-1:0] bank_wdata1 = (sb_full_reg[1] || !(line_done && wp_line[0] == 1'b1)) ?
      sb_data_reg[1] : view_data[1];
  // only the row bits of a line number address a bank
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LN_W-1:0] wr_line0 = (sb_full_reg[0]) ? sb_line_reg[0] : wp_line;
  wire [LN_W-1:0] wr_line1 = (sb_full_reg[1]) ? sb_line_reg[1] : wp_line;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n) begin
      sb_used_reg <= 2'b00;
      sb_full_reg <= 2'b00;
    end else if (link_reset) begin
      sb_used_reg <= 2'b00;
      sb_full_reg <= 2'b00;
    end else begin
      for (j = 0; j < 2; j = j + 1) begin
        if (wp_line[0] == j[0]) begin
          if (sb_full_reg[j]) begin
            // a waiting line here means the filling line has not started
            sb_full_reg[j] <= !wr_done[j];
            sb_used_reg[j] <= !wr_done[j];
          end else if (line_done) begin
            sb_full_reg[j] <= !wr_done[j];
            sb_used_reg[j] <= !wr_done[j];
          end else begin
            sb_used_reg[j] <= view_valid[j];
          end
        end else begin
          if (spill) begin
            sb_full_reg[j] <= 1'b0;
            sb_used_reg[j] <= 1'b1;
          end else if (sb_full_reg[j]) begin
            sb_full_reg[j] <= !wr_done[j];
            sb_used_reg[j] <= !wr_done[j];
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    for (j = 0; j < 2; j = j + 1) begin
      if (!sb_full_reg[j] || wr_done[j] || (wp_line[0] != j[0] && spill)) begin
        sb_data_reg[j] <= view_data[j];
        sb_line_reg[j] <= view_line[j];
      end
    end
  end

  // READ WINDOW, lines rp_line to rp_line + 3; the chunk lies in the first two
  reg [      LINE_W-1:0] win_data_reg[0:3];
  reg [2*LINE_WORDS-1:0] win_flag_reg[0:3];  // per word: rounds, takes a slot

  function [2*LINE_WORDS-1:0] line_flags;
    input [LINE_W-1:0] line;
    integer w;
    begin
      line_flags = {2 * LINE_WORDS{1'b0}};
      for (w = 0; w < LINE_WORDS; w = w + 1) begin
        line_flags[2*w] = line[EW*w+32+:2] != TAG_PREFIX;
        line_flags[2*w+1] = (line[EW*w+32+:2] == TAG_LAST_SHORT) ||
            (line[EW*w+32+:2] == TAG_PREFIX && line[EW*w+`RGL_PFX_MARK] &&
             line[EW*w+:`RGL_LEN_W] < 8'd7);
      end
    end
  endfunction
  reg  [       3:0] win_ok_reg;
  reg               rd_pend_reg;
  reg  [  LN_W-1:0] rd_line_reg;
  wire [LINE_W-1:0] bank_rdata0;
  wire [LINE_W-1:0] bank_rdata1;
  wire [LINE_W-1:0] rd_data = rd_line_reg[0] ? bank_rdata1 : bank_rdata0;

  reg               rd_en;
  reg  [  LN_W-1:0] rd_line;
  reg  [  LN_W-1:0] need_line;
  reg  [  LN_W-1:0] diff;
  reg  [       3:0] need;

  // One read a cycle, of the lowest window line that is missing and already
  // written to its bank. Lines at or past the write pointer's line hold words
  // of the previous lap and are never read.
  always @* begin
    for (c = 0; c < 4; c = c + 1) begin
      need_line = rp_line + c[LN_W-1:0];
      diff = cl_reg - need_line;
      need[c] = !win_ok_reg[c] && !(rd_pend_reg && rd_line_reg == need_line) &&
          (diff != {LN_W{1'b0}}) && !diff[LN_W-1];
    end
    rd_en   = |need;
    rd_line = rp_line + {{(LN_W - 2) {1'b0}}, 2'd3};
    for (c = 2; c >= 0; c = c - 1) begin
      if (need[c]) begin
        rd_line = rp_line + c[LN_W-1:0];
      end
    end
    rd_bank = 2'b00;
    if (rd_en) begin
      rd_bank[rd_line[0]] = 1'b1;
    end
  end

  // SOURCE for the formatter
  // the formatter sees the first NSRC words from the read offset
  /* verilator lint_off UNUSEDSIGNAL */
  reg [2*LINE_W-1:0] win_all;
  /* verilator lint_on UNUSEDSIGNAL */

  always @* begin
    win_all = {win_data_reg[1], win_data_reg[0]};
    for (b = 0; b < 6; b = b + 1) begin
      if (rp_off[b]) begin
        win_all = win_all >> (EW * (1 << b));
      end
    end
  end
  // the chunk's scan flags come pre-aligned from a register, see WINDOW UPDATE
  reg  [NSRC*2-1:0] src_flag_reg;
  wire [NSRC*32-1:0] chunk_words;
  wire [ NSRC*2-1:0] chunk_tag;
  wire [   NSRC-1:0] chunk_add;
  wire [   NSRC-1:0] chunk_round;

  genvar g;
  generate
    for (g = 0; g < NSRC; g = g + 1) begin : g_src
      assign chunk_words[32*g+:32] = win_all[EW*g+:32];
      assign chunk_tag[2*g+:2] = win_all[EW*g+32+:2];
      assign chunk_add[g] = src_flag_reg[2*g];
      assign chunk_round[g] = src_flag_reg[2*g+1];
    end
  endgenerate

  // MERGED SOURCE, the chunk then W2, W1 and the arrival, with the counts
  rgl_rx_ring_merge #(
      .NSRC (NSRC),
      .WORDS(WORDS),
      .PTR_W(PTR_W)
  ) u_merge (
      .clk               (clk),
      .rst_n             (rst_n),
      .link_reset        (link_reset),
      .wr_valid          (wr_valid),
      .wr_offer          (wr_offer),
      .wr_words          (wr_words),
      .wr_skip           (wr_skip),
      .wr_tag            (wr_tag),
      .wr_add            (wr_add),
      .wr_round          (wr_round),
      .take              (take),
      .fill              (fill_reg),
      .w1_n              (w1_n),
      .w2_data           (w2_data_reg),
      .w2_flag           (w2_flag_reg),
      .chunk_hot         (chunk_hot),
      .chunk_present     (present_reg),
      .chunk_words       (chunk_words),
      .chunk_tag         (chunk_tag),
      .chunk_add         (chunk_add),
      .chunk_round       (chunk_round),
      .complete_next     (complete_next),
      .shift_w2_next     (shift_w2_next),
      .shift_w1_next     (shift_w1_next),
      .shift_arrival_next(shift_arrival_next),
      .reach_next        (reach_next),
      .m_present         (src_present),
      .m_live            (src_live),
      .m_words           (src_words),
      .m_tag             (src_tag),
      .m_add             (src_add),
      .m_round           (src_round),
      .take_hot          (take_hot),
      .stay_hot          (stay_hot),
      .take_count        (take_count),
      .stay_count        (stay_count),
      .empty_take        (empty_take),
      .empty_stay        (empty_stay),
      .base_w2           (base_w2),
      .base_w1           (base_w1),
      .base_arrival      (base_arrival),
      .carry             (carry),
      .complete          (complete),
      .shift_w2          (shift_w2),
      .shift_w1          (shift_w1),
      .shift_arrival     (shift_arrival),
      .w1_valid          (w1_copy_valid),
      .w1_length         (w1_length),
      .w2_keep           (w2_keep),
      .enable            (enable)
  );

  // WINDOW UPDATE
  // The window moves on by 0 or 1 line. Lines rp_line to rp_line + 3 are
  // chosen from registered state, so the count only picks among them.
  // the line increments are formed ahead of the take
  wire [LN_W-1:0] rp_line_one = rp_line + 1'b1;
  wire [LN_W-1:0] rp_line_next = advance[0] ? rp_line_one : rp_line;
  wire [PTR_W-1:0] rp_next = {rp_line_next, off_next};
  reg [LN_W-1:0] slot_line;
  reg [LINE_W-1:0] cand_data[0:4];
  reg [2*LINE_WORDS-1:0] cand_flag[0:4];
  reg [LINE_W-1:0] win_data_next[0:3];
  reg [2*LINE_WORDS-1:0] win_flag_next[0:3];
  reg [3:0] win_ok_next;

  always @* begin
    for (c = 0; c < 5; c = c + 1) begin
      slot_line = rp_line + c[LN_W-1:0];
      cand_ok[c] = 1'b0;
      cand_data[c] = {LINE_W{1'b0}};
      cand_flag[c] = {(2 * LINE_WORDS) {1'b0}};
      if (view_valid[slot_line[0]] && view_line[slot_line[0]] == slot_line) begin
        cand_ok[c]   = 1'b1;
        cand_data[c] = view_data[slot_line[0]];
        cand_flag[c] = line_flags(view_data[slot_line[0]]);
      end else if (rd_pend_reg && rd_line_reg == slot_line) begin
        cand_ok[c]   = 1'b1;
        cand_data[c] = rd_data;
        cand_flag[c] = line_flags(rd_data);
      end else if (c < 4) begin
        cand_ok[c]   = win_ok_reg[c%4];
        cand_data[c] = win_data_reg[c%4];
        cand_flag[c] = win_flag_reg[c%4];
      end
    end
  end

  // Scan flags of the next chunk, picked from the candidate lines aligned at
  // the read offset, so the formatter's scan starts at a register.
  reg     [8*LINE_WORDS-1:0] cand_flag_all;
  reg     [      NSRC*2-1:0] flag_next;
  reg     [          NSRC:0] flag_column;
  integer                    f;

  always @* begin
    cand_flag_all = {cand_flag[3], cand_flag[2], cand_flag[1], cand_flag[0]};
    for (b = 0; b < 6; b = b + 1) begin
      if (rp_off[b]) begin
        cand_flag_all = cand_flag_all >> (2 * (1 << b));
      end
    end
    for (f = 0; f < 2 * NSRC; f = f + 1) begin
      for (c = 0; c <= NSRC; c = c + 1) begin
        flag_column[c] = cand_flag_all[2*c+f];
      end
      flag_next[f] = |(count_hot & flag_column);
    end
  end

  // a count never passes one beat, so the window moves on at most a line
  always @* begin
    for (j = 0; j < 4; j = j + 1) begin
      if (advance[0]) begin
        win_ok_next[j]   = cand_ok[j+1];
        win_data_next[j] = cand_data[j+1];
        win_flag_next[j] = cand_flag[j+1];
      end else begin
        win_ok_next[j]   = cand_ok[j];
        win_data_next[j] = cand_data[j];
        win_flag_next[j] = cand_flag[j];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      win_ok_reg <= 4'b0000;
      rd_pend_reg <= 1'b0;
      wp_reg <= {PTR_W{1'b0}};
      rp_reg <= {PTR_W{1'b0}};
      fill_reg <= {PTR_W{1'b0}};
      cl_reg <= {LN_W{1'b0}};
    end else if (link_reset) begin
      win_ok_reg <= 4'b0000;
      rd_pend_reg <= 1'b0;
      wp_reg <= {PTR_W{1'b0}};
      rp_reg <= {PTR_W{1'b0}};
      fill_reg <= {PTR_W{1'b0}};
      cl_reg <= {LN_W{1'b0}};
    end else begin
      win_ok_reg <= win_ok_next;
      rd_pend_reg <= rd_en;
      wp_reg <= wp_reg + {{(PTR_W - 7) {1'b0}}, w2_n};
      rp_reg <= rp_next;
      // the high bits are one of three values formed ahead of the take
      fill_reg <= {
        ({(PTR_W - 9) {fill_more}} & fill_high_more) | ({(PTR_W - 9) {fill_less}} & fill_high_less) |
            ({(PTR_W - 9) {!fill_more && !fill_less}} & fill_next[PTR_W-1:9]),
        fill_low_next
      };
      cl_reg <= cl_reg + {{(LN_W - 1) {1'b0}}, wr_done[0]} + {{(LN_W - 1) {1'b0}}, wr_done[1]};
    end
  end

  always @(posedge clk) begin
    if (rd_en) begin
      rd_line_reg <= rd_line;
    end
    win_data_reg[0] <= win_data_next[0];
    win_data_reg[1] <= win_data_next[1];
    win_data_reg[2] <= win_data_next[2];
    win_data_reg[3] <= win_data_next[3];
    win_flag_reg[0] <= win_flag_next[0];
    win_flag_reg[1] <= win_flag_next[1];
    win_flag_reg[2] <= win_flag_next[2];
    win_flag_reg[3] <= win_flag_next[3];
    src_flag_reg    <= flag_next;
  end

  // BANKS
  wire [AW-1:0] rd_addr = rd_line[AW:1];

  rgl_ram_1rw #(
      .WIDTH(LINE_W),
      .DEPTH(BANK_DEPTH)
  ) u_bank0 (
      .clk  (clk),
      .ce   (rd_bank[0] || wr_done[0]),
      .we   (!rd_bank[0]),
      .addr (rd_bank[0] ? rd_addr : wr_line0[AW:1]),
      .wdata(bank_wdata0),
      .rdata(bank_rdata0)
  );

  rgl_ram_1rw #(
      .WIDTH(LINE_W),
      .DEPTH(BANK_DEPTH)
  ) u_bank1 (
      .clk  (clk),
      .ce   (rd_bank[1] || wr_done[1]),
      .we   (!rd_bank[1]),
      .addr (rd_bank[1] ? rd_addr : wr_line1[AW:1]),
      .wdata(bank_wdata1),
      .rdata(bank_rdata1)
  );

endmodule
