// Assertions on the receive unpacker, bound into every instance.

module rgl_rx_unpacker_checker #(
    parameter LANES = 16,
    parameter NSRC  = 64
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     link_reset,
    input wire                     m_rx_valid,
    input wire                     m_rx_ready,
    input wire [(LANES/2)*256-1:0] m_rx_data,
    input wire [    (LANES/2)-1:0] m_rx_seg_valid,
    input wire [    (LANES/2)-1:0] m_rx_start,
    input wire [    (LANES/2)-1:0] m_rx_end,
    input wire [  (LANES/2)*3-1:0] m_rx_offset,
    input wire [  (LANES/2)*3-1:0] m_rx_empty,
    input wire [  (LANES/2)*2-1:0] m_rx_class,
    input wire [  (LANES/2)*8-1:0] m_rx_length,
    input wire [    (LANES/2)-1:0] m_rx_abort,
    input wire [             17:0] ring_level,
    input wire                     ring_stage_conflict,
    input wire                     ring_empty,
    input wire                     ring_take
);

  localparam SEGMENTS = LANES / 2;
  localparam RING_WORDS = (LANES >= 16) ? 32768 : 8192;

  // PACKET BALANCE across beats
  reg open_reg;
  reg beat_open;
  reg beat_ok;
  reg seg_open;
  reg seen_gap;
  integer s;

  always @* begin
    beat_open = open_reg;
    beat_ok   = 1'b1;
    seen_gap  = 1'b0;
    for (s = 0; s < SEGMENTS; s = s + 1) begin
      if (!m_rx_seg_valid[s]) begin
        seen_gap = 1'b1;
        if (m_rx_start[s] || m_rx_end[s] || m_rx_abort[s]) beat_ok = 1'b0;
      end else begin
        if (seen_gap) beat_ok = 1'b0;
        if (m_rx_abort[s] && !m_rx_end[s]) beat_ok = 1'b0;
        if (m_rx_offset[3*s+:3] != 3'd0 && !(m_rx_start[s] && m_rx_end[s])) beat_ok = 1'b0;
        seg_open = beat_open;
        if (m_rx_start[s] && m_rx_offset[3*s+:3] == 3'd0) begin
          // a segment that starts at word 0 carries no continuation
          if (seg_open) beat_ok = 1'b0;
          seg_open = 1'b1;
        end else if (!seg_open) begin
          beat_ok = 1'b0;
        end
        if (m_rx_end[s]) begin
          seg_open = 1'b0;
        end
        if (m_rx_start[s] && m_rx_offset[3*s+:3] != 3'd0) begin
          seg_open = 1'b1;
          // the second packet must run past the segment end
          if (m_rx_empty[3*s+:3] != 3'd0 && (s + 1 < SEGMENTS && m_rx_seg_valid[(s+1)%SEGMENTS]))
            beat_ok = 1'b0;
        end
        if (seg_open && m_rx_empty[3*s+:3] != 3'd0 &&
            (s + 1 < SEGMENTS && m_rx_seg_valid[(s+1)%SEGMENTS]))
          beat_ok = 1'b0;
        beat_open = seg_open;
      end
    end
    if (m_rx_seg_valid == {SEGMENTS{1'b0}}) beat_ok = 1'b0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg <= 1'b0;
    end else if (m_rx_valid && m_rx_ready) begin
      open_reg <= beat_open;
    end
  end

  // HANDSHAKE
  a_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rx_valid && !m_rx_ready |=> m_rx_valid && $stable(
      m_rx_data
  ) && $stable(
      m_rx_seg_valid
  ) && $stable(
      m_rx_start
  ) && $stable(
      m_rx_end
  ) && $stable(
      m_rx_offset
  ) && $stable(
      m_rx_empty
  ) && $stable(
      m_rx_class
  ) && $stable(
      m_rx_length
  ) && $stable(
      m_rx_abort
  ));

  a_beat_rules :
  assert property (@(posedge clk) disable iff (!rst_n) m_rx_valid |-> beat_ok);

  a_no_valid_in_reset :
  assert property (@(posedge clk) !rst_n |=> !m_rx_valid);

  // RING
  a_ring_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ring_level <= RING_WORDS);

  a_staging_free :
  assert property (@(posedge clk) disable iff (!rst_n || link_reset) !ring_stage_conflict);

  // the registered empty flag agrees with the pointers
  a_empty_level :
  assert property (@(posedge clk) disable iff (!rst_n) ring_empty |-> ring_level == 18'd0);

  // the chunk is taken only into a free output register
  a_take_loads :
  assert property (@(posedge clk) disable iff (!rst_n) ring_take |-> !m_rx_valid || m_rx_ready);

endmodule

bind rgl_rx_unpacker rgl_rx_unpacker_checker #(
    .LANES(LANES),
    .NSRC (NSRC)
) u_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .link_reset         (link_reset),
    .m_rx_valid         (m_rx_valid),
    .m_rx_ready         (m_rx_ready),
    .m_rx_data          (m_rx_data),
    .m_rx_seg_valid     (m_rx_seg_valid),
    .m_rx_start         (m_rx_start),
    .m_rx_end           (m_rx_end),
    .m_rx_offset        (m_rx_offset),
    .m_rx_empty         (m_rx_empty),
    .m_rx_class         (m_rx_class),
    .m_rx_length        (m_rx_length),
    .m_rx_abort         (m_rx_abort),
    .ring_level         (ring_level),
    .ring_stage_conflict(ring_stage_conflict),
    .ring_empty         (ring_empty),
    .ring_take          (ring_take)
);
