// Receive side of L0p: arming for the partner's announced index, the echo and the receive width.

`include "rgl_defs.vh"

module rgl_width_arm #(
    parameter LANES = 16
) (
    input wire clk,
    input wire rst_n,
    input wire phy_ready,
    input wire link_lost,  // exit from active with the PHY ready
    input wire cancel,  // retraining, or any exit from active

    // PARTNER'S ANNOUNCEMENT, R4, good and while active
    input  wire                    rx_announce,
    input  wire [`RGL_WIDTH_W-1:0] rx_code,
    input  wire                    rx_epoch,
    input  wire [ `RGL_FIDX_W-1:0] rx_index,
    input  wire [ `RGL_FIDX_W-1:0] rx_flit_index,
    output wire                    rx_announce_new,

    // ECHO MESSAGE
    input  wire                    echo_taken,
    output wire                    echo_pending_next,
    output wire [`RGL_WIDTH_W-1:0] echo_code_next,
    output wire                    echo_epoch_next,
    output wire [ `RGL_FIDX_W-1:0] echo_index_next,

    // RECEIVE WIDTH
    output wire                    rx_switch,
    output wire                    rx_armed,   // up to R1 of the last frame before the switch
    output wire [`RGL_WIDTH_W-1:0] rx_width,
    output wire [       LANES-1:0] rx_lanes
);

  `include "rgl_width.vh"

  localparam FW = `RGL_FIDX_W;
  localparam integer BEATS_FULL_I = 16 / LANES;
  localparam integer LOG_BEATS_FULL = $clog2(BEATS_FULL_I);
  localparam [FW-1:0] LEAD_CYCLES = 10'd256;
  // the message of a flit takes effect in R4, three cycles after its index is shown in R1
  localparam CARRIER_DELAY = 3;

  reg armed_reg;
  reg armed_next;
  reg [FW-1:0] arm_index_reg;
  reg [FW-1:0] arm_index_next;
  reg [`RGL_WIDTH_W-1:0] arm_code_reg;
  reg [`RGL_WIDTH_W-1:0] arm_code_next;
  reg arm_epoch_reg;
  reg arm_epoch_next;
  reg done_valid_reg;  // an epoch has been carried out since the last restart
  reg done_valid_next;
  reg done_epoch_reg;
  reg done_epoch_next;
  reg [`RGL_WIDTH_W-1:0] rx_width_reg;
  reg [`RGL_WIDTH_W-1:0] rx_width_next;
  reg echo_pend_reg;
  reg echo_pend_next;
  reg [FW-1:0] announced_reg;  // the index as announced, for the echo
  reg [FW-1:0] announced_next;
  reg [`RGL_WIDTH_W-1:0] rx_in_force_reg;

  // ARMED INDEX IN RECEIVED FLITS
  // The receiver arms for the flit that comes the announced lead after the one carrying the
  // announcement, counted in the flits it has received. Flits lost in the channel while
  // phy_link_up was low then leave the switch where the sender makes it. The lead at the
  // width in force is set in R1 of each flit and delayed to the flit's R4.
  reg [FW-1:0] carrier_arm_reg[0:CARRIER_DELAY-1];
  wire [FW-1:0] rx_lead = LEAD_CYCLES >> (LOG_BEATS_FULL + {30'd0, rx_in_force_reg});
  integer di;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (di = 0; di < CARRIER_DELAY; di = di + 1) carrier_arm_reg[di] <= {FW{1'b0}};
    end else begin
      carrier_arm_reg[0] <= rx_flit_index + rx_lead;
      for (di = 1; di < CARRIER_DELAY; di = di + 1) carrier_arm_reg[di] <= carrier_arm_reg[di-1];
    end
  end

  // LATE REPEATS
  // Announcements of the epoch last carried out are ignored.
  wire rx_repeat = done_valid_reg & (rx_epoch == done_epoch_reg);
  assign rx_announce_new = rx_announce & ~rx_repeat & legal(rx_code);

  // The striper applies the width two flits after the one it is showing, so the switch is
  // raised while the flit two before the armed index is on its output.
  assign rx_switch = armed_reg & phy_ready &
      (rx_flit_index == arm_index_reg - {{(FW - 2) {1'b0}}, 2'd2});

  wire echo_unsent = echo_pend_reg & ~echo_taken;

  always @(*) begin
    armed_next = armed_reg;
    arm_index_next = arm_index_reg;
    arm_code_next = arm_code_reg;
    arm_epoch_next = arm_epoch_reg;
    done_valid_next = done_valid_reg;
    done_epoch_next = done_epoch_reg;
    rx_width_next = rx_width_reg;
    echo_pend_next = echo_unsent;
    announced_next = announced_reg;

    if (link_lost) begin
      // The exit asks for retraining while armed, and until the PHY takes the framing down the
      // arm goes on counting. No echo leaves once the link is not active.
      echo_pend_next = 1'b0;
      if (rx_switch) begin
        armed_next = 1'b0;
        done_valid_next = 1'b1;
        done_epoch_next = arm_epoch_reg;
      end
    end else if (cancel) begin
      echo_pend_next = 1'b0;
      armed_next = 1'b0;
      done_valid_next = 1'b0;
      rx_width_next = `RGL_WIDTH_FULL;
    end else if (rx_announce_new) begin
      armed_next = 1'b1;
      arm_index_next = carrier_arm_reg[CARRIER_DELAY-1];
      announced_next = rx_index;
      arm_code_next = rx_code;
      arm_epoch_next = rx_epoch;
      rx_width_next = rx_code;
      echo_pend_next = 1'b1;
    end else if (rx_switch) begin
      armed_next = 1'b0;
      done_valid_next = 1'b1;
      done_epoch_next = arm_epoch_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      armed_reg <= 1'b0;
      arm_index_reg <= {FW{1'b0}};
      arm_code_reg <= `RGL_WIDTH_FULL;
      arm_epoch_reg <= 1'b0;
      done_valid_reg <= 1'b0;
      done_epoch_reg <= 1'b0;
      rx_width_reg <= `RGL_WIDTH_FULL;
      echo_pend_reg <= 1'b0;
      announced_reg <= {FW{1'b0}};
    end else begin
      armed_reg <= armed_next;
      arm_index_reg <= arm_index_next;
      arm_code_reg <= arm_code_next;
      arm_epoch_reg <= arm_epoch_next;
      done_valid_reg <= done_valid_next;
      done_epoch_reg <= done_epoch_next;
      rx_width_reg <= rx_width_next;
      echo_pend_reg <= echo_pend_next;
      announced_reg <= announced_next;
    end
  end

  // WIDTH IN FORCE
  // The receive width is in force once the last flit before the armed index has arrived; until
  // then both the old and the new width count.
  reg rx_moving_reg;
  reg [`RGL_WIDTH_W-1:0] rx_moving_code_reg;
  reg [FW-1:0] rx_moving_index_reg;
  wire rx_moved = rx_moving_reg &
      (rx_flit_index == rx_moving_index_reg - {{(FW - 1) {1'b0}}, 1'b1});

  always @(posedge clk) begin
    if (!rst_n || !phy_ready) begin
      rx_moving_reg <= 1'b0;
      rx_moving_code_reg <= `RGL_WIDTH_FULL;
      rx_moving_index_reg <= {FW{1'b0}};
      rx_in_force_reg <= `RGL_WIDTH_FULL;
    end else if (rx_switch) begin
      rx_moving_reg <= 1'b1;
      rx_moving_code_reg <= arm_code_reg;
      rx_moving_index_reg <= arm_index_reg;
    end else if (rx_moved) begin
      rx_moving_reg   <= 1'b0;
      rx_in_force_reg <= rx_moving_code_reg;
    end
  end

  // OUTPUTS
  assign rx_lanes = lane_mask(
      rx_in_force_reg
  ) | (rx_moving_reg ? lane_mask(
      rx_moving_code_reg
  ) : {LANES{1'b0}}) | (armed_reg ? lane_mask(
      arm_code_reg
  ) : {LANES{1'b0}});
  assign rx_armed = armed_reg | rx_moving_reg;
  assign rx_width = rx_width_reg;
  assign echo_pending_next = echo_pend_next;
  assign echo_code_next = arm_code_next;
  assign echo_epoch_next = arm_epoch_next;
  assign echo_index_next = announced_next;

endmodule
