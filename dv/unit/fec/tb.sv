`include "rgl_defs.vh"

`ifndef FEC_LANES
`define FEC_LANES 16
`endif

module tb;
  import fec_tb_pkg::*;

  localparam int Lanes = `FEC_LANES;
  localparam int MaxVectors = 1024;
  localparam int RandomFlits = 2000;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  fec_tx_if tx_if (.clk(clk));
  fec_rx_if rx_if (.clk(clk));

  // DEVICES UNDER TEST
  rgl_tx_protect #(
      .LANES(Lanes)
  ) u_tx_protect (
      .clk           (clk),
      .rst_n         (tx_if.rst_n),
      .link_state    (tx_if.link_state),
      .pk_flit_words (tx_if.pk_flit_words),
      .pk_flit_count (tx_if.pk_flit_count),
      .pk_share_valid(tx_if.pk_share_valid),
      .pk_share      (tx_if.pk_share),
      .pk_flit_done  (tx_if.pk_flit_done),
      .pay_crc       (tx_if.pay_crc),
      .pay_parity    (tx_if.pay_parity),
      .rp_valid      (tx_if.rp_valid),
      .rp_resend     (tx_if.rp_resend),
      .rp_payload    (tx_if.rp_payload),
      .rp_seq        (tx_if.rp_seq),
      .rp_words      (tx_if.rp_words),
      .rp_count      (tx_if.rp_count),
      .rp_crc        (tx_if.rp_crc),
      .rp_parity     (tx_if.rp_parity),
      .rp_share      (tx_if.rp_share),
      .ack_seq       (tx_if.ack_seq),
      .sq_msg_valid  (tx_if.sq_msg_valid),
      .sq_msg        (tx_if.sq_msg),
      .sq_msg_taken  (tx_if.sq_msg_taken),
      .wc_msg_valid  (tx_if.wc_msg_valid),
      .wc_msg        (tx_if.wc_msg),
      .wc_msg_taken  (tx_if.wc_msg_taken),
      .fc_msg_valid  (tx_if.fc_msg_valid),
      .fc_msg        (tx_if.fc_msg),
      .fc_msg_taken  (tx_if.fc_msg_taken),
      .flit          (tx_if.flit),
      .flit_valid    (tx_if.flit_valid),
      .share         (tx_if.share),
      .ev_tx_flit    (tx_if.ev_tx_flit),
      .ev_tx_nop     (tx_if.ev_tx_nop)
  );

  // The small build's receive FEC takes beats and runs in tb_beat.
  localparam bit RxFlits = Lanes >= 16;

  if (RxFlits) begin : g_rx
    rgl_rx_fec #(
        .LANES(Lanes)
    ) u_rx_fec (
        .clk          (clk),
        .rst_n        (rx_if.rst_n),
        .link_reset   (rx_if.link_reset),
        .rx_flit      (rx_if.rx_flit),
        .rx_flit_valid(rx_if.rx_flit_valid),
        .rx_beat      (2'd0),
        .flit_words   (rx_if.flit_words),
        .flit_beat    (),
        .flit_count   (rx_if.flit_count),
        .flit_valid   (rx_if.flit_valid),
        .lead_valid   (),
        .lead_beat    (),
        .lead_words   (),
        .lp_valid     (rx_if.lp_valid),
        .good         (rx_if.good),
        .lp           (rx_if.lp),
        .ev_corrected (rx_if.ev_corrected),
        .ev_bad       (rx_if.ev_bad)
    );
  end

  // VECTOR FILES
  flit_t         tx_flit_mem  [MaxVectors];
  logic  [111:0] tx_terms_mem [MaxVectors];
  flit_t         rx_flit_mem  [MaxVectors];
  flit_t         rx_expect_mem[MaxVectors];
  logic  [  7:0] rx_flags_mem [MaxVectors];

  function automatic vector_set load_vectors(string dir);
    vector_set v = new();
    foreach (tx_terms_mem[i]) tx_terms_mem[i] = '1;
    foreach (rx_flags_mem[i]) rx_flags_mem[i] = '1;
    $readmemh({dir, "/tx_flits.hex"}, tx_flit_mem);
    $readmemh({dir, "/tx_terms.hex"}, tx_terms_mem);
    $readmemh({dir, "/rx_flits.hex"}, rx_flit_mem);
    $readmemh({dir, "/rx_expect.hex"}, rx_expect_mem);
    $readmemh({dir, "/rx_flags.hex"}, rx_flags_mem);
    for (int i = 0; i < MaxVectors && tx_terms_mem[i] !== '1; i++) begin
      v.tx_flit.push_back(tx_flit_mem[i]);
      v.tx_crc.push_back(tx_terms_mem[i][63:0]);
      v.tx_parity.push_back(tx_terms_mem[i][111:64]);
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
    if (cycles > 200000) begin
      $error("watchdog: test did not finish");
      $finish;
    end
  end

  initial begin
    string dir;
    vector_set vectors;
    tx_test tx;
    rx_test rx;
    int errors;

    if (!$value$plusargs("vectors=%s", dir)) dir = "dv/tests/cases/fec";
    vectors = load_vectors(dir);
    tx = new(tx_if, vectors, Lanes);
    rx = new(rx_if, vectors);

    tx_if.rst_n = 1'b0;
    rx_if.rst_n = 1'b0;
    tx_if.link_state = `RGL_LINK_DOWN;
    tx_if.pk_share_valid = 1'b0;
    tx_if.rp_valid = 1'b0;
    rx_if.rx_flit_valid = 1'b0;
    rx_if.link_reset = 1'b0;
    repeat (4) @(posedge clk);
    tx_if.rst_n <= 1'b1;
    rx_if.rst_n <= 1'b1;

    if (vectors.tx_flit.size() == 0 || vectors.rx_flit.size() == 0) begin
      $error("no vectors read from %s", dir);
    end else begin
      fork
        tx.run();
        if (RxFlits) rx.run(RandomFlits);
      join
    end

    errors = tx.score.errors + rx.score.errors;
    if (vectors.tx_flit.size() == 0 || vectors.rx_flit.size() == 0 || tx.score.checks == 0
        || (RxFlits && rx.score.checks == 0))
      errors++;
    if (errors == 0) $display("PASS: fec unit test, %0d checks", tx.score.checks + rx.score.checks);
    else $display("FAIL: fec unit test, %0d errors", errors);
    $display("%0d passed, %0d failed", errors == 0 ? 1 : 0, errors == 0 ? 0 : 1);
    if (errors != 0) $fatal(1, "fec unit test failed");
    $finish;
  end

endmodule
