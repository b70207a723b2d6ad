// One doubling step of the small build's beat parse: pointers twice as far on, and the nodes reached on the way.

`include "rgl_defs.vh"

module rgl_rx_beat_double (
    input  wire [`RGL_BEAT_WORDS*`RGL_BEAT_WORDS-1:0] ptr,         // one-hot, one row per node
    input  wire [`RGL_BEAT_WORDS*`RGL_BEAT_WORDS-1:0] reach,       // nodes up to ptr's steps on
    output reg  [`RGL_BEAT_WORDS*`RGL_BEAT_WORDS-1:0] ptr_twice,
    output reg  [`RGL_BEAT_WORDS*`RGL_BEAT_WORDS-1:0] reach_twice
);

  localparam WORDS = `RGL_BEAT_WORDS;
  localparam TW = WORDS * WORDS;  // one one-hot table

  integer p;

  `include "rgl_rx_beat.vh"

  always @* begin
    for (p = 0; p < WORDS; p = p + 1) begin
      ptr_twice[WORDS*p+:WORDS]   = row_union(ptr, ptr[WORDS*p+:WORDS]);
      reach_twice[WORDS*p+:WORDS] = reach[WORDS*p+:WORDS] | row_union(reach, ptr[WORDS*p+:WORDS]);
    end
  end

endmodule
