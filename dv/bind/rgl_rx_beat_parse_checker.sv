// Assertions on the small build's beat parse, bound into every instance.

`include "rgl_defs.vh"

module rgl_rx_beat_parse_checker (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   link_active,
    input wire                   link_reset,
    input wire                   in_valid,
    input wire [`RGL_BEAT_W-1:0] in_beat,
    input wire [            8:0] carry,
    input wire [           16:0] carry_hot,
    input wire                   out_valid
);

  wire live = link_active && !link_reset;

  // BEAT ORDER from the sequencer: beats 0 to 3 of a flit in consecutive cycles
  a_beat_follows :
  assert property (@(posedge clk) disable iff (!rst_n || !live) in_valid && in_beat != '0 |-> $past(
      in_valid && live
  ) && in_beat == $past(
      in_beat
  ) + 1'b1);

  a_flit_complete :
  assert property (@(posedge clk) disable iff (!rst_n || !live)
      in_valid && in_beat != 2'd3 |=> in_valid || !live);

  // CARRY, the one-hot copy agrees with the count
  a_carry_hot :
  assert property (@(posedge clk) disable iff (!rst_n)
      carry_hot == ((carry <= 9'd16) ? (17'd1 << carry) : 17'd0));

  // nothing is shown while the link is down
  a_quiet_down :
  assert property (@(posedge clk) disable iff (!rst_n) !link_active |=> !out_valid);

endmodule

bind rgl_rx_beat_parse rgl_rx_beat_parse_checker u_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .link_active(link_active),
    .link_reset (link_reset),
    .in_valid   (in_valid),
    .in_beat    (in_beat),
    .carry      (carry_reg),
    .carry_hot  (carry_hot_reg),
    .out_valid  (out_valid)
);
