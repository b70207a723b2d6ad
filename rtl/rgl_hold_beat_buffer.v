// Hold buffer of the small build: four beat rows a slot, two banks by sequence parity.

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

  // A release read owns its bank for its whole burst, so a hold beat that meets a read of its
  // bank, or a delayed beat landing in its bank, waits in the delay register and is written
  // exactly four cycles later. A release read only starts on a bank with no delayed beat and no
  // hold burst under way, so a delayed beat never meets a read when it lands, one beat enters
  // and one leaves each cycle, and no write is lost. The same rule keeps a release from reading
  // a slot whose hold write has not finished.

  localparam BEAT_W = `RGL_BEAT_W;
  localparam integer LAST_BEAT_I = `RGL_BEATS - 1;
  localparam [BEAT_W-1:0] LAST_BEAT = LAST_BEAT_I[BEAT_W-1:0];
  localparam DELAY = `RGL_BEATS;
  localparam ROW_W = SLOT_W - 1 + BEAT_W;
  localparam ADDR_W = $clog2(BANK_ROWS);  // more than ROW_W, the upper rows unused

  // READ BURST
  reg rd_more_reg;  // beats after the first are due
  reg [SLOT_W-1:0] rd_slot_reg;
  reg [BEAT_W-1:0] rd_beat_reg;

  wire rd_now = rd_valid | rd_more_reg;
  wire [SLOT_W-1:0] rd_now_slot = rd_more_reg ? rd_slot_reg : rd_slot;
  wire [BEAT_W-1:0] rd_now_beat = rd_more_reg ? rd_beat_reg : rd_beat;
  wire rd_bank = rd_now_slot[0];
  wire [ROW_W-1:0] rd_row = {rd_now_slot[SLOT_W-1:1], rd_now_beat};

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

  // WRITE BURST
  reg wr_more_reg;
  reg [SLOT_W-1:0] wr_slot_reg;
  reg [BEAT_W-1:0] wr_beat_reg;

  wire wr_now = wr_valid | wr_more_reg;
  wire [SLOT_W-1:0] wr_now_slot = wr_more_reg ? wr_slot_reg : wr_slot;
  wire [BEAT_W-1:0] wr_now_beat = wr_more_reg ? wr_beat_reg : wr_beat;
  wire wr_bank = wr_now_slot[0];
  wire [ROW_W-1:0] wr_row = {wr_now_slot[SLOT_W-1:1], wr_now_beat};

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

  // DELAY REGISTER
  // Stage DELAY-1 lands in its bank this cycle.
  reg [DELAY-1:0] dly_valid_reg;
  reg [DELAY-1:0] dly_bank_reg;
  reg [ROW_W-1:0] dly_row_reg[0:DELAY-1];
  reg [WIDTH-1:0] dly_data_reg[0:DELAY-1];

  wire land = dly_valid_reg[DELAY-1];
  wire land_bank = dly_bank_reg[DELAY-1];
  wire wr_meets_read = wr_now & rd_now & (rd_bank == wr_bank);
  wire wr_meets_land = wr_now & land & (land_bank == wr_bank);
  wire wr_direct = wr_now & ~wr_meets_read & ~wr_meets_land;
  wire wr_wait = wr_now & ~wr_direct;

  always @(posedge clk) begin
    if (!rst_n || clear) dly_valid_reg <= {DELAY{1'b0}};
    else dly_valid_reg <= {dly_valid_reg[DELAY-2:0], wr_wait};
  end

  integer st;
  always @(posedge clk) begin
    dly_bank_reg <= {dly_bank_reg[DELAY-2:0], wr_bank};
    dly_row_reg[0] <= wr_row;
    dly_data_reg[0] <= wr_data;
    for (st = 1; st < DELAY; st = st + 1) begin
      dly_row_reg[st]  <= dly_row_reg[st-1];
      dly_data_reg[st] <= dly_data_reg[st-1];
    end
  end

  // READ ADMISSION
  wire [DELAY-1:0] dly_in_rd_bank = dly_valid_reg & (rd_slot[0] ? dly_bank_reg : ~dly_bank_reg);
  wire wr_in_rd_bank = wr_more_reg & (wr_slot_reg[0] == rd_slot[0]);

  assign rd_ready = ~rd_more_reg & ~|dly_in_rd_bank & ~wr_in_rd_bank;

  // BANKS
  wire [WIDTH-1:0] bank_rdata[0:1];
  reg last_bank_reg;

  genvar b;
  generate
    for (b = 0; b < 2; b = b + 1) begin : g_bank
      wire bank_rd = rd_now & (rd_bank == b);
      wire bank_land = land & (land_bank == b);
      wire bank_wr = wr_direct & (wr_bank == b);
      wire [ROW_W-1:0] bank_row = bank_land ? dly_row_reg[DELAY-1] : bank_rd ? rd_row : wr_row;

      rgl_ram_1rw #(
          .WIDTH(WIDTH),
          .DEPTH(BANK_ROWS)
      ) u_bank (
          .clk  (clk),
          .ce   (bank_rd | bank_land | bank_wr),
          .we   (bank_land | bank_wr),
          .addr ({{(ADDR_W - ROW_W) {1'b0}}, bank_row}),
          .wdata(bank_land ? dly_data_reg[DELAY-1] : wr_data),
          .rdata(bank_rdata[b])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (rd_now) last_bank_reg <= rd_bank;
  end

  assign rd_data = bank_rdata[last_bank_reg];

endmodule
