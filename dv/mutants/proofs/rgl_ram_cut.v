// The single-port RAM as an empty box, its read data free in each cycle.

module rgl_ram_1rw #(
    parameter WIDTH = 256,
    parameter DEPTH = 256
) (
    input  wire                     clk,
    input  wire                     ce,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);
endmodule
