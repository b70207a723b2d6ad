module rgl_rx_fec_checker (
    input logic clk,
    input logic rst_n,
    input logic rx_flit_valid,
    input logic flit_valid,
    input logic lp_valid,
    input logic good,
    input logic ev_corrected,
    input logic ev_bad
);

  // FIXED DEPTH
  logic [2:0] valid_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) valid_pipe <= 3'b000;
    else valid_pipe <= {valid_pipe[1:0], rx_flit_valid};
  end

  a_r2_depth :
  assert property (@(posedge clk) disable iff (!rst_n) flit_valid == valid_pipe[0])
  else $error("corrected payload not one cycle after the flit");

  a_r4_depth :
  assert property (@(posedge clk) disable iff (!rst_n) lp_valid == valid_pipe[2])
  else $error("check result not three cycles after the flit");

  a_every_flit_checked :
  assert property (@(posedge clk) disable iff (!rst_n) rx_flit_valid |-> ##3 lp_valid)
  else $error("flit not checked after three cycles");

  // RESULT
  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) lp_valid |-> good != ev_bad)
  else $error("checked flit is not exactly one of good and bad");

  a_good_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (good || ev_bad) |-> lp_valid)
  else $error("result without a checked flit");

  a_corrected_good :
  assert property (@(posedge clk) disable iff (!rst_n) ev_corrected |-> good)
  else $error("corrected event on a flit that is not good");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {flit_valid, lp_valid, good, ev_corrected, ev_bad}
  ))
  else $error("control output unknown");

endmodule

bind rgl_rx_flit_fec rgl_rx_fec_checker u_rx_fec_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .rx_flit_valid(rx_flit_valid),
    .flit_valid   (flit_valid),
    .lp_valid     (lp_valid),
    .good         (good),
    .ev_corrected (ev_corrected),
    .ev_bad       (ev_bad)
);
