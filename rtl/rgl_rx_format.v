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
    // ring window
    input  wire                               ring_empty,
    input  wire [                        7:0] src_count,
    input  wire [                NSRC*32-1:0] src_words,
    input  wire [                 NSRC*2-1:0] src_tag,
    output wire [                        7:0] take,
    output wire                               wr_valid,
    // client
    output reg                                m_rx_valid,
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
  localparam VW = 8;  // scan values, saturated
  localparam [VW-1:0] SAT = 8'd120;
  localparam [VW-1:0] SLOT_LIMIT = SLOTS[VW-1:0];
  localparam LEVELS = $clog2(NSRC);

  localparam TAG_BODY = 2'd0;
  localparam TAG_LAST = 2'd1;
  localparam TAG_PREFIX = 2'd2;
  localparam TAG_LAST_SHORT = 2'd3;

  integer i;
  integer s;
  integer lvl;

  function [VW-1:0] sat_add;
    input [VW-1:0] left;
    input [VW-1:0] right;
    reg [VW:0] sum;
    begin
      sum = {1'b0, left} + {1'b0, right};
      sat_add = (sum > {1'b0, SAT}) ? SAT : sum[VW-1:0];
    end
  endfunction

  function [VW-1:0] round_up;
    input [VW-1:0] value;
    begin
      round_up = (value[2:0] == 3'd0) ? value : sat_add({value[VW-1:3], 3'd0}, 8'd8);
    end
  endfunction

  // SOURCE SELECT: rest of a bypass flit, then the ring, then the arriving flit
  reg                      hold_valid_reg;
  reg  [`RGL_PAY_BITS-1:0] hold_words_reg;
  reg  [        WORDS-1:0] hold_skip_reg;  // taken or padding
  reg  [      2*WORDS-1:0] hold_tag_reg;
  wire                     bypass = !hold_valid_reg && ring_empty;
  reg  [      NSRC*32-1:0] ent_word;
  reg  [         NSRC-1:0] ent_present;
  reg  [         NSRC-1:0] ent_skip;
  reg  [         NSRC-1:0] ent_prefix;
  reg  [         NSRC-1:0] ent_body;
  reg  [         NSRC-1:0] ent_last;
  reg  [         NSRC-1:0] ent_round;  // next position rounds up to a segment
  reg  [              1:0] ent_tag;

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
        ent_present[i] = (i < src_count);
        ent_skip[i] = 1'b0;
        ent_tag = src_tag[2*i+:2];
      end
      ent_prefix[i] = !ent_skip[i] && (ent_tag == TAG_PREFIX);
      ent_body[i] = !ent_skip[i] && (ent_tag != TAG_PREFIX);
      ent_last[i] = ent_body[i] && (ent_tag == TAG_LAST || ent_tag == TAG_LAST_SHORT);
      ent_round[i] = !ent_skip[i] && ((ent_tag == TAG_LAST_SHORT) ||
          (ent_tag == TAG_PREFIX && ent_word[32*i+`RGL_PFX_MARK] &&
           ent_word[32*i+:`RGL_LEN_W] < 8'd7));
    end
  end

  // POSITION SCAN, each entry is x -> x + a or x -> roundup(x + a) + c
  reg [NSRC-1:0] fn_round[0:LEVELS];
  reg [NSRC*VW-1:0] fn_add[0:LEVELS];
  reg [NSRC*VW-1:0] fn_const[0:LEVELS];
  reg [NSRC*VW-1:0] pos;  // slot of each entry
  reg [NSRC*VW-1:0] pos_after_prefix;
  reg [VW-1:0] first_add;
  reg [VW-1:0] first_const;

  always @* begin
    first_add = 8'd0;
    first_const = 8'd0;
    pos = {(NSRC * VW) {1'b0}};
    for (i = 0; i < NSRC; i = i + 1) begin
      fn_round[0][i] = ent_round[i];
      fn_add[0][VW*i+:VW] = (ent_body[i] && ent_present[i]) ? 8'd1 : 8'd0;
      fn_const[0][VW*i+:VW] = 8'd0;
    end
    for (lvl = 0; lvl < LEVELS; lvl = lvl + 1) begin
      for (i = 0; i < NSRC; i = i + 1) begin
        if (i >= (1 << lvl)) begin
          // earlier span first, then this span
          first_add   = fn_add[lvl][VW*(i-(1<<lvl))+:VW];
          first_const = fn_const[lvl][VW*(i-(1<<lvl))+:VW];
          if (!fn_round[lvl][i-(1<<lvl)]) begin
            fn_round[lvl+1][i] = fn_round[lvl][i];
            fn_add[lvl+1][VW*i+:VW] = sat_add(first_add, fn_add[lvl][VW*i+:VW]);
            fn_const[lvl+1][VW*i+:VW] = fn_const[lvl][VW*i+:VW];
          end else if (!fn_round[lvl][i]) begin
            fn_round[lvl+1][i] = 1'b1;
            fn_add[lvl+1][VW*i+:VW] = first_add;
            fn_const[lvl+1][VW*i+:VW] = sat_add(first_const, fn_add[lvl][VW*i+:VW]);
          end else begin
            fn_round[lvl+1][i] = 1'b1;
            fn_add[lvl+1][VW*i+:VW] = first_add;
            fn_const[lvl+1][VW*i+:VW] = sat_add(
                round_up(sat_add(first_const, fn_add[lvl][VW*i+:VW])), fn_const[lvl][VW*i+:VW]);
          end
        end else begin
          fn_round[lvl+1][i] = fn_round[lvl][i];
          fn_add[lvl+1][VW*i+:VW] = fn_add[lvl][VW*i+:VW];
          fn_const[lvl+1][VW*i+:VW] = fn_const[lvl][VW*i+:VW];
        end
      end
    end
    for (i = 1; i < NSRC; i = i + 1) begin
      if (fn_round[LEVELS][i-1]) begin
        pos[VW*i+:VW] =
            sat_add(round_up(fn_add[LEVELS][VW*(i-1)+:VW]), fn_const[LEVELS][VW*(i-1)+:VW]);
      end else begin
        pos[VW*i+:VW] = fn_add[LEVELS][VW*(i-1)+:VW];
      end
    end
    for (i = 0; i < NSRC; i = i + 1) begin
      pos_after_prefix[VW*i+:VW] = ent_round[i] ? round_up(pos[VW*i+:VW]) : pos[VW*i+:VW];
    end
  end

  // TAKEN ENTRIES, always a leading run
  reg abort_pending_reg;
  wire can_load = (!m_rx_valid || m_rx_ready) && !abort_pending_reg && link_active && !link_reset;
  reg [NSRC-1:0] taken;
  reg [NSRC-1:0] fits;
  reg [7:0] taken_count;

  reg [NSRC-1:0] more_after;  // a word follows in the source

  always @* begin
    more_after[NSRC-1] = 1'b0;
    for (i = NSRC - 2; i >= 0; i = i - 1) begin
      more_after[i] = more_after[i+1] || (ent_present[i+1] && !ent_skip[i+1]);
    end
    for (i = 0; i < NSRC; i = i + 1) begin
      // a last prefix is taken even in a full beat, its start waits for the next beat
      fits[i] = ent_present[i] && !(ent_body[i] && pos[VW*i+:VW] >= SLOT_LIMIT) &&
          !(ent_prefix[i] && pos_after_prefix[VW*i+:VW] >= SLOT_LIMIT && more_after[i]);
    end
    taken_count = 8'd0;
    for (i = 0; i < NSRC; i = i + 1) begin
      taken[i] = can_load && (&(fits | ~({NSRC{1'b1}} >> (NSRC - 1 - i))));
      if (taken[i]) begin
        taken_count = taken_count + 8'd1;
      end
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
    for (i = 0; i < NSRC; i = i + 1) begin
      if (taken[i] && !ent_skip[i]) begin
        last_prefix = ent_prefix[i];
        last_length = ent_word[32*i+:8];
        last_class  = ent_word[32*i+29+:2];
        last_pool   = ent_word[32*i+`RGL_PFX_POOL];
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
    hold_skip_reg <= hold_skip_next;
    if (!hold_valid_reg) begin
      hold_words_reg <= byp_words;
      hold_tag_reg   <= byp_tag;
    end
  end

  // a start shows only with its first body word in the same beat
  reg [NSRC-1:0] body_follows;

  always @* begin
    for (i = 0; i < NSRC; i = i + 1) begin
      body_follows[i] = (i + 1 < NSRC) ? (taken[(i+1)%NSRC] && !ent_skip[(i+1)%NSRC]) : 1'b0;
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
  reg [3:0] used_count;
  reg [VW-1:0] slot_pos;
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
      slot_pos = pos[VW*i+:VW];
      for (j = 0; j < SLOTS; j = j + 1) begin
        if (taken[i] && ent_body[i] && {24'd0, slot_pos} == j) begin
          beat_data[32*j+:32] = beat_data[32*j+:32] | ent_word[32*i+:32];
          slot_used[j] = 1'b1;
          slot_end[j] = slot_end[j] | ent_last[i];
        end
      end
      slot_pos = pos_after_prefix[VW*i+:VW];
      for (s = 0; s < SEGMENTS; s = s + 1) begin
        if (taken[i] && ent_prefix[i] && body_follows[i] && {27'd0, slot_pos[VW-1:3]} == s) begin
          seg_start[s] = 1'b1;
          seg_offset[3*s+:3] = seg_offset[3*s+:3] | slot_pos[2:0];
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
    for (s = 0; s < SEGMENTS; s = s + 1) begin
      used_count = 4'd0;
      for (j = 0; j < 8; j = j + 1) begin
        if (slot_used[8*s+j]) begin
          used_count = used_count + 4'd1;
        end
      end
      seg_valid[s] = (used_count != 4'd0);
      seg_end[s] = |slot_end[8*s+:8];
      seg_empty[3*s+:3] = 3'd0 - used_count[2:0];
    end
  end

  // OPEN PACKET ON M_RX
  reg m_open_reg;
  reg beat_open;

  always @* begin
    beat_open = m_open_reg;
    for (s = 0; s < SEGMENTS; s = s + 1) begin
      if (seg_valid[s]) begin
        if (seg_start[s] && seg_offset[3*s+:3] == 3'd0) begin
          beat_open = 1'b1;
        end
        if (seg_end[s]) begin
          beat_open = 1'b0;
        end
        if (seg_start[s] && seg_offset[3*s+:3] != 3'd0) begin
          beat_open = 1'b1;
        end
      end
    end
  end

  // OUTPUT REGISTER
  reg  [SEGMENTS*2-1:0] m_pool_reg;
  reg                   m_counts_reg;  // beat returns credits when it leaves
  wire                  load_beat = can_load && (seg_valid != {SEGMENTS{1'b0}});
  wire                  load_abort = abort_pending_reg && (!m_rx_valid || m_rx_ready);

  always @(posedge clk) begin
    if (!rst_n) begin
      m_rx_valid <= 1'b0;
      m_open_reg <= 1'b0;
      abort_pending_reg <= 1'b0;
      m_counts_reg <= 1'b0;
    end else begin
      if (load_abort) begin
        m_rx_valid <= 1'b1;
        m_counts_reg <= 1'b0;
        m_open_reg <= 1'b0;
        abort_pending_reg <= 1'b0;
      end else if (load_beat) begin
        m_rx_valid   <= 1'b1;
        m_counts_reg <= 1'b1;
        m_open_reg   <= beat_open;
      end else if (m_rx_ready) begin
        m_rx_valid <= 1'b0;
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

  reg [1:0] cur_pool;
  reg [7:0] cur_length;
  reg [`RGL_POOLS*4-1:0] hdr_sum;
  reg [`RGL_POOLS*12-1:0] data_sum;

  always @* begin
    cur_pool = open_pool_reg;
    cur_length = open_length_reg;
    hdr_sum = {(`RGL_POOLS * 4) {1'b0}};
    data_sum = {(`RGL_POOLS * 12) {1'b0}};
    for (s = 0; s < SEGMENTS; s = s + 1) begin
      if (cr_seg_valid_reg[s]) begin
        if (cr_start_reg[s] && cr_offset_reg[3*s+:3] == 3'd0) begin
          cur_pool   = cr_pool_reg[2*s+:2];
          cur_length = cr_length_reg[8*s+:8];
        end
        if (cr_end_reg[s]) begin
          hdr_sum[4*cur_pool+:4] = hdr_sum[4*cur_pool+:4] + 4'd1;
          data_sum[12*cur_pool+:12] = data_sum[12*cur_pool+:12] + {4'd0, cur_length} + 12'd1;
        end
        if (cr_start_reg[s] && cr_offset_reg[3*s+:3] != 3'd0) begin
          cur_pool   = cr_pool_reg[2*s+:2];
          cur_length = cr_length_reg[8*s+:8];
        end
      end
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
