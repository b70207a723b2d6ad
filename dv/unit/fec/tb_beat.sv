`include "rgl_defs.vh"

module tb_beat;
  import fec_tb_pkg::*;
  import fec_beat_pkg::*;

  localparam int MaxVectors = 1024;
  localparam int RandomTxFlits = 300;
  localparam int RandomRxFlits = 1500;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  fec_beat_tx_if #(.LANES(Lanes)) tx_if (.clk(clk));
  fec_beat_rx_if #(.LANES(Lanes)) rx_if (.clk(clk));

  // DEVICES UNDER TEST
  rgl_tx_beat_protect #(
      .LANES(Lanes)
  ) u_tx_beat_protect (
      .clk         (clk),
      .rst_n       (tx_if.rst_n),
      .s_beat_data (tx_if.s_beat_data),
      .s_beat_valid(tx_if.s_beat_valid),
      .s_beat_index(tx_if.s_beat_index),
      .m_beat_data (tx_if.m_beat_data),
      .m_beat_valid(tx_if.m_beat_valid),
      .m_beat_index(tx_if.m_beat_index)
  );

  // the beat FEC as the small build has it, inside the receive FEC unit
  rgl_rx_fec #(
      .LANES(Lanes)
  ) u_rx_fec (
      .clk          (clk),
      .rst_n        (rx_if.rst_n),
      .link_reset   (1'b0),
      .rx_flit      (rx_if.s_beat_data),
      .rx_flit_valid(rx_if.s_beat_valid),
      .rx_beat      (rx_if.s_beat_index),
      .flit_words   (rx_if.m_beat_data),
      .flit_beat    (rx_if.m_beat_index),
      .flit_count   (rx_if.flit_count),
      .lead_valid   (rx_if.lead_valid),
      .lead_beat    (rx_if.lead_beat),
      .lead_words   (rx_if.lead_data),
      .flit_valid   (rx_if.m_beat_valid),
      .lp_valid     (rx_if.lp_valid),
      .good         (rx_if.good),
      .lp           (rx_if.lp),
      .ev_corrected (rx_if.ev_corrected),
      .ev_bad       (rx_if.ev_bad)
  );

  // VECTOR FILES
  flit_t       tx_flit_mem  [MaxVectors];
  flit_t       rx_flit_mem  [MaxVectors];
  flit_t       rx_expect_mem[MaxVectors];
  logic  [7:0] rx_flags_mem [MaxVectors];

  function automatic vector_set load_vectors(string dir);
    vector_set v = new();
    foreach (tx_flit_mem[i]) tx_flit_mem[i] = '1;
    foreach (rx_flags_mem[i]) rx_flags_mem[i] = '1;
    $readmemh({dir, "/tx_flits.hex"}, tx_flit_mem);
    $readmemh({dir, "/rx_flits.hex"}, rx_flit_mem);
    $readmemh({dir, "/rx_expect.hex"}, rx_expect_mem);
    $readmemh({dir, "/rx_flags.hex"}, rx_flags_mem);
    for (int i = 0; i < MaxVectors && tx_flit_mem[i] !== '1; i++) begin
      v.tx_flit.push_back(tx_flit_mem[i]);
    end
    for (int i = 0; i < MaxVectors && rx_flags_mem[i] !== '1; i++) begin
      v.rx_flit.push_back(rx_flit_mem[i]);
      v.rx_expect.push_back(rx_expect_mem[i]);
      v.rx_flags.push_back(rx_flags_mem[i]);
    end
    return v;
  endfunction

  // CYCLE WATCHDOG
  int cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > 100000) begin
      $error("watchdog: test did not finish");
      $finish;
    end
  end

  initial begin
    string dir;
    vector_set vectors;
    beat_tx_test tx;
    beat_rx_test rx;
    int errors;

    if (!$value$plusargs("vectors=%s", dir)) dir = "dv/tests/cases/fec";
    vectors = load_vectors(dir);
    tx = new(tx_if, vectors);
    rx = new(rx_if, vectors);

    tx_if.rst_n = 1'b0;
    rx_if.rst_n = 1'b0;
    tx_if.s_beat_valid = 1'b0;
    rx_if.s_beat_valid = 1'b0;
    repeat (4) @(posedge clk);
    tx_if.rst_n <= 1'b1;
    rx_if.rst_n <= 1'b1;

    if (vectors.tx_flit.size() == 0 || vectors.rx_flit.size() == 0) begin
      $error("no vectors read from %s", dir);
    end else begin
      fork
        tx.run(RandomTxFlits);
        rx.run(RandomRxFlits);
      join
    end

    errors = tx.score.errors + rx.score.errors;
    if (vectors.tx_flit.size() == 0 || vectors.rx_flit.size() == 0 || tx.score.checks == 0
        || rx.score.checks == 0)
      errors++;
    if (errors == 0)
      $display("PASS: fec beat unit test, %0d checks", tx.score.checks + rx.score.checks);
    else $display("FAIL: fec beat unit test, %0d errors", errors);
    $display("%0d passed, %0d failed", errors == 0 ? 1 : 0, errors == 0 ? 0 : 1);
    if (errors != 0) $fatal(1, "fec beat unit test failed");
    $finish;
  end

endmodule
