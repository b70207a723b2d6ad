// Beat parse doubling, first step: pointers 2 steps on and the nodes up to 2 steps on, itself included.

`include "rgl_defs.vh"

module rgl_rx_beat_step2 (
    input  wire [`RGL_BEAT_WORDS*`RGL_BEAT_WORDS-1:0] ptr1,
    output reg  [`RGL_BEAT_WORDS*`RGL_BEAT_WORDS-1:0] ptr2,
    output reg  [`RGL_BEAT_WORDS*`RGL_BEAT_WORDS-1:0] reach2
);

  localparam WORDS = `RGL_BEAT_WORDS;
  localparam TW = WORDS * WORDS;  // one one-hot table

  integer          p;
  reg     [TW-1:0] reach1;  // nodes up to 1 step on, itself included

  `include "rgl_rx_beat.vh"

  always @* begin
    for (p = 0; p < WORDS; p = p + 1) begin
      reach1[WORDS*p+:WORDS] = ptr1[WORDS*p+:WORDS];
      reach1[WORDS*p+p] = 1'b1;
    end
    for (p = 0; p < WORDS; p = p + 1) begin
      ptr2[WORDS*p+:WORDS]   = row_union(ptr1, ptr1[WORDS*p+:WORDS]);
      reach2[WORDS*p+:WORDS] = reach1[WORDS*p+:WORDS] | row_union(reach1, ptr1[WORDS*p+:WORDS]);
    end
  end

endmodule
