// Beat parse doubling, third step: pointers 8 steps on and the nodes up to 8 steps on.

`include "rgl_defs.vh"

module rgl_rx_beat_step8 (
    input  wire [`RGL_BEAT_WORDS*`RGL_BEAT_WORDS-1:0] ptr4,
    input  wire [`RGL_BEAT_WORDS*`RGL_BEAT_WORDS-1:0] reach4,
    output reg  [`RGL_BEAT_WORDS*`RGL_BEAT_WORDS-1:0] ptr8,
    output reg  [`RGL_BEAT_WORDS*`RGL_BEAT_WORDS-1:0] reach8
);

  localparam WORDS = `RGL_BEAT_WORDS;
  localparam TW = WORDS * WORDS;  // one one-hot table

  integer p;

  `include "rgl_rx_beat.vh"

  always @* begin
    for (p = 0; p < WORDS; p = p + 1) begin
      ptr8[WORDS*p+:WORDS]   = row_union(ptr4, ptr4[WORDS*p+:WORDS]);
      reach8[WORDS*p+:WORDS] = reach4[WORDS*p+:WORDS] | row_union(reach4, ptr4[WORDS*p+:WORDS]);
    end
  end

endmodule
