// Single-port RAM, behavioral or tiled from platform macros.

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

  localparam MACRO_W = 256;
  localparam TILES = (WIDTH + MACRO_W - 1) / MACRO_W;

`ifdef RGL_USE_MACROS
  localparam USE_MACRO = (WIDTH * DEPTH > 4096) && (DEPTH == 256 || DEPTH == 64);
`else
  localparam USE_MACRO = 0;
`endif

  generate
    if (USE_MACRO) begin : g_macro
      // MACRO TILES
      wire [TILES*MACRO_W-1:0] wide_wdata;
      // the last tile may be partly unused
      /* verilator lint_off UNUSEDSIGNAL */
      wire [TILES*MACRO_W-1:0] wide_rdata;
      /* verilator lint_on UNUSEDSIGNAL */
      assign wide_wdata = {{(TILES * MACRO_W - WIDTH) {1'b0}}, wdata};
      assign rdata = wide_rdata[WIDTH-1:0];
      genvar tile;
      for (tile = 0; tile < TILES; tile = tile + 1) begin : g_tile
        if (DEPTH == 256) begin : g_256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (ce),
              .we_in  (we),
              .addr_in(addr),
              .wd_in  (wide_wdata[tile*MACRO_W+:MACRO_W]),
              .rd_out (wide_rdata[tile*MACRO_W+:MACRO_W])
          );
        end else begin : g_64
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (ce),
              .we_in  (we),
              .addr_in(addr),
              .wd_in  (wide_wdata[tile*MACRO_W+:MACRO_W]),
              .rd_out (wide_rdata[tile*MACRO_W+:MACRO_W])
          );
        end
      end
    end else begin : g_behavioral
      // BEHAVIORAL ARRAY
      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;
      always @(posedge clk) begin
        if (ce && we) begin
          mem_reg[addr] <= wdata;
        end
        if (ce && !we) begin
          rdata_reg <= mem_reg[addr];
        end
      end
      assign rdata = rdata_reg;
    end
  endgenerate

endmodule
