// Unit testbench of the transmit packer.

`timescale 1ns / 1ps

module tb;
  import packer_tb_pkg::*;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  packer_if #(.LANES(LANES)) bus (.clk(clk));
  assign bus.accept = bus.s_tx_valid & bus.s_tx_ready;

  rgl_tx_packer #(
      .LANES(LANES)
  ) dut (
      .clk           (clk),
      .rst_n         (bus.rst_n),
      .s_tx_valid    (bus.s_tx_valid),
      .s_tx_ready    (bus.s_tx_ready),
      .s_tx_data     (bus.s_tx_data),
      .s_tx_seg_valid(bus.s_tx_seg_valid),
      .s_tx_start    (bus.s_tx_start),
      .s_tx_end      (bus.s_tx_end),
      .s_tx_offset   (bus.s_tx_offset),
      .s_tx_empty    (bus.s_tx_empty),
      .s_tx_class    (bus.s_tx_class),
      .s_tx_length   (bus.s_tx_length),
      .credit_ready  (bus.credit_ready),
      .credit_pool   (bus.credit_pool),
      .link_active   (bus.link_active),
      .link_reset    (bus.link_reset),
      .row_free      (bus.row_free),
      .tx_run        (bus.tx_run),
      .tx_slot_start (bus.tx_slot_start),
      .tx_slot_end   (bus.tx_slot_end),
      .tx_share      (bus.tx_share),
      .tx_width      (bus.tx_width),
      .slot_new      (bus.slot_new),
      .flit_words    (bus.flit_words),
      .flit_count    (bus.flit_count),
      .share_valid   (bus.share_valid),
      .share         (bus.share),
      .flit_done     (bus.flit_done),
      .beat          (bus.beat),
      .beat_done     (bus.beat_done),
      .beat_early    (bus.beat_early)
  );

  env tb_env;
  int phase_len;
  int failures;

  initial begin
    if (!$value$plusargs("phase_len=%d", phase_len)) phase_len = 3000;
    bus.rst_n = 1'b0;
    tb_env = new(bus, phase_len);
    repeat (4) @(posedge clk);
    @(negedge clk);
    bus.rst_n = 1'b1;
    while (!tb_env.done()) @(posedge clk);
    repeat (3) @(posedge clk);
    failures = tb_env.report();
    if (failures == 0) begin
      $display("PASS");
      $display("packer: 1 passed, 0 failed");
      $finish;
    end else begin
      $display("FAIL");
      $display("packer: 0 passed, 1 failed");
      $fatal(1, "packer unit test failed");
    end
  end

  // CYCLE WATCHDOG
  initial begin
    int limit;
    if (!$value$plusargs("phase_len=%d", limit)) limit = 3000;
    repeat (8 * limit + 10000) @(posedge clk);
    $display("FAIL");
    $display("packer: 0 passed, 1 failed");
    $fatal(1, "cycle watchdog");
  end

  always @(posedge clk) begin
    if (tb_env != null) tb_env.sample();
  end

  always @(negedge clk) begin
    if (tb_env != null) tb_env.drive();
  end

endmodule
