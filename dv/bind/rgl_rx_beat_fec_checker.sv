`include "rgl_defs.vh"

module rgl_rx_beat_fec_checker #(
    parameter int LANES = 4
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            s_beat_valid,
    input logic [                     1:0] s_beat_index,
    input logic [LANES*`RGL_LANE_BITS-1:0] m_beat_data,
    input logic                            m_beat_valid,
    input logic [                     1:0] m_beat_index,
    input logic [        `RGL_COUNT_W-1:0] flit_count,
    input logic                            m_lead_valid,
    input logic [                     1:0] m_lead_index,
    input logic                            lp_valid,
    input logic                            good,
    input logic                            ev_corrected,
    input logic                            ev_bad
);

  localparam int Beats = `RGL_FLIT_BITS / (LANES * `RGL_LANE_BITS);

  // BEAT ORDER
  logic       open_q;
  logic [1:0] next_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      next_q <= 2'd0;
    end else if (s_beat_valid) begin
      open_q <= s_beat_index != 2'(Beats - 1);
      next_q <= s_beat_index + 2'd1;
    end
  end

  a_beat_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_beat_valid && s_beat_index != 2'd0 |-> open_q && s_beat_index == next_q)
  else $error("beat %0d out of order", s_beat_index);

  // FIXED DEPTH
  // Corrected beat b is out in R2+b and the check result in R4, R1 being the cycle of the
  // last beat in.
  wire flit_end = s_beat_valid && s_beat_index == 2'(Beats - 1);
  logic [Beats-1:0] end_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) end_pipe <= '0;
    else end_pipe <= {end_pipe[Beats-2:0], flit_end};
  end

  a_flit_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) flit_end |-> end_pipe[Beats-2:0] == '0)
  else $error("flits closer than one beat each");

  a_beat_depth :
  assert property (@(posedge clk) disable iff (!rst_n) m_beat_valid == |end_pipe)
  else $error("corrected beat out of its fixed cycle");

  generate
    for (genvar b = 0; b < Beats; b++) begin : g_beat
      a_beat_index :
      assert property (@(posedge clk) disable iff (!rst_n) end_pipe[b] |-> m_beat_index == 2'(b))
      else $error("corrected beat %0d not in cycle R2+%0d", m_beat_index, b);
    end
  endgenerate

  a_lead_with_beat0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_lead_valid |-> m_beat_valid && m_beat_index == 2'd0 && m_lead_index != 2'd0)
  else $error("lead beat %0d not with beat 0", m_lead_index);

  a_r4_depth :
  assert property (@(posedge clk) disable iff (!rst_n) lp_valid == end_pipe[2])
  else $error("check result not three cycles after the last beat");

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
      {m_beat_valid, lp_valid, good, ev_corrected, ev_bad}
  ))
  else $error("control output unknown");

  a_known_beat :
  assert property (@(posedge clk) disable iff (!rst_n) m_beat_valid |-> !$isunknown(
      {m_beat_index, m_beat_data}
  ))
  else $error("corrected beat unknown");

  a_known_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_beat_valid && m_beat_index == 2'd0 |-> !$isunknown(
      flit_count
  ))
  else $error("used-word count unknown with beat 0");

endmodule

bind rgl_rx_beat_fec rgl_rx_beat_fec_checker #(
    .LANES(LANES)
) u_rx_beat_fec_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .s_beat_valid(s_beat_valid),
    .s_beat_index(s_beat_index),
    .m_beat_data (m_beat_data),
    .m_beat_valid(m_beat_valid),
    .m_beat_index(m_beat_index),
    .flit_count  (flit_count),
    .m_lead_valid(m_lead_valid),
    .m_lead_index(m_lead_index),
    .lp_valid    (lp_valid),
    .good        (good),
    .ev_corrected(ev_corrected),
    .ev_bad      (ev_bad)
);
