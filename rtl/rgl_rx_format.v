// Receive segment formatter, m_rx output register, abort and credit release.

`include "rgl_defs.vh"

module rgl_rx_format #(
    parameter LANES = 16,
    parameter NSRC  = 72
) (
    input  wire                               clk,
    input  wire                               rst_n,
    input  wire                               link_active,
    input  wire                               link_reset,
    // R5 flit for the bypass
    input  wire                               byp_valid,
    input  wire [          `RGL_PAY_BITS-1:0] byp_words,
    input  wire [         `RGL_PAY_WORDS-1:0] byp_skip,
    input  wire [       2*`RGL_PAY_WORDS-1:0] byp_tag,
    input  wire [         `RGL_PAY_WORDS-1:0] byp_add,
    input  wire [         `RGL_PAY_WORDS-1:0] byp_round,
    // ring window
    input  wire                               ring_empty,
    input  wire [                   NSRC-1:0] src_present,
    input  wire [                NSRC*32-1:0] src_words,
    input  wire [                 NSRC*2-1:0] src_tag,
    input  wire [                   NSRC-1:0] src_add,
    input  wire [                   NSRC-1:0] src_round,
    output wire [                        7:0] take,
    output reg  [                     NSRC:0] take_hot,
    output wire                               wr_valid,
    // client
    output wire                               m_rx_valid,
    input  wire                               m_rx_ready,
    output reg  [(LANES/2)*`RGL_SEG_BITS-1:0] m_rx_data,
    output reg  [              (LANES/2)-1:0] m_rx_seg_valid,
    output reg  [              (LANES/2)-1:0] m_rx_start,
    output reg  [              (LANES/2)-1:0] m_rx_end,
    output reg  [            (LANES/2)*3-1:0] m_rx_offset,
    output reg  [            (LANES/2)*3-1:0] m_rx_empty,
    output reg  [ (LANES/2)*`RGL_CLASS_W-1:0] m_rx_class,
    output reg  [   (LANES/2)*`RGL_LEN_W-1:0] m_rx_length,
    output reg  [              (LANES/2)-1:0] m_rx_abort,
    // credit release
    output reg  [           `RGL_POOLS*4-1:0] ret_hdr,
    output reg  [          `RGL_POOLS*12-1:0] ret_data
);

  localparam SEGMENTS = LANES / 2;
  localparam SLOTS = SEGMENTS * `RGL_SEG_WORDS;
  localparam WORDS = `RGL_PAY_WORDS;
  localparam LEVELS = $clog2(NSRC);

  localparam TAG_BODY = 2'd0;
  localparam TAG_LAST = 2'd1;
  localparam TAG_PREFIX = 2'd2;
  localparam TAG_LAST_SHORT = 2'd3;

  integer                     i;
  integer                     s;
  integer                     lvl;

  // SOURCE SELECT: rest of a bypass flit, then the ring, then the arriving flit
  reg                         hold_valid_reg;
  reg     [`RGL_PAY_BITS-1:0] hold_words_reg;
  reg     [        WORDS-1:0] hold_skip_reg;  // taken or padding
  reg     [      2*WORDS-1:0] hold_tag_reg;
  wire                        bypass = !hold_valid_reg && ring_empty;
  reg     [      NSRC*32-1:0] ent_word;
  reg     [         NSRC-1:0] ent_present;
  reg     [         NSRC-1:0] ent_skip;
  reg     [         NSRC-1:0] ent_prefix;
  reg     [         NSRC-1:0] ent_body;
  reg     [         NSRC-1:0] ent_last;
  reg     [              1:0] ent_tag;

  always @* begin
    for (i = 0; i < NSRC; i = i + 1) begin
      if (hold_valid_reg) begin
        if (i < WORDS) begin
          ent_word[32*i+:32] = hold_words_reg[32*i+:32];
          ent_present[i] = 1'b1;
          ent_skip[i] = hold_skip_reg[i];
          ent_tag = hold_tag_reg[2*i+:2];
        end else begin
          ent_word[32*i+:32] = 32'd0;
          ent_present[i] = 1'b0;
          ent_skip[i] = 1'b1;
          ent_tag = TAG_BODY;
        end
      end else if (bypass) begin
        if (i < WORDS) begin
          ent_word[32*i+:32] = byp_words[32*i+:32];
          ent_present[i] = byp_valid;
          ent_skip[i] = byp_skip[i];
          ent_tag = byp_tag[2*i+:2];
        end else begin
          ent_word[32*i+:32] = 32'd0;
          ent_present[i] = 1'b0;
          ent_skip[i] = 1'b1;
          ent_tag = TAG_BODY;
        end
      end else begin
        ent_word[32*i+:32] = src_words[32*i+:32];
        ent_present[i] = src_present[i];
        ent_skip[i] = 1'b0;
        ent_tag = src_tag[2*i+:2];
      end
      ent_prefix[i] = !ent_skip[i] && (ent_tag == TAG_PREFIX);
      ent_body[i]   = !ent_skip[i] && (ent_tag != TAG_PREFIX);
      ent_last[i]   = ent_body[i] && (ent_tag == TAG_LAST || ent_tag == TAG_LAST_SHORT);
    end
  end

  // SCAN INPUTS, from flags registered with each source
  reg [WORDS-1:0] hold_add_reg;
  reg [WORDS-1:0] hold_round_reg;
  reg [ NSRC-1:0] scan_add;  // takes a slot
  reg [ NSRC-1:0] scan_round;  // rounds up to a segment after the slot

  always @* begin
    for (i = 0; i < NSRC; i = i + 1) begin
      if (i >= WORDS && (hold_valid_reg || bypass)) begin
        scan_add[i]   = 1'b0;
        scan_round[i] = 1'b0;
      end else if (hold_valid_reg) begin
        scan_add[i]   = hold_add_reg[i%WORDS];
        scan_round[i] = hold_round_reg[i%WORDS];
      end else if (bypass) begin
        scan_add[i]   = byp_add[i%WORDS];
        scan_round[i] = byp_round[i%WORDS];
      end else begin
        scan_add[i]   = src_present[i] && src_add[i];
        scan_round[i] = src_round[i];
      end
    end
  end

  // POSITION SCAN
  // An entry takes its slot, then a round entry rounds the position up to a
  // segment. The word within the segment (one-hot) is a count mod 8 that round
  // entries clear, a segmented prefix sum. An entry moves on a segment when it
  // wraps that count or rounds up from a non-zero word, and the segment index
  // (thermometer, saturated at the beat) sums those moves. Both scans combine
  // small codes with a gate or two per level, where adds of positions would
  // need a carry chain per level.
  reg [NSRC-1:0] wrd_clear[0:LEVELS];
  reg [NSRC*8-1:0] wrd_hot[0:LEVELS];
  reg [NSRC-1:0] seg_move;
  reg [NSRC*SEGMENTS-1:0] seg_therm[0:LEVELS];
  reg [NSRC*8-1:0] ent_wrd;  // word within the segment, before the entry
  reg [NSRC*SEGMENTS-1:0] ent_seg;  // segments passed, before the entry
  reg [NSRC*8-1:0] aft_wrd;  // after the entry
  reg [NSRC*SEGMENTS-1:0] aft_seg;
  reg [NSRC-1:0] pos_in;  // inside the beat
  reg [NSRC-1:0] apos_in;
  reg [7:0] hot_left;
  reg [7:0] hot_right;
  reg [7:0] hot_sum;
  reg [SEGMENTS-1:0] therm_left;
  reg [SEGMENTS-1:0] therm_right;
  reg [SEGMENTS-1:0] therm_sum;
  integer m;
  integer n;

  always @* begin
    hot_left = 8'd0;
    hot_right = 8'd0;
    hot_sum = 8'd0;
    therm_left = {SEGMENTS{1'b0}};
    therm_right = {SEGMENTS{1'b0}};
    therm_sum = {SEGMENTS{1'b0}};
    for (i = 0; i < NSRC; i = i + 1) begin
      wrd_clear[0][i] = scan_round[i];
      wrd_hot[0][8*i+:8] = (!scan_round[i] && scan_add[i]) ? 8'b0000_0010 : 8'b0000_0001;
    end
    for (lvl = 0; lvl < LEVELS; lvl = lvl + 1) begin
      for (i = 0; i < NSRC; i = i + 1) begin
        if (i >= (1 << lvl) && !wrd_clear[lvl][i]) begin
          hot_left  = wrd_hot[lvl][8*(i-(1<<lvl))+:8];
          hot_right = wrd_hot[lvl][8*i+:8];
          for (m = 0; m < 8; m = m + 1) begin
            hot_sum[m] = 1'b0;
            for (n = 0; n < 8; n = n + 1) begin
              hot_sum[m] = hot_sum[m] | (hot_left[n] & hot_right[(m-n+8)%8]);
            end
          end
          wrd_clear[lvl+1][i] = wrd_clear[lvl][i-(1<<lvl)];
          wrd_hot[lvl+1][8*i+:8] = hot_sum;
        end else begin
          wrd_clear[lvl+1][i] = wrd_clear[lvl][i];
          wrd_hot[lvl+1][8*i+:8] = wrd_hot[lvl][8*i+:8];
        end
      end
    end
    for (i = 0; i < NSRC; i = i + 1) begin
      aft_wrd[8*i+:8] = wrd_hot[LEVELS][8*i+:8];
      ent_wrd[8*i+:8] = (i == 0) ? 8'b0000_0001 : wrd_hot[LEVELS][8*(i-1)+:8];
      if (scan_round[i]) begin
        seg_move[i] = scan_add[i] || !ent_wrd[8*i];
      end else begin
        seg_move[i] = scan_add[i] && ent_wrd[8*i+7];
      end
      seg_therm[0][SEGMENTS*i+:SEGMENTS] = {{(SEGMENTS - 1) {1'b0}}, seg_move[i]};
    end
    for (lvl = 0; lvl < LEVELS; lvl = lvl + 1) begin
      for (i = 0; i < NSRC; i = i + 1) begin
        if (i >= (1 << lvl)) begin
          therm_left  = seg_therm[lvl][SEGMENTS*(i-(1<<lvl))+:SEGMENTS];
          therm_right = seg_therm[lvl][SEGMENTS*i+:SEGMENTS];
          therm_sum   = therm_left | therm_right;
          for (m = 1; m < SEGMENTS; m = m + 1) begin
            for (n = 0; n < m; n = n + 1) begin
              therm_sum[m] = therm_sum[m] | (therm_left[n] & therm_right[m-1-n]);
            end
          end
          seg_therm[lvl+1][SEGMENTS*i+:SEGMENTS] = therm_sum;
        end else begin
          seg_therm[lvl+1][SEGMENTS*i+:SEGMENTS] = seg_therm[lvl][SEGMENTS*i+:SEGMENTS];
        end
      end
    end
    for (i = 0; i < NSRC; i = i + 1) begin
      aft_seg[SEGMENTS*i+:SEGMENTS] = seg_therm[LEVELS][SEGMENTS*i+:SEGMENTS];
      ent_seg[SEGMENTS*i+:SEGMENTS] = (i == 0) ? {SEGMENTS{1'b0}} :
          seg_therm[LEVELS][SEGMENTS*(i-1)+:SEGMENTS];
      pos_in[i] = !ent_seg[SEGMENTS*i+SEGMENTS-1];
      apos_in[i] = !aft_seg[SEGMENTS*i+SEGMENTS-1];
    end
  end

  // TAKEN ENTRIES, always a leading run
  reg abort_pending_reg;
  // Gated so that no beat is offered in the cycle reset is first seen.
  reg valid_reg;
  assign m_rx_valid = rst_n & valid_reg;

  wire can_load = (!m_rx_valid || m_rx_ready) && !abort_pending_reg && link_active && !link_reset;
  reg [NSRC-1:0] taken;
  reg [NSRC-1:0] fits;
  reg [NSRC-1:0] fit_run;
  reg [7:0] taken_count;

  reg [NSRC-1:0] more_after;  // a word follows in the source

  always @* begin
    more_after[NSRC-1] = 1'b0;
    for (i = NSRC - 2; i >= 0; i = i - 1) begin
      more_after[i] = more_after[i+1] || (ent_present[i+1] && !ent_skip[i+1]);
    end
    for (i = 0; i < NSRC; i = i + 1) begin
      // a last prefix is taken even in a full beat, its start waits for the next beat
      fits[i] = ent_present[i] && !(ent_body[i] && !pos_in[i]) &&
          !(ent_prefix[i] && !apos_in[i] && more_after[i]);
    end
    fit_run = fits;
    for (lvl = 0; lvl < LEVELS; lvl = lvl + 1) begin
      for (i = NSRC - 1; i >= (1 << lvl); i = i - 1) begin
        fit_run[i] = fit_run[i] && fit_run[i-(1<<lvl)];
      end
    end
    // the count is where the run of fitting entries ends
    taken_count = 8'd0;
    for (i = 0; i < NSRC; i = i + 1) begin
      taken[i] = can_load && fit_run[i];
      if (fit_run[i] && (i + 1 == NSRC || !fit_run[(i+1)%NSRC])) begin
        taken_count = taken_count | (i[7:0] + 8'd1);
      end
    end
    if (!can_load) begin
      taken_count = 8'd0;
    end
  end

  // a start shows only with its first body word in the same beat
  reg [NSRC-1:0] body_follows;

  always @* begin
    for (i = 0; i < NSRC; i = i + 1) begin
      body_follows[i] = (i + 1 < NSRC) ? (scan_add[(i+1)%NSRC] && pos_in[(i+1)%NSRC]) : 1'b0;
    end
  end

  // PENDING START, a prefix taken as the beat's last entry
  reg       pend_reg;
  reg [7:0] pend_length_reg;
  reg [1:0] pend_class_reg;
  reg [1:0] pend_pool_reg;
  reg       last_prefix;
  reg [7:0] last_length;
  reg [1:0] last_class;
  reg       last_pool;

  always @* begin
    last_prefix = 1'b0;
    last_length = 8'd0;
    last_class  = 2'd0;
    last_pool   = 1'b0;
    // a taken prefix whose first body word is not taken is the last taken word
    for (i = 0; i < NSRC; i = i + 1) begin
      if (taken[i] && ent_prefix[i] && !body_follows[i]) begin
        last_prefix = 1'b1;
        last_length = last_length | ent_word[32*i+:8];
        last_class  = last_class | ent_word[32*i+29+:2];
        last_pool   = last_pool | ent_word[32*i+`RGL_PFX_POOL];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pend_reg <= 1'b0;
    end else if (link_reset) begin
      pend_reg <= 1'b0;
    end else if (can_load && (|(taken & ~ent_skip))) begin
      pend_reg <= last_prefix;
    end
  end

  always @(posedge clk) begin
    if (can_load && last_prefix) begin
      pend_length_reg <= last_length;
      pend_class_reg  <= last_class;
      pend_pool_reg   <= last_pool ? `RGL_POOL_SHARED : last_class;
    end
  end

  assign take = (bypass || hold_valid_reg) ? 8'd0 : taken_count;

  // the same count one-hot, so the ring picks its next state without an add
  always @* begin
    take_hot = {(NSRC + 1) {1'b0}};
    if (bypass || hold_valid_reg || !can_load) begin
      take_hot[0] = 1'b1;
    end else begin
      take_hot[0] = !fit_run[0];
      for (i = 0; i < NSRC; i = i + 1) begin
        take_hot[i+1] = fit_run[i] && (i + 1 == NSRC || !fit_run[(i+1)%NSRC]);
      end
    end
  end
  assign wr_valid = byp_valid && !bypass && link_active && !link_reset;

  // HOLD UPDATE
  reg [WORDS-1:0] hold_skip_next;

  always @* begin
    for (i = 0; i < WORDS; i = i + 1) begin
      hold_skip_next[i] = ent_skip[i] || taken[i];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_valid_reg <= 1'b0;
    end else if (link_reset) begin
      hold_valid_reg <= 1'b0;
    end else if (hold_valid_reg || (bypass && byp_valid)) begin
      hold_valid_reg <= (hold_skip_next != {WORDS{1'b1}});
    end
  end

  always @(posedge clk) begin
    hold_skip_reg  <= hold_skip_next;
    hold_add_reg   <= scan_add[WORDS-1:0] & ~taken[WORDS-1:0];
    hold_round_reg <= scan_round[WORDS-1:0] & ~taken[WORDS-1:0];
    if (!hold_valid_reg) begin
      hold_words_reg <= byp_words;
      hold_tag_reg   <= byp_tag;
    end
  end

  // SLOT CROSSBAR
  reg [SLOTS*32-1:0] beat_data;
  reg [   SLOTS-1:0] slot_used;
  reg [   SLOTS-1:0] slot_end;
  reg [SEGMENTS-1:0] seg_start;
  reg [SEGMENTS*3-1:0] seg_offset;
  reg [SEGMENTS*8-1:0] seg_length;
  reg [SEGMENTS*2-1:0] seg_class;
  reg [SEGMENTS*2-1:0] seg_pool;
  reg [SEGMENTS-1:0] seg_valid;
  reg [SEGMENTS-1:0] seg_end;
  reg [SEGMENTS*3-1:0] seg_empty;
  reg ent_in_seg;
  reg aft_in_seg;
  integer j;

  always @* begin
    beat_data  = {(SLOTS * 32) {1'b0}};
    slot_used  = {SLOTS{1'b0}};
    slot_end   = {SLOTS{1'b0}};
    seg_start  = {SEGMENTS{1'b0}};
    seg_offset = {(SEGMENTS * 3) {1'b0}};
    seg_length = {(SEGMENTS * 8) {1'b0}};
    seg_class  = {(SEGMENTS * 2) {1'b0}};
    seg_pool   = {(SEGMENTS * 2) {1'b0}};
    for (i = 0; i < NSRC; i = i + 1) begin
      for (s = 0; s < SEGMENTS; s = s + 1) begin
        // an entry past the beat has its last segment bit set and matches no slot
        ent_in_seg = ((s == 0) || ent_seg[SEGMENTS*i+(s+SEGMENTS-1)%SEGMENTS]) &&
            !ent_seg[SEGMENTS*i+s];
        aft_in_seg = ((s == 0) || aft_seg[SEGMENTS*i+(s+SEGMENTS-1)%SEGMENTS]) &&
            !aft_seg[SEGMENTS*i+s];
        for (j = 0; j < `RGL_SEG_WORDS; j = j + 1) begin
          if (scan_add[i] && ent_in_seg && ent_wrd[8*i+j]) begin
            beat_data[32*(8*s+j)+:32] = beat_data[32*(8*s+j)+:32] | ent_word[32*i+:32];
            slot_used[8*s+j] = 1'b1;
            slot_end[8*s+j] = slot_end[8*s+j] | ent_last[i];
          end
        end
        if (ent_prefix[i] && body_follows[i] && aft_in_seg) begin
          seg_start[s] = 1'b1;
          for (j = 0; j < `RGL_SEG_WORDS; j = j + 1) begin
            if (aft_wrd[8*i+j]) begin
              seg_offset[3*s+:3] = seg_offset[3*s+:3] | j[2:0];
            end
          end
          seg_length[8*s+:8] = seg_length[8*s+:8] | ent_word[32*i+:8];
          seg_class[2*s+:2] = seg_class[2*s+:2] | ent_word[32*i+29+:2];
          seg_pool[2*s+:2] = seg_pool[2*s+:2] |
              (ent_word[32*i+`RGL_PFX_POOL] ? `RGL_POOL_SHARED : ent_word[32*i+29+:2]);
        end
      end
    end
    if (pend_reg && slot_used[0]) begin
      seg_start[0] = 1'b1;
      seg_length[7:0] = pend_length_reg;
      seg_class[1:0] = pend_class_reg;
      seg_pool[1:0] = pend_pool_reg;
    end
    // a segment fills from word 0 without gaps, so its used slots are a run
    for (s = 0; s < SEGMENTS; s = s + 1) begin
      seg_valid[s] = slot_used[8*s];
      seg_end[s] = |slot_end[8*s+:8];
      seg_empty[3*s+:3] = 3'd0;
      for (j = 1; j < 8; j = j + 1) begin
        if (slot_used[8*s+j-1] && !slot_used[8*s+j]) begin
          seg_empty[3*s+:3] = 3'd0 - j[2:0];
        end
      end
    end
  end

  // OPEN PACKET ON M_RX, decided by the beat's last body word
  reg            m_open_reg;
  reg            beat_open;
  reg            beat_any;
  reg [NSRC-1:0] take_body;
  reg [NSRC-1:0] body_later;  // a taken body word follows

  always @* begin
    for (i = 0; i < NSRC; i = i + 1) begin
      take_body[i] = scan_add[i] && pos_in[i];
    end
    body_later = {1'b0, take_body[NSRC-1:1]};
    for (lvl = 0; lvl < LEVELS; lvl = lvl + 1) begin
      for (i = 0; i + (1 << lvl) < NSRC; i = i + 1) begin
        body_later[i] = body_later[i] || body_later[i+(1<<lvl)];
      end
    end
    beat_any  = |take_body;
    beat_open = 1'b0;
    for (i = 0; i < NSRC; i = i + 1) begin
      if (take_body[i] && !body_later[i] && !ent_last[i]) begin
        beat_open = 1'b1;
      end
    end
  end

  // OUTPUT REGISTER
  reg  [SEGMENTS*2-1:0] m_pool_reg;
  reg                   m_counts_reg;  // beat returns credits when it leaves
  wire                  load_beat = can_load && beat_any;
  wire                  load_abort = abort_pending_reg && (!m_rx_valid || m_rx_ready);

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 1'b0;
      m_open_reg <= 1'b0;
      abort_pending_reg <= 1'b0;
      m_counts_reg <= 1'b0;
    end else begin
      if (load_abort) begin
        valid_reg <= 1'b1;
        m_counts_reg <= 1'b0;
        m_open_reg <= 1'b0;
        abort_pending_reg <= 1'b0;
      end else if (load_beat) begin
        valid_reg    <= 1'b1;
        m_counts_reg <= 1'b1;
        m_open_reg   <= beat_open;
      end else if (m_rx_ready) begin
        valid_reg <= 1'b0;
      end
      if (link_reset) begin
        abort_pending_reg <= m_open_reg || abort_pending_reg;
        m_counts_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (load_abort) begin
      m_rx_data <= {(SLOTS * 32) {1'b0}};
      m_rx_seg_valid <= {{(SEGMENTS - 1) {1'b0}}, 1'b1};
      m_rx_start <= {SEGMENTS{1'b0}};
      m_rx_end <= {{(SEGMENTS - 1) {1'b0}}, 1'b1};
      m_rx_offset <= {(SEGMENTS * 3) {1'b0}};
      m_rx_empty <= {{(SEGMENTS * 3 - 3) {1'b0}}, 3'd7};
      m_rx_class <= {(SEGMENTS * 2) {1'b0}};
      m_rx_length <= {(SEGMENTS * 8) {1'b0}};
      m_rx_abort <= {{(SEGMENTS - 1) {1'b0}}, 1'b1};
      m_pool_reg <= {(SEGMENTS * 2) {1'b0}};
    end else if (load_beat) begin
      m_rx_data <= beat_data;
      m_rx_seg_valid <= seg_valid;
      m_rx_start <= seg_start;
      m_rx_end <= seg_end;
      m_rx_offset <= seg_offset;
      m_rx_empty <= seg_empty;
      m_rx_class <= seg_class;
      m_rx_length <= seg_length;
      m_rx_abort <= {SEGMENTS{1'b0}};
      m_pool_reg <= seg_pool;
    end
  end

  // CREDIT RELEASE, the cycle after a beat leaves
  reg                  cr_valid_reg;
  reg [  SEGMENTS-1:0] cr_seg_valid_reg;
  reg [  SEGMENTS-1:0] cr_start_reg;
  reg [  SEGMENTS-1:0] cr_end_reg;
  reg [SEGMENTS*3-1:0] cr_offset_reg;
  reg [SEGMENTS*2-1:0] cr_pool_reg;
  reg [SEGMENTS*8-1:0] cr_length_reg;
  reg [           1:0] open_pool_reg;
  reg [           7:0] open_length_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cr_valid_reg <= 1'b0;
    end else begin
      cr_valid_reg <= m_rx_valid && m_rx_ready && m_counts_reg && !link_reset;
    end
  end

  always @(posedge clk) begin
    cr_seg_valid_reg <= m_rx_seg_valid;
    cr_start_reg <= m_rx_start;
    cr_end_reg <= m_rx_end;
    cr_offset_reg <= m_rx_offset;
    cr_pool_reg <= m_pool_reg;
    cr_length_reg <= m_rx_length;
  end

  reg     [              1:0] cur_pool;
  reg     [              7:0] cur_length;
  reg     [     SEGMENTS-1:0] end_hit;
  reg     [   SEGMENTS*2-1:0] end_pool;
  reg     [   SEGMENTS*9-1:0] end_words;
  reg     [             11:0] data_term  [0:SEGMENTS-1];
  reg     [              3:0] hdr_term   [0:SEGMENTS-1];
  reg     [ `RGL_POOLS*4-1:0] hdr_sum;
  reg     [`RGL_POOLS*12-1:0] data_sum;
  integer                     p;
  integer                     step;

  // per pool sums by adder trees, the owner of each end by a short select chain
  always @* begin
    cur_pool   = open_pool_reg;
    cur_length = open_length_reg;
    for (s = 0; s < SEGMENTS; s = s + 1) begin
      end_hit[s] = cr_seg_valid_reg[s] && cr_end_reg[s];
      if (cr_seg_valid_reg[s] && cr_start_reg[s] && cr_offset_reg[3*s+:3] == 3'd0) begin
        end_pool[2*s+:2]  = cr_pool_reg[2*s+:2];
        end_words[9*s+:9] = {1'b0, cr_length_reg[8*s+:8]} + 9'd1;
      end else begin
        end_pool[2*s+:2]  = cur_pool;
        end_words[9*s+:9] = {1'b0, cur_length} + 9'd1;
      end
      if (cr_seg_valid_reg[s] && cr_start_reg[s]) begin
        cur_pool   = cr_pool_reg[2*s+:2];
        cur_length = cr_length_reg[8*s+:8];
      end
    end
    for (p = 0; p < `RGL_POOLS; p = p + 1) begin
      for (s = 0; s < SEGMENTS; s = s + 1) begin
        if (end_hit[s] && end_pool[2*s+:2] == p[1:0]) begin
          data_term[s] = {3'd0, end_words[9*s+:9]};
          hdr_term[s]  = 4'd1;
        end else begin
          data_term[s] = 12'd0;
          hdr_term[s]  = 4'd0;
        end
      end
      for (step = 1; step < SEGMENTS; step = step * 2) begin
        for (s = 0; s + step < SEGMENTS; s = s + 2 * step) begin
          data_term[s] = data_term[s] + data_term[s+step];
          hdr_term[s]  = hdr_term[s] + hdr_term[s+step];
        end
      end
      data_sum[12*p+:12] = data_term[0];
      hdr_sum[4*p+:4] = hdr_term[0];
    end
    // non-posted header credits follow the client's release instead
    hdr_sum[4*`RGL_CLASS_NP+:4] = 4'd0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ret_hdr  <= {(`RGL_POOLS * 4) {1'b0}};
      ret_data <= {(`RGL_POOLS * 12) {1'b0}};
    end else if (cr_valid_reg) begin
      ret_hdr  <= hdr_sum;
      ret_data <= data_sum;
    end else begin
      ret_hdr  <= {(`RGL_POOLS * 4) {1'b0}};
      ret_data <= {(`RGL_POOLS * 12) {1'b0}};
    end
  end

  always @(posedge clk) begin
    if (cr_valid_reg) begin
      open_pool_reg   <= cur_pool;
      open_length_reg <= cur_length;
    end
  end

endmodule
