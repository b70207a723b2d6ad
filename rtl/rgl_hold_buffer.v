// Hold buffer of the receive sequencer, two banks by sequence parity.

module rgl_hold_buffer #(
    parameter WIDTH  = 1894,
    parameter SLOTS  = 256,
    parameter SLOT_W = 8
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // RELEASE READ, data the next cycle
    output wire              rd_ready,
    input  wire              rd_valid,
    input  wire [SLOT_W-1:0] rd_slot,
    output wire [ WIDTH-1:0] rd_data,

    // HOLD WRITE
    input wire              wr_valid,
    input wire [SLOT_W-1:0] wr_slot,
    input wire [ WIDTH-1:0] wr_data
);

  // Each bank is one single-port RAM. A hold write that meets a release read
  // of its bank, or the parked write, waits one cycle in the delay register.
  // The parked write always wins its bank the next cycle and a release read
  // of that bank waits, so the register is free again at the end of every
  // cycle. Letting the read win instead loses a write when two holds of one
  // parity follow each other during a release.

  localparam BANK_ROWS = SLOTS;  // macro depth, the upper half is unused

  reg dly_valid_reg;
  reg [SLOT_W-1:0] dly_slot_reg;
  reg [WIDTH-1:0] dly_data_reg;

  wire rd_bank = rd_slot[0];
  wire dly_bank = dly_slot_reg[0];
  wire wr_bank = wr_slot[0];

  assign rd_ready = ~(dly_valid_reg & (dly_bank == rd_bank));

  wire wr_direct = wr_valid & ~(rd_valid & (rd_bank == wr_bank)) &
      ~(dly_valid_reg & (dly_bank == wr_bank));
  wire wr_park = wr_valid & ~wr_direct;

  always @(posedge clk) begin
    if (!rst_n || clear) dly_valid_reg <= 1'b0;
    else dly_valid_reg <= wr_park;
  end

  always @(posedge clk) begin
    if (wr_park) begin
      dly_slot_reg <= wr_slot;
      dly_data_reg <= wr_data;
    end
  end

  // BANKS
  wire [WIDTH-1:0] bank_rdata[0:1];
  reg last_bank_reg;

  genvar b;
  generate
    for (b = 0; b < 2; b = b + 1) begin : g_bank
      wire bank_rd = rd_valid & (rd_bank == b);
      wire bank_dly = dly_valid_reg & (dly_bank == b);
      wire bank_wr = wr_direct & (wr_bank == b);
      wire [SLOT_W-2:0] bank_row = bank_dly ? dly_slot_reg[SLOT_W-1:1] :
          bank_rd ? rd_slot[SLOT_W-1:1] : wr_slot[SLOT_W-1:1];

      rgl_ram_1rw #(
          .WIDTH(WIDTH),
          .DEPTH(BANK_ROWS)
      ) u_bank (
          .clk  (clk),
          .ce   (bank_rd | bank_dly | bank_wr),
          .we   (bank_dly | bank_wr),
          .addr ({1'b0, bank_row}),
          .wdata(bank_dly ? dly_data_reg : wr_data),
          .rdata(bank_rdata[b])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (rd_valid) last_bank_reg <= rd_bank;
  end

  assign rd_data = bank_rdata[last_bank_reg];

endmodule
