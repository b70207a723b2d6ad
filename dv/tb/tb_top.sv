// Two link instances back to back through the channel model.

`timescale 1ps / 1ps
`include "rgl_defs.vh"

// large build unless TB_LANES says otherwise
`ifndef TB_LANES
`define TB_LANES 16
`endif

module tb;
  import rgl_tb_pkg::*;

  localparam int LANES = `TB_LANES;
  localparam int HALF_PERIOD = 1143;  // 437.5 MHz

  bit clk;
  always #HALF_PERIOD clk = ~clk;

  rgl_port_if #(.LANES(LANES)) if_a (.clk(clk));
  rgl_port_if #(.LANES(LANES)) if_b (.clk(clk));

  // INSTANCE A
`ifdef TB_NETLIST
  rgl_link u_a (
`else
  rgl_link #(
      .LANES(LANES)
  ) u_a (
`endif
      .clk              (clk),
      .rst_n            (if_a.rst_n),
      .s_tx_valid       (if_a.s_tx_valid),
      .s_tx_ready       (if_a.s_tx_ready),
      .s_tx_data        (if_a.s_tx_data),
      .s_tx_seg_valid   (if_a.s_tx_seg_valid),
      .s_tx_start       (if_a.s_tx_start),
      .s_tx_end         (if_a.s_tx_end),
      .s_tx_offset      (if_a.s_tx_offset),
      .s_tx_empty       (if_a.s_tx_empty),
      .s_tx_class       (if_a.s_tx_class),
      .s_tx_length      (if_a.s_tx_length),
      .s_tx_credit_ready(if_a.s_tx_credit_ready),
      .m_rx_valid       (if_a.m_rx_valid),
      .m_rx_ready       (if_a.m_rx_ready),
      .m_rx_data        (if_a.m_rx_data),
      .m_rx_seg_valid   (if_a.m_rx_seg_valid),
      .m_rx_start       (if_a.m_rx_start),
      .m_rx_end         (if_a.m_rx_end),
      .m_rx_offset      (if_a.m_rx_offset),
      .m_rx_empty       (if_a.m_rx_empty),
      .m_rx_class       (if_a.m_rx_class),
      .m_rx_length      (if_a.m_rx_length),
      .m_rx_abort       (if_a.m_rx_abort),
      .m_rx_np_done     (if_a.m_rx_np_done),
      .phy_tx_data      (if_a.phy_tx_data),
      .phy_tx_valid     (if_a.phy_tx_valid),
      .phy_rx_data      (if_a.phy_rx_data),
      .phy_rx_valid     (if_a.phy_rx_valid),
      .phy_link_up      (if_a.phy_link_up),
      .phy_ready        (if_a.phy_ready),
      .phy_retrain      (if_a.phy_retrain),
      .phy_lane_idle    (if_a.phy_lane_idle),
      .phy_lane_ready   (if_a.phy_lane_ready),
      .s_apb_psel       (if_a.psel),
      .s_apb_penable    (if_a.penable),
      .s_apb_pwrite     (if_a.pwrite),
      .s_apb_paddr      (if_a.paddr),
      .s_apb_pwdata     (if_a.pwdata),
      .s_apb_pstrb      (if_a.pstrb),
      .s_apb_pprot      (if_a.pprot),
      .s_apb_prdata     (if_a.prdata),
      .s_apb_pready     (if_a.pready),
      .s_apb_pslverr    (if_a.pslverr),
      .irq              (if_a.irq)
  );

  // INSTANCE B
`ifdef TB_NETLIST
  rgl_link u_b (
`else
  rgl_link #(
      .LANES(LANES)
  ) u_b (
`endif
      .clk              (clk),
      .rst_n            (if_b.rst_n),
      .s_tx_valid       (if_b.s_tx_valid),
      .s_tx_ready       (if_b.s_tx_ready),
      .s_tx_data        (if_b.s_tx_data),
      .s_tx_seg_valid   (if_b.s_tx_seg_valid),
      .s_tx_start       (if_b.s_tx_start),
      .s_tx_end         (if_b.s_tx_end),
      .s_tx_offset      (if_b.s_tx_offset),
      .s_tx_empty       (if_b.s_tx_empty),
      .s_tx_class       (if_b.s_tx_class),
      .s_tx_length      (if_b.s_tx_length),
      .s_tx_credit_ready(if_b.s_tx_credit_ready),
      .m_rx_valid       (if_b.m_rx_valid),
      .m_rx_ready       (if_b.m_rx_ready),
      .m_rx_data        (if_b.m_rx_data),
      .m_rx_seg_valid   (if_b.m_rx_seg_valid),
      .m_rx_start       (if_b.m_rx_start),
      .m_rx_end         (if_b.m_rx_end),
      .m_rx_offset      (if_b.m_rx_offset),
      .m_rx_empty       (if_b.m_rx_empty),
      .m_rx_class       (if_b.m_rx_class),
      .m_rx_length      (if_b.m_rx_length),
      .m_rx_abort       (if_b.m_rx_abort),
      .m_rx_np_done     (if_b.m_rx_np_done),
      .phy_tx_data      (if_b.phy_tx_data),
      .phy_tx_valid     (if_b.phy_tx_valid),
      .phy_rx_data      (if_b.phy_rx_data),
      .phy_rx_valid     (if_b.phy_rx_valid),
      .phy_link_up      (if_b.phy_link_up),
      .phy_ready        (if_b.phy_ready),
      .phy_retrain      (if_b.phy_retrain),
      .phy_lane_idle    (if_b.phy_lane_idle),
      .phy_lane_ready   (if_b.phy_lane_ready),
      .s_apb_psel       (if_b.psel),
      .s_apb_penable    (if_b.penable),
      .s_apb_pwrite     (if_b.pwrite),
      .s_apb_paddr      (if_b.paddr),
      .s_apb_pwdata     (if_b.pwdata),
      .s_apb_pstrb      (if_b.pstrb),
      .s_apb_pprot      (if_b.pprot),
      .s_apb_prdata     (if_b.prdata),
      .s_apb_pready     (if_b.pready),
      .s_apb_pslverr    (if_b.pslverr),
      .irq              (if_b.irq)
  );

  // NO TRANSFER IN RESET
  a_rx_idle_in_reset_a :
  assert property (@(posedge clk) !if_a.rst_n |-> !if_a.m_rx_valid);
  a_rx_idle_in_reset_b :
  assert property (@(posedge clk) !if_b.rst_n |-> !if_b.m_rx_valid);
  a_pready_in_reset_a :
  assert property (@(posedge clk) !if_a.rst_n |-> !if_a.pready);
  a_pready_in_reset_b :
  assert property (@(posedge clk) !if_b.rst_n |-> !if_b.pready);
  a_tx_ready_in_reset_a :
  assert property (@(posedge clk) !if_a.rst_n |-> !if_a.s_tx_ready);
  a_tx_ready_in_reset_b :
  assert property (@(posedge clk) !if_b.rst_n |-> !if_b.s_tx_ready);

  // KNOWN CONTROL OUTPUTS OUT OF RESET
  // A synthesized netlist starts from X, so these catch a control register
  // that reset does not reach.
  a_control_known_a :
  assert property (@(posedge clk) if_a.rst_n |-> !$isunknown(
      {if_a.s_tx_ready, if_a.s_tx_credit_ready, if_a.m_rx_valid, if_a.irq, if_a.phy_retrain,
       if_a.phy_tx_valid, if_a.phy_lane_idle, if_a.pready, if_a.pslverr}
  ));
  a_control_known_b :
  assert property (@(posedge clk) if_b.rst_n |-> !$isunknown(
      {if_b.s_tx_ready, if_b.s_tx_credit_ready, if_b.m_rx_valid, if_b.irq, if_b.phy_retrain,
       if_b.phy_tx_valid, if_b.phy_lane_idle, if_b.pready, if_b.pslverr}
  ));

  rgl_tests env;

  initial begin
    env = new(if_a, if_b);
    env.run();
  end
endmodule
