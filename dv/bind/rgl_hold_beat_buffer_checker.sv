// Assertions on the bursts and the delay register of the small build's hold buffer.

`include "rgl_defs.vh"

module rgl_hold_beat_buffer_checker (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   clear,
    input logic                   rd_ready,
    input logic                   rd_valid,
    input logic                   rd_more,
    input logic                   wr_valid,
    input logic                   wr_more,
    input logic                   wr_now,
    input logic                   wr_direct,
    input logic                   wr_wait,
    input logic                   land,
    input logic                   rd_now,
    input logic                   rd_bank,
    input logic                   land_bank,
    input logic [`RGL_BEATS-1:0]  dly_valid
);

  // BURSTS
  a_read_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n || clear) rd_valid |-> rd_ready)
  else $error("release read started while the buffer was not ready");

  a_write_bursts_apart :
  assert property (@(posedge clk) disable iff (!rst_n || clear) wr_valid |-> !wr_more)
  else $error("hold write started during the previous one");

  // DELAY REGISTER
  // Every hold beat is written directly or waits in the delay register, which lands it four
  // cycles later, and no landing meets a release read of its bank.
  a_beat_written :
  assert property (@(posedge clk) disable iff (!rst_n || clear) wr_now |-> wr_direct != wr_wait)
  else $error("hold beat neither written nor delayed");

  a_land_not_read :
  assert property (@(posedge clk) disable iff (!rst_n || clear) land && rd_now |-> land_bank != rd_bank)
  else $error("delayed hold beat lands on the bank under a release read");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {rd_ready, rd_more, wr_more, dly_valid}
  ))
  else $error("hold buffer control unknown");

endmodule

bind rgl_hold_beat_buffer rgl_hold_beat_buffer_checker u_hold_beat_buffer_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (clear),
    .rd_ready (rd_ready),
    .rd_valid (rd_valid),
    .rd_more  (rd_more_reg),
    .wr_valid (wr_valid),
    .wr_more  (wr_more_reg),
    .wr_now   (wr_now),
    .wr_direct(wr_direct),
    .wr_wait  (wr_wait),
    .land     (land),
    .rd_now   (rd_now),
    .rd_bank  (rd_bank),
    .land_bank(land_bank),
    .dly_valid(dly_valid_reg)
);
