// Receive parse R3: the pointer tables 7 and 16 steps on.

`include "rgl_defs.vh"

module rgl_rx_parse_step16 #(
    parameter NODES = 64,  // pointer tables padded to the pointer range
    parameter HW    = 16   // one pointer, two-hot
) (
    input  wire [NODES*HW-1:0] ptr3,
    input  wire [NODES*HW-1:0] ptr4,
    input  wire [NODES*HW-1:0] ptr8,
    output reg  [NODES*HW-1:0] ptr7,
    output reg  [NODES*HW-1:0] ptr16
);

  `include "rgl_rx_parse.vh"

  integer p;

  always @* begin
    for (p = 0; p < NODES; p = p + 1) begin
      ptr7[HW*p+:HW]  = ptr_jump(ptr4, ptr3, p);
      ptr16[HW*p+:HW] = ptr_jump(ptr8, ptr8, p);
    end
  end

endmodule
