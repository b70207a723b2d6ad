// Receive parse R3: the pointer tables 24 and 32 steps on.

`include "rgl_defs.vh"

module rgl_rx_parse_step32 #(
    parameter NODES = 64,  // pointer tables padded to the pointer range
    parameter HW    = 16   // one pointer, two-hot
) (
    input  wire [NODES*HW-1:0] ptr8,
    input  wire [NODES*HW-1:0] ptr16,
    output reg  [NODES*HW-1:0] ptr24,
    output reg  [NODES*HW-1:0] ptr32
);

  `include "rgl_rx_parse.vh"

  integer p;

  always @* begin
    for (p = 0; p < NODES; p = p + 1) begin
      ptr24[HW*p+:HW] = ptr_jump(ptr16, ptr8, p);
      ptr32[HW*p+:HW] = ptr_jump(ptr16, ptr16, p);
    end
  end

endmodule
