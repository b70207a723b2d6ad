// Decode of one 16-word receive beat for the small build's parse: every word as a prefix, doubled pointers and reach sets, one module a level.

`include "rgl_defs.vh"

module rgl_rx_beat_decode (
    input  wire                                       clk,
    input  wire [                 `RGL_BEAT_BITS-1:0] words,      // R3
    input  wire [                    `RGL_BEAT_W-1:0] beat,
    input  wire [                   `RGL_COUNT_W-1:0] count,
    output reg  [                                4:0] used,       // R4, used words of the beat
    output reg  [                `RGL_BEAT_WORDS-1:0] marker,
    output reg  [                `RGL_BEAT_WORDS-1:0] bad,
    output reg  [                `RGL_BEAT_WORDS-1:0] short,
    output reg  [                `RGL_BEAT_WORDS-1:0] below,      // inside the used words
    output reg  [                `RGL_BEAT_WORDS-1:0] cross_end,  // successor at or past them
    output reg  [                `RGL_BEAT_WORDS-1:0] exact_end,  // successor just past them
    output reg  [              `RGL_BEAT_WORDS*9-1:0] exit,       // successor past them
    output reg  [             `RGL_BEAT_WORDS*17-1:0] exit_hot,
    output reg  [`RGL_BEAT_WORDS*`RGL_BEAT_WORDS-1:0] far,        // 8 steps on
    output reg  [`RGL_BEAT_WORDS*`RGL_BEAT_WORDS-1:0] reach,      // up to 8 steps on
    output reg  [              `RGL_BEAT_WORDS*7-1:0] short_end   // short packet ends
);

  localparam WORDS = `RGL_BEAT_WORDS;
  localparam CW = 9;  // carry, 0 to 257 words
  localparam HOT = WORDS + 1;  // one-hot carry, word 16 is the next beat's word 0
  localparam SHORT_WORDS = 7;  // packets below 8 body words
  localparam TW = WORDS * WORDS;  // one one-hot table

  // R3 LEVELS
  // The decode and each doubling step are modules of their own, and this
  // module holds only the registers, so that the equivalence job of each
  // module holds a single level. The steps to 4 and to 8 are alike but are
  // two modules for that reason.
  wire [                  4:0] r3_used;
  wire [            WORDS-1:0] r3_marker;
  wire [            WORDS-1:0] r3_bad;
  wire [            WORDS-1:0] r3_short;
  wire [            WORDS-1:0] r3_below;
  wire [            WORDS-1:0] r3_cross;
  wire [            WORDS-1:0] r3_exact;
  wire [         WORDS*CW-1:0] r3_exit;
  wire [        WORDS*HOT-1:0] r3_exit_hot;
  wire [               TW-1:0] r3_ptr1;
  wire [               TW-1:0] r3_ptr2;
  wire [               TW-1:0] r3_ptr4;
  wire [               TW-1:0] r3_ptr8;
  wire [               TW-1:0] r3_reach2;
  wire [               TW-1:0] r3_reach4;
  wire [               TW-1:0] r3_reach8;
  wire [WORDS*SHORT_WORDS-1:0] r3_short_end;

  rgl_rx_beat_prefix u_prefix (
      .words       (words),
      .beat        (beat),
      .count       (count),
      .r3_used     (r3_used),
      .r3_marker   (r3_marker),
      .r3_bad      (r3_bad),
      .r3_short    (r3_short),
      .r3_below    (r3_below),
      .r3_cross    (r3_cross),
      .r3_exact    (r3_exact),
      .r3_exit     (r3_exit),
      .r3_exit_hot (r3_exit_hot),
      .r3_ptr1     (r3_ptr1),
      .r3_short_end(r3_short_end)
  );

  rgl_rx_beat_step2 u_step2 (
      .ptr1  (r3_ptr1),
      .ptr2  (r3_ptr2),
      .reach2(r3_reach2)
  );

  rgl_rx_beat_step4 u_step4 (
      .ptr2  (r3_ptr2),
      .reach2(r3_reach2),
      .ptr4  (r3_ptr4),
      .reach4(r3_reach4)
  );

  rgl_rx_beat_step8 u_step8 (
      .ptr4  (r3_ptr4),
      .reach4(r3_reach4),
      .ptr8  (r3_ptr8),
      .reach8(r3_reach8)
  );

  // R4 REGISTERS
  always @(posedge clk) begin
    used      <= r3_used;
    marker    <= r3_marker;
    bad       <= r3_bad;
    short     <= r3_short;
    below     <= r3_below;
    cross_end <= r3_cross;
    exact_end <= r3_exact;
    exit      <= r3_exit;
    exit_hot  <= r3_exit_hot;
    far       <= r3_ptr8;
    reach     <= r3_reach8;
    short_end <= r3_short_end;
  end

endmodule
