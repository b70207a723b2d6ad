// Beat parse doubling, second step: pointers 4 steps on and the nodes up to 4 steps on.

`include "rgl_defs.vh"

module rgl_rx_beat_step4 (
    input  wire [`RGL_BEAT_WORDS*`RGL_BEAT_WORDS-1:0] ptr2,
    input  wire [`RGL_BEAT_WORDS*`RGL_BEAT_WORDS-1:0] reach2,
    output reg  [`RGL_BEAT_WORDS*`RGL_BEAT_WORDS-1:0] ptr4,
    output reg  [`RGL_BEAT_WORDS*`RGL_BEAT_WORDS-1:0] reach4
);

  localparam WORDS = `RGL_BEAT_WORDS;
  localparam TW = WORDS * WORDS;  // one one-hot table

  integer p;

  `include "rgl_rx_beat.vh"

  always @* begin
    for (p = 0; p < WORDS; p = p + 1) begin
      ptr4[WORDS*p+:WORDS]   = row_union(ptr2, ptr2[WORDS*p+:WORDS]);
      reach4[WORDS*p+:WORDS] = reach2[WORDS*p+:WORDS] | row_union(reach2, ptr2[WORDS*p+:WORDS]);
    end
  end

endmodule
