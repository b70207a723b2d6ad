// Receive segment formatter, m_rx output register, abort and credit release.

`include "rgl_defs.vh"

module rgl_rx_format #(
    parameter LANES = 16,
    parameter NSRC  = 72,
    parameter WORDS = 59   // words of a bypass flit or beat
) (
    input  wire                               clk,
    input  wire                               rst_n,
    input  wire                               link_active,
    input  wire                               link_reset,
    // R5 flit or beat for the bypass
    input  wire                               byp_valid,
    input  wire [               WORDS*32-1:0] byp_words,
    input  wire [                  WORDS-1:0] byp_skip,
    input  wire [                2*WORDS-1:0] byp_tag,
    input  wire [                  WORDS-1:0] byp_add,
    input  wire [                  WORDS-1:0] byp_round,
    // ring window
    input  wire                               ring_empty,
    input  wire [                   NSRC-1:0] src_present,
    input  wire [                   NSRC-1:0] src_live,
    input  wire [                NSRC*32-1:0] src_words,
    input  wire [                 NSRC*2-1:0] src_tag,
    input  wire [                   NSRC-1:0] src_add,
    input  wire [                   NSRC-1:0] src_round,
    output wire                               take,            // the whole merged source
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
    output wire [           `RGL_POOLS*4-1:0] ret_hdr,
    output wire [          `RGL_POOLS*12-1:0] ret_data
);

  localparam SEGMENTS = LANES / 2;
  localparam SLOTS = SEGMENTS * `RGL_SEG_WORDS;
  localparam LEVELS = $clog2(NSRC);

  localparam TAG_LAST = 2'd1;
  localparam TAG_PREFIX = 2'd2;
  localparam TAG_LAST_SHORT = 2'd3;

  integer               i;
  integer               s;
  integer               lvl;

  // SOURCE SELECT: rest of a flit, beat or chunk, then the ring, then the arrival
  // Each entry gets its own select of the source that holds a live word, so
  // the two source flags drive one gate per entry and not every data bit.
  reg                   hold_valid_reg;
  reg     [NSRC*32-1:0] hold_words_reg;
  reg     [   NSRC-1:0] hold_void_reg;  // padding or past the chunk
  reg     [   NSRC-1:0] hold_fits_reg;  // fit on its own, before the run
  reg                   hold_load_reg;  // a beat could load
  reg     [ 2*NSRC-1:0] hold_tag_reg;
  reg     [   NSRC-1:0] hold_add_reg;
  reg     [   NSRC-1:0] hold_round_reg;
  wire                  bypass = !hold_valid_reg && ring_empty;
  wire                  from_ring = !hold_valid_reg && !ring_empty;
  reg     [   NSRC-1:0] hold_live;
  reg     [   NSRC-1:0] byp_live;
  reg     [   NSRC-1:0] ring_live;
  reg     [   NSRC-1:0] ent_live;  // present and not skipped
  reg     [NSRC*32-1:0] ent_word;
  reg     [   NSRC-1:0] ent_present;
  reg     [   NSRC-1:0] ent_skip;
  reg     [   NSRC-1:0] ent_prefix;
  reg     [   NSRC-1:0] ent_body;
  reg     [   NSRC-1:0] ent_last;
  reg     [ 2*NSRC-1:0] ent_tags;
  reg     [        1:0] ent_tag;
  reg     [   NSRC-1:0] scan_add;  // takes a slot
  reg     [   NSRC-1:0] scan_round;  // rounds up to a segment after the slot

  // Entries taken in the last cycle, a leading run formed here from the
  // registered fits. The hold register reads it a cycle after the scan, at
  // the start of a cycle, to keep the run out of the scan's path.
  reg     [   NSRC-1:0] was_taken;
  reg     [   NSRC-1:0] hold_skip;  // taken, padding or past the chunk

  always @* begin
    was_taken = hold_fits_reg;
    for (lvl = 0; lvl < LEVELS; lvl = lvl + 1) begin
      for (i = NSRC - 1; i >= (1 << lvl); i = i - 1) begin
        was_taken[i] = was_taken[i] && was_taken[i-(1<<lvl)];
      end
    end
    was_taken = was_taken & {NSRC{hold_load_reg}};
    hold_skip = hold_void_reg | was_taken;
  end

  always @* begin
    for (i = 0; i < NSRC; i = i + 1) begin
      ring_live[i] = from_ring && src_live[i];
      hold_live[i] = hold_valid_reg && !hold_skip[i];
      if (i < WORDS) begin
        byp_live[i] = bypass && byp_valid && !byp_skip[i%WORDS];
        ent_word[32*i+:32] = ({32{hold_live[i]}} & hold_words_reg[32*i+:32]) |
            ({32{byp_live[i]}} & byp_words[32*(i%WORDS)+:32]) |
            ({32{ring_live[i]}} & src_words[32*i+:32]);
        ent_tag = ({2{hold_live[i]}} & hold_tag_reg[2*i+:2]) |
            ({2{byp_live[i]}} & byp_tag[2*(i%WORDS)+:2]) | ({2{ring_live[i]}} & src_tag[2*i+:2]);
        scan_add[i] = (hold_live[i] && hold_add_reg[i]) || (byp_live[i] && byp_add[i%WORDS]) ||
            (ring_live[i] && src_add[i]);
        scan_round[i] = (hold_live[i] && hold_round_reg[i]) ||
            (byp_live[i] && byp_round[i%WORDS]) || (ring_live[i] && src_round[i]);
        ent_present[i] = hold_valid_reg || (bypass && byp_valid) || (from_ring && src_present[i]);
      end else begin
        byp_live[i] = 1'b0;
        ent_word[32*i+:32] = ({32{hold_live[i]}} & hold_words_reg[32*i+:32]) |
            ({32{ring_live[i]}} & src_words[32*i+:32]);
        ent_tag = ({2{hold_live[i]}} & hold_tag_reg[2*i+:2]) | ({2{ring_live[i]}} & src_tag[2*i+:2]);
        scan_add[i] = (hold_live[i] && hold_add_reg[i]) || (ring_live[i] && src_add[i]);
        scan_round[i] = (hold_live[i] && hold_round_reg[i]) || (ring_live[i] && src_round[i]);
        ent_present[i] = hold_valid_reg || (from_ring && src_present[i]);
      end
      ent_live[i] = hold_live[i] || byp_live[i] || ring_live[i];
      ent_skip[i] = !ent_live[i];
      ent_tags[2*i+:2] = ent_tag;
      ent_prefix[i] = ent_live[i] && (ent_tag == TAG_PREFIX);
      ent_body[i] = ent_live[i] && (ent_tag != TAG_PREFIX);
      ent_last[i] = ent_body[i] && (ent_tag == TAG_LAST || ent_tag == TAG_LAST_SHORT);
    end
  end

  // SLOT SCAN of the chosen source
  wire [       NSRC*8-1:0] ent_wrd;
  wire [NSRC*SEGMENTS-1:0] ent_seg;
  wire [       NSRC*8-1:0] aft_wrd;
  wire [NSRC*SEGMENTS-1:0] aft_seg;
  wire [         NSRC-1:0] pos_in;
  // read by the scan's own fit run only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [         NSRC-1:0] apos_in;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [         NSRC-1:0] fits;
  wire                     rest;

  rgl_rx_slot_scan #(
      .SEGMENTS(SEGMENTS),
      .NSRC    (NSRC)
  ) u_scan (
      .scan_add   (scan_add),
      .scan_round (scan_round),
      .ent_present(ent_present),
      .ent_live   (ent_live),
      .ent_prefix (ent_prefix),
      .ent_body   (ent_body),
      .ent_wrd    (ent_wrd),
      .ent_seg    (ent_seg),
      .aft_wrd    (aft_wrd),
      .aft_seg    (aft_seg),
      .pos_in     (pos_in),
      .apos_in    (apos_in),
      .fits       (fits),
      .rest       (rest)
  );

  // LOAD
  reg abort_pending_reg;
  // Gated so that no beat is offered in the cycle reset is first seen.
  reg valid_reg;
  assign m_rx_valid = rst_n & valid_reg;

  wire can_load = (!m_rx_valid || m_rx_ready) && !abort_pending_reg && link_active && !link_reset;

  // a start shows only with its first body word in the same beat
  reg [NSRC-1:0] body_follows;

  always @* begin
    for (i = 0; i < NSRC; i = i + 1) begin
      body_follows[i] = (i + 1 < NSRC) ? (scan_add[(i+1)%NSRC] && pos_in[(i+1)%NSRC]) : 1'b0;
    end
  end

  // A load takes a live entry exactly when the first live entry and all
  // before it are present, because a present first live entry always fits.
  reg [NSRC-1:0] present_run;
  reg            takes_live;

  always @* begin
    present_run = ent_present;
    for (lvl = 0; lvl < LEVELS; lvl = lvl + 1) begin
      for (i = NSRC - 1; i >= (1 << lvl); i = i - 1) begin
        present_run[i] = present_run[i] && present_run[i-(1<<lvl)];
      end
    end
    takes_live = can_load && (|(present_run & ent_live));
  end

  // PENDING START, a prefix taken as the beat's last entry
  // The prefix is found a cycle late among the entries taken, and its
  // fields are read then from the hold register, which holds the entry's
  // word at the same index whether it loaded the source or was the source.
  // They are kept in pend_*_reg from the next cycle on.
  reg [NSRC-1:0] hold_start_reg;  // a prefix whose first body word does not follow
  reg            pend_rest_reg;  // pending from before the last cycle
  reg [     7:0] pend_length_reg;
  reg [     1:0] pend_class_reg;
  reg [     1:0] pend_pool_reg;
  reg [NSRC-1:0] pend_pick;
  reg            pend_new;
  reg [     7:0] new_length;
  reg [     1:0] new_class;
  reg            new_shared;
  reg            pend;
  reg [     7:0] pend_length;
  reg [     1:0] pend_class;
  reg [     1:0] pend_pool;

  always @* begin
    pend_pick  = was_taken & hold_start_reg;
    pend_new   = |pend_pick;
    new_length = 8'd0;
    new_class  = 2'd0;
    new_shared = 1'b0;
    for (i = 0; i < NSRC; i = i + 1) begin
      if (pend_pick[i]) begin
        new_length = new_length | hold_words_reg[32*i+:8];
        new_class  = new_class | hold_words_reg[32*i+29+:2];
        new_shared = new_shared | hold_words_reg[32*i+`RGL_PFX_POOL];
      end
    end
    pend = pend_new || pend_rest_reg;
    if (pend_new) begin
      pend_length = new_length;
      pend_class  = new_class;
      pend_pool   = new_shared ? `RGL_POOL_SHARED : new_class;
    end else begin
      pend_length = pend_length_reg;
      pend_class  = pend_class_reg;
      pend_pool   = pend_pool_reg;
    end
  end

  // a load that takes a live entry ends the start or makes a new one
  always @(posedge clk) begin
    if (!rst_n) begin
      pend_rest_reg <= 1'b0;
    end else if (link_reset) begin
      pend_rest_reg <= 1'b0;
    end else begin
      pend_rest_reg <= pend && !takes_live;
    end
  end

  always @(posedge clk) begin
    pend_length_reg <= pend_length;
    pend_class_reg  <= pend_class;
    pend_pool_reg   <= pend_pool;
  end

  // RING TAKE, the whole merged source whenever the ring is the source and a beat can load
  assign take = from_ring && can_load;
  assign wr_valid = byp_valid && !bypass && link_active && !link_reset;

  // HOLD UPDATE, what did not fit of the source taken
  // Some live entry is left exactly when rest is set, and the flags of
  // taken entries need no clear because hold_skip masks them.
  always @(posedge clk) begin
    if (!rst_n) begin
      hold_valid_reg <= 1'b0;
    end else if (link_reset) begin
      hold_valid_reg <= 1'b0;
    end else if (hold_valid_reg || (bypass && byp_valid) || take) begin
      hold_valid_reg <= can_load ? rest : (|ent_live);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_load_reg <= 1'b0;
    end else begin
      hold_load_reg <= can_load;
    end
  end

  always @(posedge clk) begin
    hold_void_reg  <= ent_skip;
    hold_fits_reg  <= fits;
    hold_start_reg <= ent_prefix & ~body_follows;
    hold_add_reg   <= scan_add;
    hold_round_reg <= scan_round;
    if (!hold_valid_reg) begin
      hold_words_reg <= ent_word;
      hold_tag_reg   <= ent_tags;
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
    if (pend && slot_used[0]) begin
      seg_start[0] = 1'b1;
      seg_length[7:0] = pend_length;
      seg_class[1:0] = pend_class;
      seg_pool[1:0] = pend_pool;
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
  // Whether the last body word so far leaves a packet open is scanned from
  // the source alone, beside the position scans; the beat edge only picks it.
  reg            m_open_reg;
  reg            beat_open;
  reg            beat_any;
  reg [NSRC-1:0] body_seen  [0:LEVELS];  // a body word up to here
  reg [NSRC-1:0] body_open  [0:LEVELS];  // and the last one is not a packet's last

  always @* begin
    for (i = 0; i < NSRC; i = i + 1) begin
      body_seen[0][i] = scan_add[i];
      body_open[0][i] = scan_add[i] && !ent_last[i];
    end
    for (lvl = 0; lvl < LEVELS; lvl = lvl + 1) begin
      for (i = 0; i < NSRC; i = i + 1) begin
        if (i >= (1 << lvl) && !body_seen[lvl][i]) begin
          body_seen[lvl+1][i] = body_seen[lvl][i-(1<<lvl)];
          body_open[lvl+1][i] = body_open[lvl][i-(1<<lvl)];
        end else begin
          body_seen[lvl+1][i] = body_seen[lvl][i];
          body_open[lvl+1][i] = body_open[lvl][i];
        end
      end
    end
    // the first entry that takes a slot is at word 0 of segment 0
    beat_any  = |scan_add;
    beat_open = pos_in[NSRC-1] && body_open[LEVELS][NSRC-1];
    for (i = 0; i < NSRC; i = i + 1) begin
      // the beat ends before entry i
      if (i > 0 && pos_in[(i+NSRC-1)%NSRC] && !pos_in[i] && body_open[LEVELS][(i+NSRC-1)%NSRC]) begin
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

  // CREDIT RELEASE, in the cycle a beat leaves
  rgl_rx_credit #(
      .SEGMENTS(SEGMENTS)
  ) u_credit (
      .clk       (clk),
      .link_reset(link_reset),
      .beat_done (m_rx_valid && m_rx_ready && m_counts_reg),
      .seg_valid (m_rx_seg_valid),
      .seg_start (m_rx_start),
      .seg_end   (m_rx_end),
      .seg_offset(m_rx_offset),
      .seg_pool  (m_pool_reg),
      .seg_length(m_rx_length),
      .ret_hdr   (ret_hdr),
      .ret_data  (ret_data)
  );


endmodule
