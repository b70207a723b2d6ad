// Receive FEC: whole flits on the large build, 64-byte beats on the small build.

`include "rgl_defs.vh"

module rgl_rx_fec #(
    parameter LANES = 16
) (
    input wire clk,
    input wire rst_n,
    input wire link_reset,

    // FLIT OR BEAT IN, LAST IN R1
    input wire [LANES*`RGL_LANE_BITS-1:0] rx_flit,
    input wire                            rx_flit_valid,
    input wire [         `RGL_BEAT_W-1:0] rx_beat,

    // CORRECTED PAYLOAD FROM R2, ONE BEAT A CYCLE ON THE SMALL BUILD
    output wire [(LANES >= 16 ? `RGL_PAY_BITS : `RGL_BEAT_BITS)-1:0] flit_words,
    output wire [                                   `RGL_BEAT_W-1:0] flit_beat,
    output wire [                                  `RGL_COUNT_W-1:0] flit_count,
    output wire                                                      flit_valid,

    // LEAD BEAT, R2, small build only
    output wire                      lead_valid,
    output wire [ `RGL_BEAT_W-1:0]   lead_beat,
    output wire [`RGL_BEAT_BITS-1:0] lead_words,

    // CHECK RESULT, R4
    output wire                 lp_valid,
    output wire                 good,
    output wire [`RGL_LP_W-1:0] lp,
    output wire                 ev_corrected,
    output wire                 ev_bad
);

  generate
    if (LANES >= 16) begin : g_flit
      // The whole flit comes in one beat, always beat 0.
      // verilator lint_off UNUSEDSIGNAL
      wire [`RGL_BEAT_W-1:0] unused_beat = rx_beat;
      // verilator lint_on UNUSEDSIGNAL

      rgl_rx_flit_fec u_flit_fec (
          .clk          (clk),
          .rst_n        (rst_n),
          .link_reset   (link_reset),
          .rx_flit      (rx_flit),
          .rx_flit_valid(rx_flit_valid),
          .flit_words   (flit_words),
          .flit_count   (flit_count),
          .flit_valid   (flit_valid),
          .lp_valid     (lp_valid),
          .good         (good),
          .lp           (lp),
          .ev_corrected (ev_corrected),
          .ev_bad       (ev_bad)
      );

      assign flit_beat = {`RGL_BEAT_W{1'b0}};
      assign lead_valid = 1'b0;
      assign lead_beat = {`RGL_BEAT_W{1'b0}};
      assign lead_words = {`RGL_BEAT_BITS{1'b0}};
    end else begin : g_beat
      // Beats are checked around a link reset too, as whole flits are.
      // verilator lint_off UNUSEDSIGNAL
      wire unused_reset = link_reset;
      // verilator lint_on UNUSEDSIGNAL

      rgl_rx_beat_fec #(
          .LANES(LANES)
      ) u_beat_fec (
          .clk         (clk),
          .rst_n       (rst_n),
          .s_beat_data (rx_flit),
          .s_beat_valid(rx_flit_valid),
          .s_beat_index(rx_beat),
          .m_beat_data (flit_words),
          .m_beat_valid(flit_valid),
          .m_beat_index(flit_beat),
          .flit_count  (flit_count),
          .m_lead_valid(lead_valid),
          .m_lead_index(lead_beat),
          .m_lead_data (lead_words),
          .lp_valid    (lp_valid),
          .good        (good),
          .lp          (lp),
          .ev_corrected(ev_corrected),
          .ev_bad      (ev_bad)
      );
    end
  endgenerate

endmodule
