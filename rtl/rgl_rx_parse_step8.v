// Receive parse R3: the pointer tables 3, 5, 6 and 8 steps on.

`include "rgl_defs.vh"

module rgl_rx_parse_step8 #(
    parameter NODES = 64,  // pointer tables padded to the pointer range
    parameter HW    = 16   // one pointer, two-hot
) (
    input  wire [NODES*HW-1:0] ptr1,
    input  wire [NODES*HW-1:0] ptr2,
    input  wire [NODES*HW-1:0] ptr4,
    output reg  [NODES*HW-1:0] ptr3,
    output reg  [NODES*HW-1:0] ptr5,
    output reg  [NODES*HW-1:0] ptr6,
    output reg  [NODES*HW-1:0] ptr8
);

  `include "rgl_rx_parse.vh"

  integer p;

  always @* begin
    for (p = 0; p < NODES; p = p + 1) begin
      ptr3[HW*p+:HW] = ptr_jump(ptr2, ptr1, p);
      ptr5[HW*p+:HW] = ptr_jump(ptr4, ptr1, p);
      ptr6[HW*p+:HW] = ptr_jump(ptr4, ptr2, p);
      ptr8[HW*p+:HW] = ptr_jump(ptr4, ptr4, p);
    end
  end

endmodule
