// Two ends back to back through a channel model, each end's datapath replaced by testbench glue.

`timescale 1ns / 1ps

module tb;
  import ctrl_tb_pkg::*;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  ctrl_end_if #(.LANES(LANES)) a_if (clk);
  ctrl_end_if #(.LANES(LANES)) b_if (clk);

  ctrl_end #(.LANES(LANES)) u_a (.e(a_if));
  ctrl_end #(.LANES(LANES)) u_b (.e(b_if));

  ctrl_env env;
  ctrl_l0p_tests tests;

  initial begin
    string name;
    int seed;
    if (!$value$plusargs("test=%s", name)) name = "init_long_delay";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    ctrl_log::test_name = name;
    ctrl_log::seed = seed;
    void'($urandom(seed));
    env = new(a_if, b_if);
    env.trace = $test$plusargs("trace");
    tests = new(env);
    fork
      forever begin
        @(negedge clk);
        env.step();
      end
    join_none
    tests.run(name);
    if (ctrl_log::checks < 100)
      ctrl_log::fail("testbench", "number of checks run", ">= 100", $sformatf(
                     "%0d", ctrl_log::checks));
    $display("%s ctrl %s lanes=%0d seed=%0d: %0d checks, %0d failures, %0d cycles",
             ctrl_log::failures ? "FAIL" : "PASS", name, LANES, seed, ctrl_log::checks,
             ctrl_log::failures, env.cyc);
    $display("%0d passed, %0d failed", ctrl_log::failures ? 0 : 1, ctrl_log::failures ? 1 : 0);
    $finish;
  end

  // CYCLE WATCHDOG
  // Each test has a cycle budget of about twice its length, and a run ends soon after its first
  // failure, so a hung or broken design ends in an error within a bounded number of cycles.
  initial begin
    string  name;
    longint budget;
    if (!$value$plusargs("test=%s", name)) name = "init_long_delay";
    budget = ctrl_tests::budget(name);
    forever begin
      @(posedge clk);
      if (ctrl_log::failures > 0 && ctrl_log::cycle >= ctrl_log::first_fail_cycle + FAIL_TAIL) begin
        $display("FAIL ctrl %s lanes=%0d: stopped %0d cycles after the first failure, %0d failures",
                 name, LANES, FAIL_TAIL, ctrl_log::failures);
        $finish;
      end
      if (ctrl_log::cycle >= budget) begin
        ctrl_log::fail("testbench", "cycle watchdog", $sformatf(
                       "test finished within %0d cycles", budget), "not finished");
        $display("FAIL ctrl %s lanes=%0d: cycle watchdog at %0d cycles", name, LANES, budget);
        $finish;
      end
    end
  end
endmodule
