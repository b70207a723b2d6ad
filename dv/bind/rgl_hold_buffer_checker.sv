// Assertions on the parked write of the large build's hold buffer, bound into rgl_hold_buffer.

module rgl_hold_buffer_checker (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic rd_valid,
    input logic rd_bank,
    input logic dly_valid,
    input logic dly_bank,
    input logic wr_park
);

  // The parked write drains every cycle, so a hold write always finds room. A reset or clear
  // in the first cycle is sampled as well, as the disable condition has fallen by the next.
  a_parked_drains :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      dly_valid && !wr_park && rst_n && !clear |=> !dly_valid)
  else $error("parked hold write did not drain");

  a_read_not_parked_bank :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid && dly_valid |-> rd_bank != dly_bank)
  else $error("release read on the bank of the parked write");

endmodule

bind rgl_hold_buffer rgl_hold_buffer_checker u_hold_buffer_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (clear),
    .rd_valid (rd_valid),
    .rd_bank  (rd_bank),
    .dly_valid(dly_valid_reg),
    .dly_bank (dly_bank),
    .wr_park  (wr_park)
);
