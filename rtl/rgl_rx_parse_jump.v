// One lookup of a receive parse pointer table in another, for every node.

`include "rgl_defs.vh"

module rgl_rx_parse_jump #(
    parameter NODES = 64,  // pointer tables padded to the pointer range
    parameter HW    = 16   // one pointer, two-hot
) (
    input  wire [NODES*HW-1:0] outer_ptr,
    input  wire [NODES*HW-1:0] inner_ptr,
    output reg  [NODES*HW-1:0] jump        // outer_ptr[inner_ptr[node]]
);

  `include "rgl_rx_parse.vh"

  integer p;

  always @* begin
    for (p = 0; p < NODES; p = p + 1) begin
      jump[HW*p+:HW] = ptr_jump(outer_ptr, inner_ptr, p);
    end
  end

endmodule
