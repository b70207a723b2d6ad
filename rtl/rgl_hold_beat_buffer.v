// Hold buffer of the small build: four beat rows a slot, two banks by beat parity.

`include "rgl_defs.vh"

module rgl_hold_beat_buffer #(
    parameter WIDTH     = 512,
    parameter SLOT_W    = 6,                // 64 slots
    parameter BANK_ROWS = 256
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // RELEASE READ, beats rd_beat to 3 in consecutive cycles, each one's data the next cycle
    output wire                   rd_ready,
    input  wire                   rd_valid,
    input  wire [     SLOT_W-1:0] rd_slot,
    input  wire [`RGL_BEAT_W-1:0] rd_beat,
    output wire [      WIDTH-1:0] rd_data,

    // HOLD WRITE, beats wr_beat to 3 on wr_data in consecutive cycles from wr_valid
    input wire                   wr_valid,
    input wire [     SLOT_W-1:0] wr_slot,
    input wire [`RGL_BEAT_W-1:0] wr_beat,
    input wire [      WIDTH-1:0] wr_data
);

  // Beats alternate banks within a read and within a write, so a read and a write that start
  // an odd number of cycles apart never meet in a bank. The sequencer starts each release an
  // odd number of cycles after the arrival of any flit whose hold write it can meet.

  localparam BEAT_W = `RGL_BEAT_W;
  localparam integer LAST_BEAT_I = `RGL_BEATS - 1;
  localparam [BEAT_W-1:0] LAST_BEAT = LAST_BEAT_I[BEAT_W-1:0];
  localparam ROW_W = SLOT_W + BEAT_W - 1;
  localparam ADDR_W = $clog2(BANK_ROWS);  // more than ROW_W, the upper rows unused

  // READ BURST
  reg rd_more_reg;  // beats after the first are due
  reg [SLOT_W-1:0] rd_slot_reg;
  reg [BEAT_W-1:0] rd_beat_reg;

  wire rd_now = rd_valid | rd_more_reg;
  wire [SLOT_W-1:0] rd_now_slot = rd_more_reg ? rd_slot_reg : rd_slot;
  wire [BEAT_W-1:0] rd_now_beat = rd_more_reg ? rd_beat_reg : rd_beat;
  wire rd_bank = rd_now_beat[0];
  wire [ROW_W-1:0] rd_row = {rd_now_slot, rd_now_beat[BEAT_W-1:1]};

  always @(posedge clk) begin
    if (!rst_n || clear) rd_more_reg <= 1'b0;
    else if (rd_now) rd_more_reg <= rd_now_beat != LAST_BEAT;
  end

  always @(posedge clk) begin
    if (rd_now) begin
      rd_slot_reg <= rd_now_slot;
      rd_beat_reg <= rd_now_beat + 1'b1;
    end
  end

  assign rd_ready = ~rd_more_reg;

  // WRITE BURST
  reg wr_more_reg;
  reg [SLOT_W-1:0] wr_slot_reg;
  reg [BEAT_W-1:0] wr_beat_reg;

  wire wr_now = wr_valid | wr_more_reg;
  wire [SLOT_W-1:0] wr_now_slot = wr_more_reg ? wr_slot_reg : wr_slot;
  wire [BEAT_W-1:0] wr_now_beat = wr_more_reg ? wr_beat_reg : wr_beat;
  wire wr_bank = wr_now_beat[0];
  wire [ROW_W-1:0] wr_row = {wr_now_slot, wr_now_beat[BEAT_W-1:1]};

  always @(posedge clk) begin
    if (!rst_n || clear) wr_more_reg <= 1'b0;
    else if (wr_now) wr_more_reg <= wr_now_beat != LAST_BEAT;
  end

  always @(posedge clk) begin
    if (wr_now) begin
      wr_slot_reg <= wr_now_slot;
      wr_beat_reg <= wr_now_beat + 1'b1;
    end
  end

  // BANKS
  wire [WIDTH-1:0] bank_rdata[0:1];
  reg last_bank_reg;

  genvar b;
  generate
    for (b = 0; b < 2; b = b + 1) begin : g_bank
      wire bank_rd = rd_now & (rd_bank == b);
      wire bank_wr = wr_now & (wr_bank == b);
      wire [ROW_W-1:0] bank_row = bank_rd ? rd_row : wr_row;

      rgl_ram_1rw #(
          .WIDTH(WIDTH),
          .DEPTH(BANK_ROWS)
      ) u_bank (
          .clk  (clk),
          .ce   (bank_rd | bank_wr),
          .we   (bank_wr & ~bank_rd),
          .addr ({{(ADDR_W - ROW_W) {1'b0}}, bank_row}),
          .wdata(wr_data),
          .rdata(bank_rdata[b])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (rd_now) last_bank_reg <= rd_bank;
  end

  assign rd_data = bank_rdata[last_bank_reg];

endmodule
