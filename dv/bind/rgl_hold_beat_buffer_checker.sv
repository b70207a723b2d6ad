// Assertions on the bursts and the banks of the small build's hold buffer.

`include "rgl_defs.vh"

module rgl_hold_beat_buffer_checker (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic rd_ready,
    input logic rd_valid,
    input logic rd_more,
    input logic rd_now,
    input logic rd_bank,
    input logic wr_valid,
    input logic wr_more,
    input logic wr_now,
    input logic wr_bank
);

  // BURSTS
  a_read_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n || clear) rd_valid |-> rd_ready)
  else $error("release read started while the buffer was not ready");

  a_write_bursts_apart :
  assert property (@(posedge clk) disable iff (!rst_n || clear) wr_valid |-> !wr_more)
  else $error("hold write started during the previous one");

  // BANKS
  // The sequencer starts a release so that its reads and any hold write use opposite banks.
  a_no_clash :
  assert property (@(posedge clk) disable iff (!rst_n || clear) rd_now && wr_now |-> rd_bank != wr_bank)
  else $error("release read and hold write in one bank");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({rd_ready, rd_more, wr_more}))
  else $error("hold buffer control unknown");

endmodule

bind rgl_hold_beat_buffer rgl_hold_beat_buffer_checker u_hold_beat_buffer_checker (
    .clk     (clk),
    .rst_n   (rst_n),
    .clear   (clear),
    .rd_ready(rd_ready),
    .rd_valid(rd_valid),
    .rd_more (rd_more_reg),
    .rd_now  (rd_now),
    .rd_bank (rd_bank),
    .wr_valid(wr_valid),
    .wr_more (wr_more_reg),
    .wr_now  (wr_now),
    .wr_bank (wr_bank)
);
