// Receive prefix parse of the small build, one 16-word beat a cycle with the carry walked from beat to beat.

`include "rgl_defs.vh"

module rgl_rx_beat_parse (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         link_active,
    input  wire                         link_reset,
    input  wire                         in_valid,     // R2 + b
    input  wire [      `RGL_BEAT_W-1:0] in_beat,
    input  wire [   `RGL_BEAT_BITS-1:0] in_words,
    input  wire [     `RGL_COUNT_W-1:0] in_count,
    input  wire                         in_deliver,   // R4, for the flit whose beat 0 came in R2
    output reg                          out_valid,    // R5 + b, delivered beat
    output reg  [   `RGL_BEAT_BITS-1:0] out_words,
    output reg  [  `RGL_BEAT_WORDS-1:0] out_skip,
    output reg  [2*`RGL_BEAT_WORDS-1:0] out_tag,
    output reg  [  `RGL_BEAT_WORDS-1:0] out_add,      // takes a client slot, delivered beat
    output reg  [  `RGL_BEAT_WORDS-1:0] out_round,    // rounds up to a segment
    output reg                          ev_protocol   // one per flit
);

  localparam WORDS = `RGL_BEAT_WORDS;
  localparam PW = 4;  // word pointer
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

  // TABLE LOOKUP, the union of the rows that a one-hot set selects
  function [WORDS-1:0] row_union;
    input [TW-1:0] table_rows;
    input [WORDS-1:0] select;
    integer entry;
    begin
      row_union = {WORDS{1'b0}};
      for (entry = 0; entry < WORDS; entry = entry + 1) begin
        if (select[entry]) begin
          row_union = row_union | table_rows[WORDS*entry+:WORDS];
        end
      end
    end
  endfunction

  // R2 REGISTERS
  reg                      r3_valid_reg;
  reg [   `RGL_BEAT_W-1:0] r3_beat_reg;
  reg [`RGL_BEAT_BITS-1:0] r3_words_reg;
  reg [  `RGL_COUNT_W-1:0] r3_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      r3_valid_reg <= 1'b0;
    end else begin
      r3_valid_reg <= in_valid && link_active && !link_reset;
    end
  end

  always @(posedge clk) begin
    r3_beat_reg  <= in_beat;
    r3_words_reg <= in_words;
    r3_count_reg <= in_count;
  end

  // R3 DECODE
  // Every word is decoded as if it were a prefix. A successor past the beat
  // makes a node terminal, so the doubling stays inside the beat; the carry
  // across beats is taken from the exits in R4.
  reg [     `RGL_COUNT_W-1:0] r3_flit_used;
  reg [                  4:0] r3_used;  // used words of this beat, 0 to 16
  reg [            WORDS-1:0] r3_marker;
  reg [            WORDS-1:0] r3_bad;
  reg [            WORDS-1:0] r3_short;
  reg [            WORDS-1:0] r3_below;  // inside the used words
  reg [            WORDS-1:0] r3_cross;  // successor at or past the used words
  reg [            WORDS-1:0] r3_exact;  // successor just past the used words
  reg [         WORDS*CW-1:0] r3_exit;
  reg [        WORDS*HOT-1:0] r3_exit_hot;
  reg [               CW-1:0] r3_next;
  reg [               CW-1:0] r3_left;
  reg [                 31:0] r3_word;
  reg [               TW-1:0] r3_ptr1;
  reg [               TW-1:0] r3_ptr2;
  reg [               TW-1:0] r3_ptr4;
  reg [               TW-1:0] r3_ptr8;
  reg [               TW-1:0] r3_reach1;  // nodes up to 1 step on, itself included
  reg [               TW-1:0] r3_reach2;
  reg [               TW-1:0] r3_reach4;
  reg [               TW-1:0] r3_reach8;
  reg [WORDS*SHORT_WORDS-1:0] r3_short_end;  // prefix d words back opens a packet of d body words

  always @* begin
    r3_flit_used = (r3_count_reg > `RGL_PAY_WORDS) ? {`RGL_COUNT_W{1'b0}} : r3_count_reg;
    if (r3_flit_used[5:4] > r3_beat_reg) begin
      r3_used = 5'd16;
    end else if (r3_flit_used[5:4] == r3_beat_reg) begin
      r3_used = {1'b0, r3_flit_used[3:0]};
    end else begin
      r3_used = 5'd0;
    end

    for (p = 0; p < WORDS; p = p + 1) begin
      r3_word = r3_words_reg[32*p+:32];
      r3_marker[p] = r3_word[`RGL_PFX_MARK];
      r3_bad[p] = r3_word[`RGL_PFX_MARK] ? (r3_word[`RGL_PFX_CLASS] == 2'd3) : (r3_word != 32'd0);
      r3_short[p] = r3_word[`RGL_PFX_MARK] && (r3_word[`RGL_PFX_LEN] < SHORT_WORDS);
      r3_next = r3_word[`RGL_PFX_MARK] ? (p[CW-1:0] + {1'b0, r3_word[`RGL_PFX_LEN]} + 9'd2) :
          (p[CW-1:0] + 9'd1);
      r3_left = r3_next - {4'd0, r3_used};
      // terminal nodes point at themselves
      for (q = 0; q < WORDS; q = q + 1) begin
        if (r3_next < WORDS) begin
          r3_ptr1[WORDS*p+q] = r3_next[PW-1:0] == q[PW-1:0];
        end else begin
          r3_ptr1[WORDS*p+q] = q == p;
        end
      end
      r3_below[p] = p < r3_used;
      r3_cross[p] = r3_next >= {4'd0, r3_used};
      r3_exact[p] = r3_next == {4'd0, r3_used};
      r3_exit[CW*p+:CW] = r3_left;
      for (q = 0; q < HOT; q = q + 1) begin
        r3_exit_hot[HOT*p+q] = r3_left == q[CW-1:0];
      end
    end

    // doubling, with the set of nodes each one reaches
    for (p = 0; p < WORDS; p = p + 1) begin
      r3_reach1[WORDS*p+:WORDS] = r3_ptr1[WORDS*p+:WORDS];
      r3_reach1[WORDS*p+p] = 1'b1;
    end
    for (p = 0; p < WORDS; p = p + 1) begin
      r3_ptr2[WORDS*p+:WORDS] = row_union(r3_ptr1, r3_ptr1[WORDS*p+:WORDS]);
      r3_reach2[WORDS*p+:WORDS] = r3_reach1[WORDS*p+:WORDS] |
          row_union(r3_reach1, r3_ptr1[WORDS*p+:WORDS]);
    end
    for (p = 0; p < WORDS; p = p + 1) begin
      r3_ptr4[WORDS*p+:WORDS] = row_union(r3_ptr2, r3_ptr2[WORDS*p+:WORDS]);
      r3_reach4[WORDS*p+:WORDS] = r3_reach2[WORDS*p+:WORDS] |
          row_union(r3_reach2, r3_ptr2[WORDS*p+:WORDS]);
    end
    for (p = 0; p < WORDS; p = p + 1) begin
      r3_ptr8[WORDS*p+:WORDS] = row_union(r3_ptr4, r3_ptr4[WORDS*p+:WORDS]);
      r3_reach8[WORDS*p+:WORDS] = r3_reach4[WORDS*p+:WORDS] |
          row_union(r3_reach4, r3_ptr4[WORDS*p+:WORDS]);
    end

    for (p = 0; p < WORDS; p = p + 1) begin
      for (d = 1; d <= SHORT_WORDS; d = d + 1) begin
        if (p >= d) begin
          r3_short_end[SHORT_WORDS*p+d-1] = r3_words_reg[32*(p-d)+`RGL_PFX_MARK] &&
              (r3_words_reg[32*(p-d)+:`RGL_LEN_W] == d[`RGL_LEN_W-1:0] - 1'b1);
        end else begin
          r3_short_end[SHORT_WORDS*p+d-1] = 1'b0;
        end
      end
    end
  end

  // R3 REGISTERS
  reg                         r4_valid_reg;
  reg [      `RGL_BEAT_W-1:0] r4_beat_reg;
  reg [   `RGL_BEAT_BITS-1:0] r4_words_reg;
  reg [                  4:0] r4_used_reg;
  reg [            WORDS-1:0] r4_marker_reg;
  reg [            WORDS-1:0] r4_bad_reg;
  reg [            WORDS-1:0] r4_short_reg;
  reg [            WORDS-1:0] r4_below_reg;
  reg [            WORDS-1:0] r4_cross_reg;
  reg [            WORDS-1:0] r4_exact_reg;
  reg [         WORDS*CW-1:0] r4_exit_reg;
  reg [        WORDS*HOT-1:0] r4_exit_hot_reg;
  reg [               TW-1:0] r4_far_reg;  // 8 steps on
  reg [               TW-1:0] r4_reach_reg;  // up to 8 steps on
  reg [WORDS*SHORT_WORDS-1:0] r4_short_end_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      r4_valid_reg <= 1'b0;
    end else begin
      r4_valid_reg <= r3_valid_reg && link_active && !link_reset;
    end
  end

  always @(posedge clk) begin
    r4_beat_reg      <= r3_beat_reg;
    r4_words_reg     <= r3_words_reg;
    r4_used_reg      <= r3_used;
    r4_marker_reg    <= r3_marker;
    r4_bad_reg       <= r3_bad;
    r4_short_reg     <= r3_short;
    r4_below_reg     <= r3_below;
    r4_cross_reg     <= r3_cross;
    r4_exact_reg     <= r3_exact;
    r4_exit_reg      <= r3_exit;
    r4_exit_hot_reg  <= r3_exit_hot;
    r4_far_reg       <= r3_ptr8;
    r4_reach_reg     <= r3_reach8;
    r4_short_end_reg <= r3_short_end;
  end

  // R4 CHAIN FROM THE CARRY
  // Beat 0 takes the deliver decision of its own cycle, and the later beats
  // of the flit take it from a register. A beat that is not delivered leaves
  // the carry as it is.
  reg [     CW-1:0] carry_reg;  // words to the next prefix, from the beat's word 0
  reg [    HOT-1:0] carry_hot_reg;  // carry 0 to 16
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
    r4_deliver = r4_valid_reg && (r4_first ? in_deliver : deliver_reg) && link_active &&
        !link_reset;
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
      if (r4_deliver) begin
        flit_bad_reg <= (flit_bad_reg && !r4_first) || r4_protocol;
      end
      out_valid   <= r4_deliver;
      ev_protocol <= r4_deliver && r4_protocol && (r4_first || !flit_bad_reg);
    end
  end

  // R5 REGISTERS
  always @(posedge clk) begin
    out_words <= r4_words_reg;
    out_skip  <= r4_skip;
    out_tag   <= r4_tag;
    out_add   <= r4_deliver ? r4_add : {WORDS{1'b0}};
    out_round <= r4_round;
  end

endmodule
