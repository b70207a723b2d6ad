// Assertions on the APB slave and the register outputs, bound into rgl_regs.

`include "rgl_defs.vh"

module rgl_regs_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        s_apb_psel,
    input logic        s_apb_penable,
    input logic        s_apb_pwrite,
    input logic [11:0] s_apb_paddr,
    input logic [31:0] s_apb_pwdata,
    input logic [ 3:0] s_apb_pstrb,
    input logic [31:0] s_apb_prdata,
    input logic        s_apb_pready,
    input logic        s_apb_pslverr,
    input logic        irq,
    input logic [ 7:0] int_status,
    input logic [ 7:0] int_enable,
    input logic        retrain_req,
    input logic        l0p_req
);

  // APB PROTOCOL, MASTER SIDE
  // An access phase follows a setup phase or an access that waited, with the same transfer.
  a_access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_psel && s_apb_penable |-> $past(
      s_apb_psel
  ) && $past(
      !s_apb_penable || !s_apb_pready
  ));

  a_transfer_stable :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_psel && s_apb_penable |-> $stable(
      s_apb_paddr
  ) && $stable(
      s_apb_pwrite
  ) && (!s_apb_pwrite || $stable(
      s_apb_pwdata
  )));

  // APB PROTOCOL, SLAVE SIDE
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_apb_pready);

  a_no_wait_states :
  assert property (@(posedge clk) rst_n && s_apb_psel && s_apb_penable |-> s_apb_pready);

  a_error_in_access :
  assert property (@(posedge clk) s_apb_pslverr |-> s_apb_psel && s_apb_penable && s_apb_pready);

  a_error_reads_zero :
  assert property (@(posedge clk) s_apb_pslverr && !s_apb_pwrite |-> s_apb_prdata == 32'd0);

  // OUTPUTS
  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(int_status & int_enable));

  a_irq_low_in_reset :
  assert property (@(posedge clk) !rst_n |=> !irq);

  // Software retrains by writing 1 to CONTROL bit 0, and the request follows that write alone.
  wire control_write = s_apb_psel && s_apb_penable && s_apb_pwrite &&
      (s_apb_paddr[11:2] == (`RGL_REG_CONTROL >> 2));

  a_retrain_on_write :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> retrain_req == $past(
      control_write && s_apb_pstrb[0] && s_apb_pwdata[0]
  ));

  a_request_one_cycle :
  assert property (@(posedge clk) l0p_req |=> !l0p_req);

endmodule

bind rgl_regs rgl_regs_checker u_regs_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_apb_psel   (s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite (s_apb_pwrite),
    .s_apb_paddr  (s_apb_paddr),
    .s_apb_pwdata (s_apb_pwdata),
    .s_apb_pstrb  (s_apb_pstrb),
    .s_apb_prdata (s_apb_prdata),
    .s_apb_pready (s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .irq          (irq),
    .int_status   (int_status_reg),
    .int_enable   (int_enable_reg),
    .retrain_req  (retrain_req),
    .l0p_req      (l0p_req)
);
