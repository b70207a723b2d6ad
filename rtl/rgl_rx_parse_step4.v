// Receive parse R2: the pointer table 4 steps on.

`include "rgl_defs.vh"

module rgl_rx_parse_step4 #(
    parameter NODES = 64,  // pointer tables padded to the pointer range
    parameter HW    = 16   // one pointer, two-hot
) (
    input  wire [NODES*HW-1:0] ptr2,
    output reg  [NODES*HW-1:0] ptr4
);

  `include "rgl_rx_parse.vh"

  integer p;

  always @* begin
    for (p = 0; p < NODES; p = p + 1) begin
      ptr4[HW*p+:HW] = ptr_jump(ptr2, ptr2, p);
    end
  end

endmodule
