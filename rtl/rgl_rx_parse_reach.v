// Reach rows of the receive parse: the nodes each node reaches in 0 to 7 steps.

`include "rgl_defs.vh"

module rgl_rx_parse_reach #(
    parameter NODES = 64,  // pointer tables padded to the pointer range
    parameter HW    = 16   // one pointer, two-hot
) (
    input  wire [ NODES*HW*7-1:0] steps,  // pointer tables 1 to 7 steps on
    output reg  [NODES*NODES-1:0] reach   // one row per node
);

  `include "rgl_rx_parse.vh"

  integer p;
  integer q;
  integer k;

  // Rows are upper triangular, as successors never point backwards.
  always @* begin
    for (p = 0; p < NODES; p = p + 1) begin
      for (q = 0; q < NODES; q = q + 1) begin
        reach[NODES*p+q] = q == p;
        if (q > p) begin
          for (k = 0; k < 7; k = k + 1) begin
            if (steps[HTW*k+HW*p+8+q/8] && steps[HTW*k+HW*p+q%8]) begin
              reach[NODES*p+q] = 1'b1;
            end
          end
        end
      end
    end
  end

endmodule
