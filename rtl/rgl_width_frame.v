// Transmit flit framing at the width in force, its switch point and the transmit lanes in use.

`include "rgl_defs.vh"

module rgl_width_frame #(
    parameter LANES = 16
) (
    input wire clk,
    input wire rst_n,
    input wire phy_ready,

    // SWITCH POINT
    input  wire                    announcing,
    input  wire [ `RGL_FIDX_W-1:0] announce_index,
    input  wire                    echo_ok,
    input  wire [`RGL_WIDTH_W-1:0] target,
    output wire                    at_switch_point,
    output wire                    switch_now,
    output wire [ `RGL_FIDX_W-1:0] carried_index,

    // TRANSMIT FRAMING, T1
    output wire                    tx_run,
    output wire                    tx_slot_start,
    output wire                    tx_slot_end,
    output wire [             3:0] tx_share,
    output wire [`RGL_WIDTH_W-1:0] tx_width,
    output wire [       LANES-1:0] tx_lanes
);

  localparam integer BEATS_FULL_I = 16 / LANES;
  localparam [4:0] BEATS_FULL = BEATS_FULL_I[4:0];
  localparam FW = `RGL_FIDX_W;
  // Switch point lead of 256 cycles, longer than the specification's 175-cycle round trip,
  // counted in flits of the width in force.
  localparam [FW-1:0] LEAD_CYCLES = 10'd256;
  localparam integer LOG_BEATS_FULL = $clog2(BEATS_FULL_I);

  `include "rgl_width.vh"

  reg run_reg;
  reg [3:0] share_reg;
  reg slot_start_reg;
  reg slot_end_reg;
  reg [`RGL_WIDTH_W-1:0] width_reg;
  reg [FW-1:0] slot_index_reg;
  reg fell_reg;  // phy_ready low in a cycle of the running slot

  // SLOTS
  // Slots start only at a boundary, so a started slot always completes its shares. A slot in
  // which phy_ready was low is followed by at least one idle cycle and a restart at full width
  // and index 0, even if phy_ready has risen again. The striper drops the beats ahead of that
  // idle cycle that would leave after the rise, so the partner frames from the restart.
  wire [4:0] last_share = (BEATS_FULL << width_reg) - 5'd1;
  wire boundary = ~run_reg | ({1'b0, share_reg} == last_share);
  wire resume = phy_ready & ~fell_reg;
  wire [FW-1:0] next_slot_index = run_reg ? slot_index_reg + 1'b1 : {FW{1'b0}};
  assign at_switch_point = announcing & boundary & run_reg & resume &
      (next_slot_index == announce_index);
  assign switch_now = at_switch_point & echo_ok;
  wire [`RGL_WIDTH_W-1:0] slot_width = ~resume ? `RGL_WIDTH_FULL :
      (switch_now ? target : width_reg);
  wire [4:0] slot_last = (BEATS_FULL << slot_width) - 5'd1;

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg <= 1'b0;
      share_reg <= 4'd0;
      slot_start_reg <= 1'b0;
      slot_end_reg <= 1'b0;
      width_reg <= `RGL_WIDTH_FULL;
      slot_index_reg <= {FW{1'b0}};
      fell_reg <= 1'b0;
    end else if (boundary) begin
      run_reg <= resume;
      share_reg <= 4'd0;
      slot_start_reg <= resume;
      slot_end_reg <= resume & (slot_last == 5'd0);
      width_reg <= slot_width;
      slot_index_reg <= next_slot_index;
      fell_reg <= 1'b0;
    end else begin
      share_reg <= share_reg + 4'd1;
      slot_start_reg <= 1'b0;
      slot_end_reg <= ({1'b0, share_reg} + 5'd1 == last_share);
      fell_reg <= fell_reg | ~phy_ready;
    end
  end

  // ANNOUNCED INDEX
  // A message taken in the next cycle rides in the flit whose T3 that is: two slots back from
  // the framing at x16 with one beat per flit, one slot back at every other width.
  wire [FW-1:0] lead = LEAD_CYCLES >> (LOG_BEATS_FULL + {30'd0, width_reg});
  wire [FW-1:0] slot_index_d = boundary ? next_slot_index : slot_index_reg;
  wire [FW-1:0] carrier_back = ((BEATS_FULL << width_reg) == 5'd1) ? 10'd2 : 10'd1;
  wire [FW-1:0] carrier_index = slot_index_d - carrier_back;
  assign carried_index = carrier_index + lead;

  // TRANSMIT LANES
  // A beat leaves three cycles after its share on the large build and six on the small
  // build, so the widths of the shares still on their way count too.
  localparam TRAIL = (LANES >= 16) ? 3 : 6;

  reg [`RGL_WIDTH_W-1:0] width_trail_reg[1:TRAIL];
  reg [LANES-1:0] trail_lanes;
  integer t;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (t = 1; t <= TRAIL; t = t + 1) width_trail_reg[t] <= `RGL_WIDTH_FULL;
    end else begin
      width_trail_reg[1] <= width_reg;
      for (t = 2; t <= TRAIL; t = t + 1) width_trail_reg[t] <= width_trail_reg[t-1];
    end
  end

  always @(*) begin
    trail_lanes = lane_mask(width_reg);
    for (t = 1; t <= TRAIL; t = t + 1) trail_lanes = trail_lanes | lane_mask(width_trail_reg[t]);
  end

  assign tx_lanes = trail_lanes;

  // OUTPUTS
  assign tx_run = run_reg;
  assign tx_slot_start = slot_start_reg;
  assign tx_slot_end = slot_end_reg;
  assign tx_share = share_reg;
  assign tx_width = width_reg;

endmodule
