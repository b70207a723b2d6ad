// Decode of one 16-word receive beat for the small build's parse: every word as a prefix, with its successor one step on.

`include "rgl_defs.vh"

module rgl_rx_beat_prefix (
    input wire [`RGL_BEAT_BITS-1:0] words,  // R3
    input wire [`RGL_BEAT_W-1:0] beat,
    input wire [`RGL_COUNT_W-1:0] count,
    output reg [4:0] r3_used,  // used words of the beat, 0 to 16
    output reg [`RGL_BEAT_WORDS-1:0] r3_marker,
    output reg [`RGL_BEAT_WORDS-1:0] r3_bad,
    output reg [`RGL_BEAT_WORDS-1:0] r3_short,
    output reg [`RGL_BEAT_WORDS-1:0] r3_below,  // inside the used words
    output reg [`RGL_BEAT_WORDS-1:0] r3_cross,  // successor at or past them
    output reg [`RGL_BEAT_WORDS-1:0] r3_exact,  // successor just past them
    output reg [`RGL_BEAT_WORDS*9-1:0] r3_exit,  // successor past them
    output reg [`RGL_BEAT_WORDS*17-1:0] r3_exit_hot,
    output reg [`RGL_BEAT_WORDS*`RGL_BEAT_WORDS-1:0] r3_ptr1,  // one-hot
    output reg  [              `RGL_BEAT_WORDS*7-1:0] r3_short_end   // prefix d words back opens a packet of d body words
);

  localparam WORDS = `RGL_BEAT_WORDS;
  localparam PW = 4;  // word pointer
  localparam CW = 9;  // carry, 0 to 257 words
  localparam HOT = WORDS + 1;  // one-hot carry, word 16 is the next beat's word 0
  localparam SHORT_WORDS = 7;  // packets below 8 body words

  integer                    p;
  integer                    q;
  integer                    d;

  // DECODE
  // Every word is decoded as if it were a prefix. A successor past the beat
  // makes a node terminal, so the doubling stays inside the beat; the carry
  // across beats is taken from the exits in R4.
  reg     [`RGL_COUNT_W-1:0] r3_flit_used;
  reg     [          CW-1:0] r3_next;
  reg     [          CW-1:0] r3_left;
  reg     [            31:0] r3_word;

  always @* begin
    r3_flit_used = (count > `RGL_PAY_WORDS) ? {`RGL_COUNT_W{1'b0}} : count;
    if (r3_flit_used[5:4] > beat) begin
      r3_used = 5'd16;
    end else if (r3_flit_used[5:4] == beat) begin
      r3_used = {1'b0, r3_flit_used[3:0]};
    end else begin
      r3_used = 5'd0;
    end

    for (p = 0; p < WORDS; p = p + 1) begin
      r3_word = words[32*p+:32];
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

    for (p = 0; p < WORDS; p = p + 1) begin
      for (d = 1; d <= SHORT_WORDS; d = d + 1) begin
        if (p >= d) begin
          r3_short_end[SHORT_WORDS*p+d-1] = words[32*(p-d)+`RGL_PFX_MARK] &&
              (words[32*(p-d)+:`RGL_LEN_W] == d[`RGL_LEN_W-1:0] - 1'b1);
        end else begin
          r3_short_end[SHORT_WORDS*p+d-1] = 1'b0;
        end
      end
    end
  end

endmodule
