// Cover points of the receive unpacker and the m_rx port, bound into every instance.

`include "rgl_defs.vh"

// a misspelt name in the bind below must fail, not become an implicit net
`default_nettype none

module rgl_cover_rx_unpacker #(
    parameter LANES = 16
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  m_rx_valid,
    input wire                  m_rx_ready,
    input wire  [LANES/2-1:0]   m_rx_seg_valid,
    input wire  [LANES/2-1:0]   m_rx_start,
    input wire  [LANES/2-1:0]   m_rx_end,
    input wire  [LANES/2*3-1:0] m_rx_offset,
    input wire  [LANES/2*3-1:0] m_rx_empty,
    input wire  [LANES/2-1:0]   m_rx_abort,
    input wire  [17:0]          ring_level,
    input wire                  ev_protocol
);

  localparam SEGMENTS = LANES / 2;
  localparam RING_WORDS = (LANES >= 16) ? `RGL_L_RING_WORDS : `RGL_S_RING_WORDS;
  // Full means within two beats of worst-case charge per pool of the ring size, which a
  // sender reaches only with every pool, shared and non-posted included, nearly spent.
  localparam FULL_MARGIN = (LANES >= 16) ?
      4 * 2 * (`RGL_L_FLAG_HDR + `RGL_L_FLAG_DATA) : 4 * 2 * (`RGL_S_FLAG_HDR + `RGL_S_FLAG_DATA);
  localparam [17:0] FULL_LEVEL = RING_WORDS - FULL_MARGIN;
  localparam [17:0] HALF_LEVEL = RING_WORDS / 2;

  wire beat = m_rx_valid && m_rx_ready;
  wire [SEGMENTS-1:0] last_seg = m_rx_seg_valid & ~(m_rx_seg_valid >> 1);

  logic [SEGMENTS-1:0] offset_set;
  logic [SEGMENTS-1:0] stop_inside;

  always_comb begin
    for (int s = 0; s < SEGMENTS; s++) begin
      offset_set[s] = m_rx_seg_valid[s] && m_rx_start[s] && (m_rx_offset[3*s+:3] != 3'd0);
      stop_inside[s] = last_seg[s] && !m_rx_end[s] && (m_rx_empty[3*s+:3] != 3'd0);
    end
  end

  // PORT
  c_backpressure : cover property (@(posedge clk) disable iff (!rst_n) m_rx_valid && !m_rx_ready);
  c_abort :
  cover property (@(posedge clk) disable iff (!rst_n) beat && |(m_rx_seg_valid & m_rx_end &
      m_rx_abort));
  c_all_segments :
  cover property (@(posedge clk) disable iff (!rst_n) beat && &m_rx_seg_valid);
  c_one_segment :
  cover property (@(posedge clk) disable iff (!rst_n) beat && m_rx_seg_valid == SEGMENTS'(1));
  c_start_at_offset : cover property (@(posedge clk) disable iff (!rst_n) beat && |offset_set);
  c_beat_stops_inside_packet :
  cover property (@(posedge clk) disable iff (!rst_n) beat && |stop_inside);

  // RING
  c_ring_half : cover property (@(posedge clk) disable iff (!rst_n) ring_level >= HALF_LEVEL);
  c_ring_full : cover property (@(posedge clk) disable iff (!rst_n) ring_level >= FULL_LEVEL);

  c_protocol_error : cover property (@(posedge clk) disable iff (!rst_n) ev_protocol);

endmodule

bind rgl_rx_unpacker rgl_cover_rx_unpacker #(
    .LANES(LANES)
) u_cover_rx_unpacker (
    .clk           (clk),
    .rst_n         (rst_n),
    .m_rx_valid    (m_rx_valid),
    .m_rx_ready    (m_rx_ready),
    .m_rx_seg_valid(m_rx_seg_valid),
    .m_rx_start    (m_rx_start),
    .m_rx_end      (m_rx_end),
    .m_rx_offset   (m_rx_offset),
    .m_rx_empty    (m_rx_empty),
    .m_rx_abort    (m_rx_abort),
    .ring_level    (ring_level),
    .ev_protocol   (ev_protocol)
);

`default_nettype wire
