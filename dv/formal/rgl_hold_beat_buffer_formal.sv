// Formal harness of the small build's hold buffer: a release read of a beat returns its last hold write.

`include "rgl_defs.vh"

module rgl_hold_beat_buffer_formal #(
    parameter WIDTH     = 2,
    parameter SLOT_W    = 2,
    parameter BANK_ROWS = 16
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   clear,
    input wire                   rd_valid,
    input wire [     SLOT_W-1:0] rd_slot,
    input wire [`RGL_BEAT_W-1:0] rd_beat,
    input wire                   wr_valid,
    input wire [     SLOT_W-1:0] wr_slot,
    input wire [`RGL_BEAT_W-1:0] wr_beat,
    input wire [      WIDTH-1:0] wr_data
);

  localparam BEAT_W = `RGL_BEAT_W;
  localparam [BEAT_W-1:0] LAST = {BEAT_W{1'b1}};

  wire             rd_ready;
  wire [WIDTH-1:0] rd_data;

  rgl_hold_beat_buffer #(
      .WIDTH    (WIDTH),
      .SLOT_W   (SLOT_W),
      .BANK_ROWS(BANK_ROWS)
  ) u_hold (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (clear),
      .rd_ready(rd_ready),
      .rd_valid(rd_valid),
      .rd_slot (rd_slot),
      .rd_beat (rd_beat),
      .rd_data (rd_data),
      .wr_valid(wr_valid),
      .wr_slot (wr_slot),
      .wr_beat (wr_beat),
      .wr_data (wr_data)
  );

  // BURSTS AS THE SEQUENCER SEES THEM
  // A read or a write covers beats from its first up to beat 3, one a cycle.
  reg              rd_more_reg;
  reg [SLOT_W-1:0] rd_slot_reg;
  reg [BEAT_W-1:0] rd_beat_reg;
  reg              wr_more_reg;
  reg [SLOT_W-1:0] wr_slot_reg;
  reg [BEAT_W-1:0] wr_beat_reg;

  wire rd_now = rd_valid | rd_more_reg;
  wire [SLOT_W-1:0] rd_now_slot = rd_more_reg ? rd_slot_reg : rd_slot;
  wire [BEAT_W-1:0] rd_now_beat = rd_more_reg ? rd_beat_reg : rd_beat;
  wire wr_now = wr_valid | wr_more_reg;
  wire [SLOT_W-1:0] wr_now_slot = wr_more_reg ? wr_slot_reg : wr_slot;
  wire [BEAT_W-1:0] wr_now_beat = wr_more_reg ? wr_beat_reg : wr_beat;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      rd_more_reg <= 1'b0;
      wr_more_reg <= 1'b0;
    end else begin
      if (rd_now) rd_more_reg <= rd_now_beat != LAST;
      if (wr_now) wr_more_reg <= wr_now_beat != LAST;
    end
    rd_slot_reg <= rd_now_slot;
    rd_beat_reg <= rd_now_beat + 1'b1;
    wr_slot_reg <= wr_now_slot;
    wr_beat_reg <= wr_now_beat + 1'b1;
  end

  // RESET AT THE START
  reg first_reg = 1'b1;
  always @(posedge clk) first_reg <= 1'b0;

  // SEQUENCER RULES
  // A read starts only while the buffer is ready and a write only after the previous one. A
  // hold fills an empty slot and a release empties a full one, so a slot is written again only
  // after a release of it has started. Reads and writes start an odd number of cycles apart
  // when their bursts overlap, as the sequencer's release phase makes them.
  reg [(1<<SLOT_W)-1:0] full_reg;
  reg [2:0] rd_since_reg;  // cycles since the last read start, saturated
  reg [2:0] wr_since_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      full_reg <= {(1 << SLOT_W) {1'b0}};
      rd_since_reg <= 3'd7;
      wr_since_reg <= 3'd7;
    end else begin
      if (rd_valid) full_reg[rd_slot] <= 1'b0;
      if (wr_valid) full_reg[wr_slot] <= 1'b1;
      rd_since_reg <= rd_valid ? 3'd1 : (rd_since_reg == 3'd7 ? 3'd7 : rd_since_reg + 3'd1);
      wr_since_reg <= wr_valid ? 3'd1 : (wr_since_reg == 3'd7 ? 3'd7 : wr_since_reg + 3'd1);
    end
  end

  always @(*) begin
    if (first_reg) assume (!rst_n);
    // every window starts at beat 0, as the FEC presents it
    if (rd_valid) assume (rd_ready && full_reg[rd_slot] && !wr_valid && wr_since_reg != 3'd2 &&
                          rd_beat == 2'd0);
    if (wr_valid) assume (!wr_more_reg && !full_reg[wr_slot] && rd_since_reg != 3'd2 &&
                          wr_beat == 2'd0);
  end

  // WATCHED BEAT
  // One beat of one slot, chosen freely at the start and then fixed, stands for every row.
  reg [SLOT_W-1:0] watch_slot_reg;
  reg [BEAT_W-1:0] watch_beat_reg;
  always @(posedge clk) begin
    watch_slot_reg <= watch_slot_reg;
    watch_beat_reg <= watch_beat_reg;
  end

  // A read returns the beat's last write presented before the read. A hold into the slot
  // after its release has started presents each beat after the release has read it.
  wire wr_watched = wr_now && wr_now_slot == watch_slot_reg && wr_now_beat == watch_beat_reg;
  wire rd_watched = rd_now && rd_now_slot == watch_slot_reg && rd_now_beat == watch_beat_reg;

  reg             known_reg;  // written since reset or clear
  reg [WIDTH-1:0] value_reg;  // its last write before this cycle
  reg             check_reg;  // it was read last cycle
  reg [WIDTH-1:0] expect_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      known_reg <= 1'b0;
      check_reg <= 1'b0;
    end else begin
      if (wr_watched) known_reg <= 1'b1;
      check_reg <= rd_watched && known_reg;
    end
    if (wr_watched) value_reg <= wr_data;
    expect_reg <= value_reg;
  end

  // PROPERTY
  always @(*) begin
    if (rst_n && check_reg) begin
      a_read_last_write : assert (rd_data == expect_reg);
    end
  end

endmodule
