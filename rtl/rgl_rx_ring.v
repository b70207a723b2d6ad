// Receive ring: compaction, staging lines, two line-parity banks and read window.

`include "rgl_defs.vh"

module rgl_rx_ring #(
    parameter LANES = 16,
    parameter NSRC  = 72
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        link_reset,
    // R5 flit that found earlier words stored
    input  wire                        wr_valid,
    input  wire [   `RGL_PAY_BITS-1:0] wr_words,
    input  wire [  `RGL_PAY_WORDS-1:0] wr_skip,
    input  wire [2*`RGL_PAY_WORDS-1:0] wr_tag,
    // formatter source
    output wire                        empty,
    output reg  [                 7:0] src_count,
    output reg  [            NSRC-1:0] src_present,
    output wire [         NSRC*32-1:0] src_words,
    output wire [          NSRC*2-1:0] src_tag,
    output wire [            NSRC-1:0] src_add,        // takes a client slot if present
    output wire [            NSRC-1:0] src_round,      // rounds up to a segment
    input  wire [              NSRC:0] take_hot,
    // checker view
    output wire [                17:0] level,
    output wire                        stage_conflict
);

  localparam WORDS = `RGL_PAY_WORDS;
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

  integer               i;
  integer               b;

  // W0 DROP COUNTS, dropped words before each word, by a log-depth prefix sum
  reg     [WORDS*6-1:0] drop_sum [0:6];
  reg     [WORDS*6-1:0] w0_shift;
  reg     [        6:0] w0_n;

  always @* begin
    for (i = 0; i < WORDS; i = i + 1) begin
      drop_sum[0][6*i+:6] = {5'd0, wr_skip[i]};
    end
    for (b = 0; b < 6; b = b + 1) begin
      for (i = 0; i < WORDS; i = i + 1) begin
        if (i >= (1 << b)) begin
          drop_sum[b+1][6*i+:6] = drop_sum[b][6*i+:6] + drop_sum[b][6*(i-(1<<b))+:6];
        end else begin
          drop_sum[b+1][6*i+:6] = drop_sum[b][6*i+:6];
        end
      end
    end
    for (i = 0; i < WORDS; i = i + 1) begin
      w0_shift[6*i+:6] = (i == 0) ? 6'd0 : drop_sum[6][6*(i-1)+:6];
    end
    w0_n = WORDS[6:0] - {1'b0, drop_sum[6][6*(WORDS-1)+:6]};
  end

  // W1 REGISTERS, flit, keep mask and drop counts
  reg                w1_valid_reg;
  reg [WORDS*EW-1:0] w1_data_reg;
  reg [   WORDS-1:0] w1_keep_reg;
  reg [ WORDS*6-1:0] w1_shift_reg;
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

  // W1 COMPACTION, shifts toward word 0 by the count of dropped words before each word
  reg [WORDS*EW-1:0] cmp_data [0:6];
  reg [   WORDS-1:0] cmp_valid[0:6];
  reg [ WORDS*6-1:0] cmp_shift[0:6];
  wire [6:0] w1_n = w1_valid_reg ? w1_n_reg : 7'd0;

  always @* begin
    cmp_data[0]  = w1_data_reg;
    cmp_shift[0] = w1_shift_reg;
    for (i = 0; i < WORDS; i = i + 1) begin
      cmp_valid[0][i] = w1_keep_reg[i] && w1_valid_reg;
    end
    for (b = 0; b < 6; b = b + 1) begin
      for (i = 0; i < WORDS; i = i + 1) begin
        if ((i + (1 << b) < WORDS) && cmp_valid[b][i+(1<<b)] && cmp_shift[b][6*(i+(1<<b))+b]) begin
          cmp_valid[b+1][i] = 1'b1;
          cmp_data[b+1][EW*i+:EW] = cmp_data[b][EW*(i+(1<<b))+:EW];
          cmp_shift[b+1][6*i+:6] = cmp_shift[b][6*(i+(1<<b))+:6];
        end else begin
          cmp_valid[b+1][i] = cmp_valid[b][i] && !cmp_shift[b][6*i+b];
          cmp_data[b+1][EW*i+:EW] = cmp_data[b][EW*i+:EW];
          cmp_shift[b+1][6*i+:6] = cmp_shift[b][6*i+:6];
        end
      end
    end
  end

  // W2 REGISTERS, compacted words
  reg                w2_valid_reg;
  reg [WORDS*EW-1:0] w2_data_reg;
  reg [         6:0] w2_n_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      w2_valid_reg <= 1'b0;
      w2_n_reg <= 7'd0;
    end else begin
      w2_valid_reg <= w1_valid_reg && (w1_n != 7'd0) && !link_reset;
      w2_n_reg <= link_reset ? 7'd0 : w1_n;
    end
  end

  always @(posedge clk) begin
    w2_data_reg <= cmp_data[6];
  end

  // POINTERS
  reg  [PTR_W-1:0] wp_reg;
  reg  [PTR_W-1:0] rp_reg;
  reg  [ LN_W-1:0] cl_reg;  // lines below are in the banks
  wire [ LN_W-1:0] wp_line = wp_reg[PTR_W-1:6];
  wire [      5:0] wp_off = wp_reg[5:0];
  wire [ LN_W-1:0] rp_line = rp_reg[PTR_W-1:6];
  wire [      5:0] rp_off = rp_reg[5:0];
  wire [      6:0] w2_n = w2_valid_reg ? w2_n_reg : 7'd0;

  assign level = {{(18 - PTR_W) {1'b0}}, wp_reg - rp_reg};
  // EMPTY, registered from the next pointers so the formatter's source select starts early
  reg                 empty_reg;
  reg     [      7:0] stored_reg;  // saturated, so the window limits need no pointer subtract
  wire    [PTR_W-1:0] fill_next = wp_reg + {{(PTR_W - 7) {1'b0}}, w2_n} - rp_reg;
  wire                fill_high = fill_next[PTR_W-1:9] != {(PTR_W - 9) {1'b0}};

  // next state for each taken count, picked by the one-hot count
  reg     [      7:0] count_sum;
  reg     [      8:0] count_left;
  reg     [      1:0] advance;
  reg     [      5:0] off_next;
  reg                 empty_hit;
  reg     [      7:0] stored_next;
  reg     [      7:0] count_stored;
  reg     [      3:0] cand_ok;  // lines rp_line to rp_line + 3 can enter the window
  reg     [      1:0] count_ok;
  reg     [      7:0] count_limit;
  reg     [      7:0] count_next;
  integer             c;

  always @* begin
    advance = 2'd0;
    off_next = 6'd0;
    empty_hit = 1'b0;
    stored_next = 8'd0;
    count_next = 8'd0;
    for (c = 0; c <= NSRC; c = c + 1) begin
      count_sum = {2'b00, rp_off} + c[7:0];
      count_left = fill_next[8:0] - c[8:0];
      count_stored = (fill_high || count_left[8]) ? 8'd255 : count_left[7:0];
      // the window the count leaves, as the formatter will see it
      count_ok = (count_sum[7:6] == 2'd0) ? cand_ok[1:0] :
          (count_sum[7:6] == 2'd1) ? cand_ok[2:1] : cand_ok[3:2];
      if (!count_ok[0]) begin
        count_limit = 8'd0;
      end else if (count_ok[1]) begin
        count_limit = 8'd128 - {2'b00, count_sum[5:0]};
      end else begin
        count_limit = 8'd64 - {2'b00, count_sum[5:0]};
      end
      if (count_limit > count_stored) begin
        count_limit = count_stored;
      end
      if (count_limit > NSRC) begin
        count_limit = NSRC[7:0];
      end
      if (take_hot[c]) begin
        advance = advance | count_sum[7:6];
        off_next = off_next | count_sum[5:0];
        empty_hit = empty_hit | (fill_next[8:0] == c[8:0]);
        stored_next = stored_next | count_stored;
        count_next = count_next | count_limit;
      end
    end
  end

  wire empty_next = empty_hit && !fill_high && !(wr_valid && (wr_skip != {WORDS{1'b1}})) &&
      !(w1_valid_reg && (w1_n != 7'd0));

  // words present in the next window, as a registered thermometer
  reg [NSRC-1:0] present_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      present_reg <= {NSRC{1'b0}};
    end else if (link_reset) begin
      present_reg <= {NSRC{1'b0}};
    end else begin
      for (i = 0; i < NSRC; i = i + 1) begin
        present_reg[i] <= i[7:0] < count_next;
      end
    end
  end

  assign empty = empty_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stored_reg <= 8'd0;
      empty_reg  <= 1'b1;
    end else if (link_reset) begin
      stored_reg <= 8'd0;
      empty_reg  <= 1'b1;
    end else begin
      stored_reg <= stored_next;
      empty_reg  <= empty_next;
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
    mask_next = ({{(2 * LINE_WORDS - WORDS) {1'b0}}, {WORDS{1'b1}}} >> (7'd59 - w1_n)) << mask_off;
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

  // READ WINDOW, lines rp_line and rp_line + 1
  reg [      LINE_W-1:0] win_data_reg[0:1];
  reg [2*LINE_WORDS-1:0] win_flag_reg[0:1];  // per word: rounds, takes a slot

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
  reg  [       1:0] win_ok_reg;
  reg               rd_pend_reg;
  reg  [  LN_W-1:0] rd_line_reg;
  wire [LINE_W-1:0] bank_rdata0;
  wire [LINE_W-1:0] bank_rdata1;
  wire [LINE_W-1:0] rd_data = rd_line_reg[0] ? bank_rdata1 : bank_rdata0;

  reg               rd_en;
  reg  [  LN_W-1:0] rd_line;
  reg  [  LN_W-1:0] diff_a;
  reg  [  LN_W-1:0] diff_b;
  reg               need_a;
  reg               need_b;

  always @* begin
    diff_a = cl_reg - rp_line;
    diff_b = cl_reg - rp_line - 1'b1;
    need_a = !win_ok_reg[0] && !(rd_pend_reg && rd_line_reg == rp_line) &&
        (diff_a != {LN_W{1'b0}}) && !diff_a[LN_W-1];
    need_b = !win_ok_reg[1] && !(rd_pend_reg && rd_line_reg == rp_line + 1'b1) &&
        (diff_b != {LN_W{1'b0}}) && !diff_b[LN_W-1];
    rd_en = need_a || need_b;
    rd_line = need_a ? rp_line : rp_line + 1'b1;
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
  reg [7:0] limit;

  always @* begin
    if (!win_ok_reg[0]) begin
      limit = 8'd0;
    end else if (win_ok_reg[1]) begin
      limit = 8'd128 - {2'b00, rp_off};
    end else begin
      limit = 8'd64 - {2'b00, rp_off};
    end
    if (limit > stored_reg) begin
      limit = stored_reg;
    end
    src_count   = (limit > NSRC) ? NSRC[7:0] : limit;
    src_present = present_reg;
  end

  // the formatter's scan flags come pre-aligned from a register, see WINDOW UPDATE
  reg [NSRC*2-1:0] src_flag_reg;

  genvar g;
  generate
    for (g = 0; g < NSRC; g = g + 1) begin : g_src
      assign src_words[32*g+:32] = win_all[EW*g+:32];
      assign src_tag[2*g+:2] = win_all[EW*g+32+:2];
      assign src_add[g] = src_flag_reg[2*g];
      assign src_round[g] = src_flag_reg[2*g+1];
    end
  endgenerate

  // WINDOW UPDATE
  // The window moves on by 0, 1 or 2 lines. Lines rp_line to rp_line + 3 are
  // chosen from registered state, so take only picks among them.
  wire [       PTR_W-1:0] rp_next = {rp_line + {{(LN_W - 2) {1'b0}}, advance}, off_next};
  reg  [        LN_W-1:0] slot_line;
  reg  [      LINE_W-1:0] cand_data                                                      [0:3];
  reg  [2*LINE_WORDS-1:0] cand_flag                                                      [0:3];
  reg  [      LINE_W-1:0] win_data_next                                                  [0:1];
  reg  [2*LINE_WORDS-1:0] win_flag_next                                                  [0:1];
  reg  [             1:0] win_ok_next;

  always @* begin
    for (c = 0; c < 4; c = c + 1) begin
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
      end else if (c < 2) begin
        cand_ok[c]   = win_ok_reg[c%2];
        cand_data[c] = win_data_reg[c%2];
        cand_flag[c] = win_flag_reg[c%2];
      end
    end
  end

  // Scan flags of the next window, one-hot picked from the candidate lines
  // aligned at the read offset, so the formatter's scan starts at a register.
  reg [8*LINE_WORDS-1:0] cand_flag_all;
  reg [      NSRC*2-1:0] flag_next;

  always @* begin
    cand_flag_all = {cand_flag[3], cand_flag[2], cand_flag[1], cand_flag[0]};
    for (b = 0; b < 6; b = b + 1) begin
      if (rp_off[b]) begin
        cand_flag_all = cand_flag_all >> (2 * (1 << b));
      end
    end
    flag_next = {(NSRC * 2) {1'b0}};
    for (c = 0; c <= NSRC; c = c + 1) begin
      if (take_hot[c]) begin
        flag_next = flag_next | cand_flag_all[2*c+:2*NSRC];
      end
    end
  end

  always @* begin
    for (j = 0; j < 2; j = j + 1) begin
      // take never passes the window, so the window moves on at most 2 lines
      case (advance)
        2'd0: begin
          win_ok_next[j]   = cand_ok[j];
          win_data_next[j] = cand_data[j];
          win_flag_next[j] = cand_flag[j];
        end
        2'd1: begin
          win_ok_next[j]   = cand_ok[j+1];
          win_data_next[j] = cand_data[j+1];
          win_flag_next[j] = cand_flag[j+1];
        end
        default: begin
          win_ok_next[j]   = cand_ok[j+2];
          win_data_next[j] = cand_data[j+2];
          win_flag_next[j] = cand_flag[j+2];
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      win_ok_reg <= 2'b00;
      rd_pend_reg <= 1'b0;
      wp_reg <= {PTR_W{1'b0}};
      rp_reg <= {PTR_W{1'b0}};
      cl_reg <= {LN_W{1'b0}};
    end else if (link_reset) begin
      win_ok_reg <= 2'b00;
      rd_pend_reg <= 1'b0;
      wp_reg <= {PTR_W{1'b0}};
      rp_reg <= {PTR_W{1'b0}};
      cl_reg <= {LN_W{1'b0}};
    end else begin
      win_ok_reg <= win_ok_next;
      rd_pend_reg <= rd_en;
      wp_reg <= wp_reg + {{(PTR_W - 7) {1'b0}}, w2_n};
      rp_reg <= rp_next;
      cl_reg <= cl_reg + {{(LN_W - 1) {1'b0}}, wr_done[0]} + {{(LN_W - 1) {1'b0}}, wr_done[1]};
    end
  end

  always @(posedge clk) begin
    if (rd_en) begin
      rd_line_reg <= rd_line;
    end
    win_data_reg[0] <= win_data_next[0];
    win_data_reg[1] <= win_data_next[1];
    win_flag_reg[0] <= win_flag_next[0];
    win_flag_reg[1] <= win_flag_next[1];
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
