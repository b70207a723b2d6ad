`include "rgl_defs.vh"

module rgl_tx_beat_protect_checker #(
    parameter int LANES = 4
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic [LANES*`RGL_LANE_BITS-1:0] s_beat_data,
    input logic                            s_beat_valid,
    input logic [                     1:0] s_beat_index,
    input logic [LANES*`RGL_LANE_BITS-1:0] m_beat_data,
    input logic                            m_beat_valid,
    input logic [                     1:0] m_beat_index
);

  localparam int BeatBits = LANES * `RGL_LANE_BITS;
  localparam int Beats = `RGL_FLIT_BITS / BeatBits;
  localparam int LastBase = (Beats - 1) * BeatBits / 8;
  localparam int MessageBits = 8 * (`RGL_CRC_BYTE - LastBase);  // of the last beat

  // BEAT ORDER
  // A flit's beats come in order. A flit may be cut short, and the next one starts at
  // beat 0; after reset the first beat is beat 0.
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

  // FIXED LATENCY
  logic                valid_q;
  logic [         1:0] index_q;
  logic [BeatBits-1:0] data_q;

  always_ff @(posedge clk) begin
    if (!rst_n) valid_q <= 1'b0;
    else valid_q <= s_beat_valid;
    index_q <= s_beat_index;
    data_q  <= s_beat_data;
  end

  a_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) m_beat_valid == valid_q)
  else $error("protected beat not exactly one cycle after its input");

  a_index :
  assert property (@(posedge clk) disable iff (!rst_n) m_beat_valid |-> m_beat_index == index_q)
  else $error("protected beat index changed");

  // Only the CRC and parity bytes of the last beat are written.
  a_payload_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_beat_valid |-> (m_beat_index == 2'(Beats - 1) ?
      m_beat_data[MessageBits-1:0] == data_q[MessageBits-1:0] : m_beat_data == data_q))
  else $error("payload byte changed in beat %0d", m_beat_index);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(m_beat_valid))
  else $error("beat valid unknown");

  a_known_beat :
  assert property (@(posedge clk) disable iff (!rst_n) m_beat_valid |-> !$isunknown(
      {m_beat_index, m_beat_data}
  ))
  else $error("protected beat unknown");

endmodule

bind rgl_tx_beat_protect rgl_tx_beat_protect_checker #(
    .LANES(LANES)
) u_tx_beat_protect_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .s_beat_data (s_beat_data),
    .s_beat_valid(s_beat_valid),
    .s_beat_index(s_beat_index),
    .m_beat_data (m_beat_data),
    .m_beat_valid(m_beat_valid),
    .m_beat_index(m_beat_index)
);
