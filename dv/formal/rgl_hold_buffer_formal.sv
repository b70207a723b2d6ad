// Formal harness of the hold buffer: a release read returns the slot's last hold write.

module rgl_hold_buffer_formal #(
    parameter WIDTH  = 4,
    parameter SLOTS  = 8,
    parameter SLOT_W = 3
) (
    input wire              clk,
    input wire              rst_n,
    input wire              clear,
    input wire              rd_valid,
    input wire [SLOT_W-1:0] rd_slot,
    input wire              wr_valid,
    input wire [SLOT_W-1:0] wr_slot,
    input wire [ WIDTH-1:0] wr_data
);

  wire             rd_ready;
  wire [WIDTH-1:0] rd_data;

  rgl_hold_buffer #(
      .WIDTH (WIDTH),
      .SLOTS (SLOTS),
      .SLOT_W(SLOT_W)
  ) u_hold (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (clear),
      .rd_ready(rd_ready),
      .rd_valid(rd_valid),
      .rd_slot (rd_slot),
      .rd_data (rd_data),
      .wr_valid(wr_valid),
      .wr_slot (wr_slot),
      .wr_data (wr_data)
  );

  // RESET AT THE START
  reg first_reg = 1'b1;
  always @(posedge clk) first_reg <= 1'b0;

  // SEQUENCER RULES
  // A read is issued only while the buffer is ready, and a slot is never held
  // into and released in one cycle (a hold fills an empty slot, a release
  // reads a full one).
  always @(*) begin
    if (first_reg) assume (!rst_n);
    if (rd_valid) assume (rd_ready);
    if (rd_valid && wr_valid) assume (rd_slot != wr_slot);
  end

  // WATCHED SLOT
  // One slot, chosen freely at the start and then fixed, stands for every slot.
  reg [SLOT_W-1:0] watch_reg;
  always @(posedge clk) watch_reg <= watch_reg;

  reg             known_reg;  // written since reset or clear
  reg [WIDTH-1:0] value_reg;  // its last write
  reg             check_reg;  // a read of it was issued last cycle
  reg [WIDTH-1:0] expect_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      known_reg <= 1'b0;
      check_reg <= 1'b0;
    end else begin
      if (wr_valid && wr_slot == watch_reg) known_reg <= 1'b1;
      check_reg <= rd_valid && rd_slot == watch_reg && known_reg;
    end
    if (wr_valid && wr_slot == watch_reg) value_reg <= wr_data;
    expect_reg <= value_reg;
  end

  // PROPERTY
  always @(*) begin
    if (rst_n && check_reg) begin
      a_read_last_write : assert (rd_data == expect_reg);
    end
  end

endmodule
