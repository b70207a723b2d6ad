// Cover points of the APB registers and the interrupt, bound into every instance.

`include "rgl_defs.vh"

// a misspelt name in the bind below must fail, not become an implicit net
`default_nettype none

module rgl_cover_regs (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      psel,
    input wire                      penable,
    input wire                      pwrite,
    input wire  [3:0]               pstrb,
    input wire                      pready,
    input wire                      pslverr,
    input wire                      irq,
    input wire  [`RGL_INTS-1:0]     int_events,
    input wire  [`RGL_INTS-1:0]     int_clear,
    input wire                      write_access,
    input wire  [`RGL_COUNTERS-1:0] count_select,
    input wire  [`RGL_COUNTERS-1:0] events,
    input wire                      retrain_req,
    input wire                      l0p_req
);

  wire access = psel && penable && pready;

  logic irq_prev;

  always_ff @(posedge clk) irq_prev <= irq;

  // ACCESSES
  c_read : cover property (@(posedge clk) disable iff (!rst_n) access && !pwrite && !pslverr);
  c_write : cover property (@(posedge clk) disable iff (!rst_n) access && pwrite && !pslverr);
  c_write_partial_strobe :
  cover property (@(posedge clk) disable iff (!rst_n) access && pwrite && !pslverr &&
      pstrb != 4'hf && pstrb != 4'h0);
  c_error_read : cover property (@(posedge clk) disable iff (!rst_n) access && !pwrite && pslverr);
  c_error_write : cover property (@(posedge clk) disable iff (!rst_n) access && pwrite && pslverr);

  // INTERRUPT
  c_irq_raised : cover property (@(posedge clk) disable iff (!rst_n) irq && !irq_prev);
  c_irq_cleared : cover property (@(posedge clk) disable iff (!rst_n) !irq && irq_prev);
  c_int_clear_with_event :
  cover property (@(posedge clk) disable iff (!rst_n) |(int_clear & int_events));

  // COUNTERS AND PULSES
  c_counter_clear_with_event :
  cover property (@(posedge clk) disable iff (!rst_n) write_access && |(count_select & events));
  c_software_retrain : cover property (@(posedge clk) disable iff (!rst_n) retrain_req);
  c_software_l0p_request : cover property (@(posedge clk) disable iff (!rst_n) l0p_req);

endmodule

bind rgl_regs rgl_cover_regs u_cover_regs (
    .clk         (clk),
    .rst_n       (rst_n),
    .psel        (s_apb_psel),
    .penable     (s_apb_penable),
    .pwrite      (s_apb_pwrite),
    .pstrb       (s_apb_pstrb),
    .pready      (s_apb_pready),
    .pslverr     (s_apb_pslverr),
    .irq         (irq),
    .int_events  (int_events),
    .int_clear   (int_clear),
    .write_access(write_access),
    .count_select(count_select_reg),
    .events      (events),
    .retrain_req (retrain_req),
    .l0p_req     (l0p_req)
);

`default_nettype wire
