// Assertions on beat timing, idle lanes and flit indices, bound into rgl_lane_stripe.

`include "rgl_defs.vh"

module rgl_lane_stripe_checker #(
    parameter LANES = 16
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            phy_ready,
    input logic                            tx_flit_valid,
    input logic [                     3:0] tx_share,
    input logic [        `RGL_WIDTH_W-1:0] tx_width_t3,
    input logic [LANES*`RGL_LANE_BITS-1:0] phy_tx_data,
    input logic                            phy_tx_valid,
    input logic                            phy_rx_valid,
    input logic                            rx_flit_valid,
    input logic [         `RGL_BEAT_W-1:0] rx_beat,
    input logic [         `RGL_FIDX_W-1:0] rx_flit_index
);

  // a flit is whole on the large build and four beats on the small build
  localparam int Beats = `RGL_FLIT_BITS / (LANES * `RGL_LANE_BITS);
  wire rx_flit_done = rx_flit_valid && rx_beat == `RGL_BEAT_W'(Beats - 1);

  // TRANSMIT
  // A share at T3 is in the output register one cycle later on the large build and four
  // cycles later on the small build.
  localparam int Lag = (LANES >= 16) ? 1 : 4;

  // A reset clears every share in flight, so phy_tx_valid follows the share only once
  // reset has been high for the whole lag, and is low before that.
  int unsigned up_cycles = 0;
  always_ff @(posedge clk) begin
    if (!rst_n) up_cycles <= 0;
    else if (up_cycles < Lag) up_cycles <= up_cycles + 1;
  end

  logic valid_lag[Lag];
  always_ff @(posedge clk) begin
    valid_lag[0] <= tx_flit_valid;
    for (int i = 1; i < Lag; i++) valid_lag[i] <= valid_lag[i-1];
  end
  wire share_out = up_cycles >= Lag && valid_lag[Lag-1];

  a_valid_from_share :
  assert property (@(posedge clk) disable iff (!rst_n) phy_tx_valid |-> share_out);

  // A share is withheld only after phy_ready has been low, and no longer than the rest of a
  // slot at the narrowest width, the framing's idle cycle and the lag from T1 after that.
  localparam int WithholdMax = ((LANES >= 16) ? 8 : 16) + 2 + Lag + 1;
  int unsigned since_low = WithholdMax + 1;
  always_ff @(posedge clk) begin
    if (!phy_ready) since_low <= 0;
    else if (since_low <= WithholdMax) since_low <= since_low + 1;
  end

  a_withheld_after_retrain :
  assert property (@(posedge clk) disable iff (!rst_n)
      share_out && !phy_tx_valid |-> since_low <= WithholdMax);

  a_valid_low_in_reset :
  assert property (@(posedge clk) !rst_n |=> !phy_tx_valid);

  // Lanes above the width in force carry zero.
  logic [`RGL_WIDTH_W-1:0] width_lag[Lag];
  wire [`RGL_WIDTH_W-1:0] out_width = width_lag[Lag-1];
  always_ff @(posedge clk) begin
    width_lag[0] <= tx_width_t3;
    for (int i = 1; i < Lag; i++) width_lag[i] <= width_lag[i-1];
  end
  for (genvar gl = 1; gl < LANES; gl++) begin : g_lane
    a_idle_lane_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        phy_tx_valid && gl >= (LANES >> out_width) |->
        phy_tx_data[gl*`RGL_LANE_BITS+:`RGL_LANE_BITS] == '0);
  end

  // FRESH FLIT AFTER A RISE
  // After phy_ready rises, no beat of a flit begun before it is sent. A beat other than beat 0
  // goes out with phy_ready high only straight after the beat before it, also sent with
  // phy_ready high. The first beat sent after a rise is beat 0 at full width.
  logic [3:0] share_lag[Lag];
  wire [3:0] out_share = share_lag[Lag-1];
  always_ff @(posedge clk) begin
    share_lag[0] <= tx_share;
    for (int i = 1; i < Lag; i++) share_lag[i] <= share_lag[i-1];
  end

  logic none_since_rise;
  always_ff @(posedge clk) begin
    if (!rst_n || !phy_ready) none_since_rise <= 1'b1;
    else if (phy_tx_valid) none_since_rise <= 1'b0;
  end

  a_no_old_beat_after_rise :
  assert property (@(posedge clk) disable iff (!rst_n)
      phy_tx_valid && phy_ready && out_share != 4'd0 |->
      $past(phy_tx_valid && phy_ready) && $past(out_share) == out_share - 4'd1)
  else $error("beat %0d of a flit begun before phy_ready rose is on phy_tx", out_share);

  a_fresh_flit_after_rise :
  assert property (@(posedge clk) disable iff (!rst_n)
      phy_tx_valid && phy_ready && none_since_rise |->
      out_share == 4'd0 && out_width == `RGL_WIDTH_FULL);

  // RECEIVE
  a_flit_from_beat :
  assert property (@(posedge clk) disable iff (!rst_n) rx_flit_valid |-> $past(
      phy_rx_valid && phy_ready
  ));

  // Flit indices count up from zero after each restart, one step with each flit's last beat.
  logic restarted;
  logic [`RGL_FIDX_W-1:0] last_index;
  always_ff @(posedge clk) begin
    if (!rst_n || !phy_ready) begin
      restarted <= 1'b1;
    end else if (rx_flit_done) begin
      restarted  <= 1'b0;
      last_index <= rx_flit_index;
    end
  end

  a_index_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_flit_done |-> rx_flit_index == (restarted ? '0 : last_index + 1'b1));

  // Beats of a flit come in order, the first after each restart being beat 0.
  logic beat_open;
  logic [`RGL_BEAT_W-1:0] next_beat;
  always_ff @(posedge clk) begin
    if (!rst_n || !phy_ready) begin
      beat_open <= 1'b0;
      next_beat <= '0;
    end else if (rx_flit_valid) begin
      beat_open <= !rx_flit_done;
      next_beat <= rx_flit_done ? '0 : rx_beat + 1'b1;
    end
  end

  a_beat_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_flit_valid |-> rx_beat == (beat_open ? next_beat : '0))
  else $error("beat %0d presented out of order", rx_beat);

endmodule

bind rgl_lane_stripe rgl_lane_stripe_checker #(
    .LANES(LANES)
) u_lane_stripe_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .phy_ready    (phy_ready),
    .tx_flit_valid(tx_flit_valid),
    .tx_share     (tx_share),
    .tx_width_t3  (tx_width_t3_reg),
    .phy_tx_data  (phy_tx_data),
    .phy_tx_valid (phy_tx_valid),
    .phy_rx_valid (phy_rx_valid),
    .rx_flit_valid(rx_flit_valid),
    .rx_beat      (rx_beat),
    .rx_flit_index(rx_flit_index)
);
