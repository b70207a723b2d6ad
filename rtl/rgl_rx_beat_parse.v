// Receive prefix parse of the small build, one 16-word beat a cycle with the carry walked from beat to beat.

`include "rgl_defs.vh"

module rgl_rx_beat_parse (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         link_active,
    input  wire                         link_reset,
    input  wire                         in_valid,       // R2 + b
    input  wire [      `RGL_BEAT_W-1:0] in_beat,
    input  wire [   `RGL_BEAT_BITS-1:0] in_words,
    input  wire [     `RGL_COUNT_W-1:0] in_count,
    input  wire                         in_lead_valid,  // R2, with beat 0 of an arrival
    input  wire [      `RGL_BEAT_W-1:0] in_lead_beat,
    input  wire [   `RGL_BEAT_BITS-1:0] in_lead_words,
    input  wire                         in_deliver,     // R4, for the flit whose beat 0 came in R2
    output reg                          out_valid,      // R5 + b, delivered beat
    output reg  [   `RGL_BEAT_BITS-1:0] out_words,
    output reg  [  `RGL_BEAT_WORDS-1:0] out_skip,
    output reg  [2*`RGL_BEAT_WORDS-1:0] out_tag,
    output reg  [  `RGL_BEAT_WORDS-1:0] out_add,        // takes a client slot
    output reg  [  `RGL_BEAT_WORDS-1:0] out_round,      // rounds up to a segment
    output reg                          ev_protocol     // one per flit
);

  localparam WORDS = `RGL_BEAT_WORDS;
  localparam CW = 9;  // carry, 0 to 257 words
  localparam HOT = WORDS + 1;  // one-hot carry, word 16 is the next beat's word 0
  localparam SHORT_WORDS = 7;  // packets below 8 body words
  localparam TW = WORDS * WORDS;  // one one-hot table
  localparam LAST_BEAT = `RGL_BEATS - 1;

  // word tags, shared with the ring and the formatter
  localparam TAG_BODY = 2'd0;
  localparam TAG_LAST = 2'd1;
  localparam TAG_PREFIX = 2'd2;
  localparam TAG_LAST_SHORT = 2'd3;

  integer p;
  integer q;
  integer d;

  `include "rgl_rx_beat.vh"

  // R2 REGISTERS
  reg                      r3_valid_reg;
  reg [   `RGL_BEAT_W-1:0] r3_beat_reg;
  reg [`RGL_BEAT_BITS-1:0] r3_words_reg;
  reg [  `RGL_COUNT_W-1:0] r3_count_reg;
  reg                      r3_lead_valid_reg;
  reg [   `RGL_BEAT_W-1:0] r3_lead_beat_reg;
  reg [`RGL_BEAT_BITS-1:0] r3_lead_words_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      r3_valid_reg <= 1'b0;
      r3_lead_valid_reg <= 1'b0;
    end else begin
      r3_valid_reg <= in_valid && link_active && !link_reset;
      r3_lead_valid_reg <= in_valid && in_lead_valid && (in_beat == {`RGL_BEAT_W{1'b0}}) &&
          link_active && !link_reset;
    end
  end

  always @(posedge clk) begin
    r3_beat_reg       <= in_beat;
    r3_words_reg      <= in_words;
    r3_count_reg      <= in_count;
    r3_lead_beat_reg  <= in_lead_beat;
    r3_lead_words_reg <= in_lead_words;
  end

  // R3 DECODE of the beat, and beside beat 0 of the lead beat
  wire [                  4:0] beat_used;
  wire [            WORDS-1:0] beat_marker;
  wire [            WORDS-1:0] beat_bad;
  wire [            WORDS-1:0] beat_short;
  wire [            WORDS-1:0] beat_below;
  wire [            WORDS-1:0] beat_cross;
  wire [            WORDS-1:0] beat_exact;
  wire [         WORDS*CW-1:0] beat_exit;
  wire [        WORDS*HOT-1:0] beat_exit_hot;
  wire [               TW-1:0] beat_far;
  wire [               TW-1:0] beat_reach;
  wire [WORDS*SHORT_WORDS-1:0] beat_short_end;
  wire [                  4:0] lead_used;
  wire [            WORDS-1:0] lead_marker;
  wire [            WORDS-1:0] lead_bad;
  wire [            WORDS-1:0] lead_short;
  wire [            WORDS-1:0] lead_below;
  wire [            WORDS-1:0] lead_cross;
  wire [            WORDS-1:0] lead_exact;
  wire [         WORDS*CW-1:0] lead_exit;
  wire [        WORDS*HOT-1:0] lead_exit_hot;
  wire [               TW-1:0] lead_far;
  wire [               TW-1:0] lead_reach;
  wire [WORDS*SHORT_WORDS-1:0] lead_short_end;

  rgl_rx_beat_decode u_decode (
      .clk      (clk),
      .words    (r3_words_reg),
      .beat     (r3_beat_reg),
      .count    (r3_count_reg),
      .used     (beat_used),
      .marker   (beat_marker),
      .bad      (beat_bad),
      .short    (beat_short),
      .below    (beat_below),
      .cross_end(beat_cross),
      .exact_end(beat_exact),
      .exit     (beat_exit),
      .exit_hot (beat_exit_hot),
      .far      (beat_far),
      .reach    (beat_reach),
      .short_end(beat_short_end)
  );

  rgl_rx_beat_decode u_lead_decode (
      .clk      (clk),
      .words    (r3_lead_words_reg),
      .beat     (r3_lead_beat_reg),
      .count    (r3_count_reg),
      .used     (lead_used),
      .marker   (lead_marker),
      .bad      (lead_bad),
      .short    (lead_short),
      .below    (lead_below),
      .cross_end(lead_cross),
      .exact_end(lead_exact),
      .exit     (lead_exit),
      .exit_hot (lead_exit_hot),
      .far      (lead_far),
      .reach    (lead_reach),
      .short_end(lead_short_end)
  );

  // R3 REGISTERS
  reg                      r4_valid_reg;
  reg [   `RGL_BEAT_W-1:0] r4_beat_reg;
  reg [`RGL_BEAT_BITS-1:0] r4_words_reg;
  reg                      r4_lead_valid_reg;
  reg [   `RGL_BEAT_W-1:0] r4_lead_beat_reg;
  reg [`RGL_BEAT_BITS-1:0] r4_lead_words_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      r4_valid_reg <= 1'b0;
      r4_lead_valid_reg <= 1'b0;
    end else begin
      r4_valid_reg <= r3_valid_reg && link_active && !link_reset;
      r4_lead_valid_reg <= r3_lead_valid_reg && link_active && !link_reset;
    end
  end

  always @(posedge clk) begin
    r4_beat_reg       <= r3_beat_reg;
    r4_words_reg      <= r3_words_reg;
    r4_lead_beat_reg  <= r3_lead_beat_reg;
    r4_lead_words_reg <= r3_lead_words_reg;
  end

  // CARRY
  reg [               CW-1:0] carry_reg;  // words to the next prefix, from the beat's word 0
  reg [              HOT-1:0] carry_hot_reg;  // carry 0 to 16

  // R4 LEAD
  // With no packet open at the flit's start (carry 0), beats 0 to k - 1 of a
  // flit with lead beat k hold only padding. The lead is then walked in place
  // of beat 0, and the in-order beats up to k are dropped when they come.
  // With a packet open the lead is ignored.
  reg                         skip_reg;  // in-order beats up to skip_beat_reg are dropped
  reg [      `RGL_BEAT_W-1:0] skip_beat_reg;
  reg                         r4_take_lead;
  reg                         r4_skipped;
  reg [                  4:0] r4_used_reg;
  reg [            WORDS-1:0] r4_marker_reg;
  reg [            WORDS-1:0] r4_bad_reg;
  reg [            WORDS-1:0] r4_short_reg;
  reg [            WORDS-1:0] r4_below_reg;
  reg [            WORDS-1:0] r4_cross_reg;
  reg [            WORDS-1:0] r4_exact_reg;
  reg [         WORDS*CW-1:0] r4_exit_reg;
  reg [        WORDS*HOT-1:0] r4_exit_hot_reg;
  reg [               TW-1:0] r4_far_reg;
  reg [               TW-1:0] r4_reach_reg;
  reg [WORDS*SHORT_WORDS-1:0] r4_short_end_reg;
  reg [   `RGL_BEAT_BITS-1:0] r4_shown_words;

  always @* begin
    r4_take_lead = (r4_beat_reg == {`RGL_BEAT_W{1'b0}}) && r4_lead_valid_reg && carry_hot_reg[0];
    r4_skipped = skip_reg && (r4_beat_reg != {`RGL_BEAT_W{1'b0}}) && (r4_beat_reg <= skip_beat_reg);
    if (r4_take_lead) begin
      r4_used_reg      = lead_used;
      r4_marker_reg    = lead_marker;
      r4_bad_reg       = lead_bad;
      r4_short_reg     = lead_short;
      r4_below_reg     = lead_below;
      r4_cross_reg     = lead_cross;
      r4_exact_reg     = lead_exact;
      r4_exit_reg      = lead_exit;
      r4_exit_hot_reg  = lead_exit_hot;
      r4_far_reg       = lead_far;
      r4_reach_reg     = lead_reach;
      r4_short_end_reg = lead_short_end;
      r4_shown_words   = r4_lead_words_reg;
    end else begin
      r4_used_reg      = beat_used;
      r4_marker_reg    = beat_marker;
      r4_bad_reg       = beat_bad;
      r4_short_reg     = beat_short;
      r4_below_reg     = beat_below;
      r4_cross_reg     = beat_cross;
      r4_exact_reg     = beat_exact;
      r4_exit_reg      = beat_exit;
      r4_exit_hot_reg  = beat_exit_hot;
      r4_far_reg       = beat_far;
      r4_reach_reg     = beat_reach;
      r4_short_end_reg = beat_short_end;
      r4_shown_words   = r4_words_reg;
    end
  end

  // R4 CHAIN FROM THE CARRY
  // Beat 0 takes the deliver decision of its own cycle, and the later beats
  // of the flit take it from a register. A beat that is not delivered leaves
  // the carry as it is.
  reg               open_short_reg;
  reg               deliver_reg;  // the flit of the beats after beat 0 is delivered
  reg               flit_bad_reg;  // a protocol error was counted for this flit
  reg               r4_first;
  reg               r4_deliver;
  reg [     CW-1:0] carry_next;
  reg [    HOT-1:0] carry_hot_next;
  reg               open_short_next;
  reg [     CW-1:0] r4_carry_left;  // carry past this beat
  reg               r4_inside;
  reg [  WORDS-1:0] r4_start;
  reg [  WORDS-1:0] r4_start_far;
  reg [  WORDS-1:0] r4_chain;  // prefix and padding positions
  reg [  WORDS-1:0] r4_leave;  // the chain's last node
  reg [     CW-1:0] r4_exit;
  reg [    HOT-1:0] r4_exit_hot;
  reg               r4_exit_short;
  reg               r4_end_zero;  // the beat's used words end on a packet boundary
  reg               r4_next_chain;
  reg               r4_last;
  reg               r4_short_last;
  reg               r4_protocol;
  reg [  WORDS-1:0] r4_skip;
  reg [2*WORDS-1:0] r4_tag;
  reg [  WORDS-1:0] r4_add;
  reg [  WORDS-1:0] r4_round;

  always @* begin
    r4_first = r4_beat_reg == {`RGL_BEAT_W{1'b0}};
    r4_deliver = r4_valid_reg && (r4_first ? in_deliver : deliver_reg) && !r4_skipped &&
        link_active && !link_reset;
    r4_start = carry_hot_reg[WORDS-1:0];
    r4_inside = |(r4_start & r4_below_reg);
    r4_carry_left = carry_reg - {4'd0, r4_used_reg};

    // the start, 8 steps on, and every node up to 8 steps from either
    r4_start_far = r4_start | row_union(r4_far_reg, r4_start);
    r4_chain = row_union(r4_reach_reg, r4_start_far) & r4_below_reg;
    r4_leave = r4_chain & r4_cross_reg;
    r4_exit = {CW{1'b0}};
    r4_exit_hot = {HOT{1'b0}};
    for (p = 0; p < WORDS; p = p + 1) begin
      if (r4_leave[p]) begin
        r4_exit = r4_exit | r4_exit_reg[CW*p+:CW];
        r4_exit_hot = r4_exit_hot | r4_exit_hot_reg[HOT*p+:HOT];
      end
    end
    r4_exit_short = |(r4_leave & r4_short_reg);
    if (r4_inside) begin
      carry_next = r4_exit;
      carry_hot_next = r4_exit_hot;
      open_short_next = r4_exit_short;
      r4_end_zero = |(r4_chain & r4_exact_reg);
    end else begin
      carry_next = r4_carry_left;
      for (q = 0; q < HOT; q = q + 1) begin
        carry_hot_next[q] = r4_carry_left == q[CW-1:0];
      end
      open_short_next = open_short_reg;
      r4_end_zero = carry_reg == {4'd0, r4_used_reg};
    end

    // word tags
    r4_protocol = 1'b0;
    for (p = 0; p < WORDS; p = p + 1) begin
      if (p + 1 < WORDS && r4_below_reg[(p+1)%WORDS]) begin
        r4_next_chain = r4_chain[(p+1)%WORDS];
      end else begin
        r4_next_chain = r4_end_zero;
      end
      r4_last = !r4_chain[p] && r4_next_chain;
      if (carry_hot_reg[p+1]) begin
        r4_short_last = open_short_reg;
      end else begin
        r4_short_last = 1'b0;
        for (d = 1; d <= SHORT_WORDS; d = d + 1) begin
          if (p >= d) begin
            if (r4_chain[p-d] && r4_short_end_reg[SHORT_WORDS*p+d-1]) begin
              r4_short_last = 1'b1;
            end
          end
        end
      end
      r4_skip[p] = !r4_below_reg[p] || (r4_chain[p] && !r4_marker_reg[p]);
      if (r4_chain[p]) begin
        r4_tag[2*p+:2] = TAG_PREFIX;
      end else if (r4_last) begin
        r4_tag[2*p+:2] = r4_short_last ? TAG_LAST_SHORT : TAG_LAST;
      end else begin
        r4_tag[2*p+:2] = TAG_BODY;
      end
      // the formatter's scan inputs, so its first gates need no tag decode
      r4_add[p] = !r4_skip[p] && !r4_chain[p];
      r4_round[p] = !r4_skip[p] && (r4_chain[p] ? (r4_marker_reg[p] && r4_short_reg[p]) :
          (r4_last && r4_short_last));
      if (r4_chain[p] && r4_bad_reg[p]) begin
        r4_protocol = 1'b1;
      end
    end
  end

  // CARRY AND FLIT STATE
  // A link reset drops the rest of a flit whose beats are still being
  // walked: the deliver register clears, so its later beats show nothing
  // and count no event.
  always @(posedge clk) begin
    if (!rst_n) begin
      carry_reg <= {CW{1'b0}};
      carry_hot_reg <= {{(HOT - 1) {1'b0}}, 1'b1};
      open_short_reg <= 1'b0;
      deliver_reg <= 1'b0;
      flit_bad_reg <= 1'b0;
      skip_reg <= 1'b0;
      out_valid <= 1'b0;
      ev_protocol <= 1'b0;
    end else begin
      if (link_reset || !link_active) begin
        carry_reg <= {CW{1'b0}};
        carry_hot_reg <= {{(HOT - 1) {1'b0}}, 1'b1};
        open_short_reg <= 1'b0;
      end else if (r4_deliver) begin
        carry_reg <= carry_next;
        carry_hot_reg <= carry_hot_next;
        open_short_reg <= open_short_next;
      end
      if (link_reset || !link_active) begin
        deliver_reg <= 1'b0;
      end else if (r4_valid_reg && r4_first) begin
        deliver_reg <= r4_deliver;
      end else if (r4_valid_reg && r4_beat_reg == LAST_BEAT[`RGL_BEAT_W-1:0]) begin
        deliver_reg <= 1'b0;
      end
      if (link_reset || !link_active) begin
        skip_reg <= 1'b0;
      end else if (r4_valid_reg && r4_first) begin
        skip_reg <= r4_take_lead;
      end
      if (r4_deliver) begin
        flit_bad_reg <= (flit_bad_reg && !r4_first) || r4_protocol;
      end
      out_valid   <= r4_deliver;
      ev_protocol <= r4_deliver && r4_protocol && (r4_first || !flit_bad_reg);
    end
  end

  always @(posedge clk) begin
    if (r4_valid_reg && r4_first) begin
      skip_beat_reg <= r4_lead_beat_reg;
    end
  end

  // R5 REGISTERS
  // The formatter takes no word of a beat without out_valid, so only the
  // valid bit waits for the late deliver decision.
  always @(posedge clk) begin
    out_words <= r4_shown_words;
    out_skip  <= r4_skip;
    out_tag   <= r4_tag;
    out_add   <= r4_add;
    out_round <= r4_round;
  end

endmodule
