// Lane striping of flit beats to the PHY and flit assembly from it.

`include "rgl_defs.vh"

module rgl_lane_stripe #(
    parameter LANES = 16
) (
    input wire clk,
    input wire rst_n,
    input wire phy_ready,

    // TRANSMIT, T3
    input  wire [LANES*`RGL_LANE_BITS-1:0] tx_flit,        // flit, or beat on the small build
    input  wire                            tx_flit_valid,
    input  wire [                     3:0] tx_share,
    input  wire [LANES*`RGL_LANE_BITS-1:0] tx_beat,        // small build, protected beat in T4
    input  wire [        `RGL_WIDTH_W-1:0] tx_width,       // aligned with T1
    output wire [LANES*`RGL_LANE_BITS-1:0] phy_tx_data,
    output wire                            phy_tx_valid,

    // RECEIVE
    input  wire [LANES*`RGL_LANE_BITS-1:0] phy_rx_data,
    input  wire                            phy_rx_valid,
    input  wire [        `RGL_WIDTH_W-1:0] rx_width,
    input  wire                            rx_switch,
    output wire [LANES*`RGL_LANE_BITS-1:0] rx_flit,        // R1, a 64-byte beat on the small build
    output wire                            rx_flit_valid,
    output wire [         `RGL_BEAT_W-1:0] rx_beat,
    output wire [         `RGL_FIDX_W-1:0] rx_flit_index,
    output wire [         `RGL_FIDX_W-1:0] tx_flit_index
);

  localparam LANE_BYTES = `RGL_LANE_BITS / 8;
  localparam PHY_BITS = LANES * `RGL_LANE_BITS;
  // width codes in use: x16 to x2 on the large build, x4 to x1 on the small one
  localparam WIDTHS = (LANES >= 16) ? 4 : ((LANES >= 8) ? 4 : ((LANES >= 4) ? 3 : 2));

  localparam integer BEATS_FULL_I = 16 / LANES;
  // The small build sends share k in T7 from a 64-byte beat and its delayed copies.
  localparam SMALL = (LANES >= 16) ? 0 : 1;
  localparam [4:0] BEATS_FULL = BEATS_FULL_I[4:0];

  // A width code the build does not have is taken as full width.
  function [`RGL_WIDTH_W-1:0] legal;
    input [`RGL_WIDTH_W-1:0] code;
    begin
      legal = ({30'd0, code} < WIDTHS) ? code : `RGL_WIDTH_FULL;
    end
  endfunction

  function [4:0] beats_of;
    input [`RGL_WIDTH_W-1:0] code;
    begin
      beats_of = BEATS_FULL << code;
    end
  endfunction

  // TRANSMIT WIDTH, T1 TO T3
  // The framing width is registered twice here to line it up with the share at T3.
  reg [`RGL_WIDTH_W-1:0] tx_width_t2_reg;
  reg [`RGL_WIDTH_W-1:0] tx_width_t3_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tx_width_t2_reg <= `RGL_WIDTH_FULL;
      tx_width_t3_reg <= `RGL_WIDTH_FULL;
    end else begin
      tx_width_t2_reg <= legal(tx_width);
      tx_width_t3_reg <= tx_width_t2_reg;
    end
  end

  // STALE SHARES, T3
  // The framing idles for at least one cycle after a slot in which phy_ready was low and
  // restarts there. A share is stale from a cycle with phy_ready low until that idle cycle
  // reaches T3 with phy_ready high in it and the cycle before, since an idle cycle that
  // reaches T3 no later than the rise came from the framing before it restarted.
  reg  phy_ready_reg;
  reg  stale_t3_reg;
  wire stale_t3 = stale_t3_reg | ~phy_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      phy_ready_reg <= 1'b0;
      stale_t3_reg  <= 1'b0;
    end else begin
      phy_ready_reg <= phy_ready;
      stale_t3_reg  <= stale_t3 & (tx_flit_valid | ~phy_ready_reg | ~phy_ready);
    end
  end

  // A stale beat loaded while phy_ready is high is dropped there. One loaded while it is low
  // is sent, and dropped at the output only if phy_ready rises in the cycle it is on phy_tx.
  reg [PHY_BITS-1:0] phy_tx_data_reg;
  reg phy_tx_valid_reg;
  reg phy_tx_stale_reg;

  genvar gw;
  genvar gl;
  genvar gp;
  generate
    if (!SMALL) begin : g_tx_flit
      // TRANSMIT STRIPING
      // Beat byte j goes to lane j mod W at byte position j / W.
      wire [PHY_BITS*WIDTHS-1:0] tx_lanes_by_width;

      for (gw = 0; gw < WIDTHS; gw = gw + 1) begin : g_tx_width
        localparam W = LANES >> gw;
        localparam BEAT_BITS = W * `RGL_LANE_BITS;
        localparam BEATS = `RGL_FLIT_BITS / BEAT_BITS;
        wire [BEAT_BITS-1:0] beat;
        if (BEATS == 1) begin : g_one
          assign beat = tx_flit;
        end else begin : g_many
          wire [BEAT_BITS-1:0] beats[0:BEATS-1];
          genvar gb;
          for (gb = 0; gb < BEATS; gb = gb + 1) begin : g_beat
            assign beats[gb] = tx_flit[gb*BEAT_BITS+:BEAT_BITS];
          end
          assign beat = beats[tx_share[$clog2(BEATS)-1:0]];
        end
        for (gl = 0; gl < LANES; gl = gl + 1) begin : g_lane
          for (gp = 0; gp < LANE_BYTES; gp = gp + 1) begin : g_byte
            if (gl < W) begin : g_used
              assign tx_lanes_by_width[gw*PHY_BITS+gl*`RGL_LANE_BITS+gp*8+:8] = beat[(gp*W+gl)*8+:8];
            end else begin : g_idle
              assign tx_lanes_by_width[gw*PHY_BITS+gl*`RGL_LANE_BITS+gp*8+:8] = 8'd0;
            end
          end
        end
      end

      // Only the widths of the build are selected, so no code reads past the vector.
      reg [PHY_BITS-1:0] tx_lanes;
      integer ti;
      always @(*) begin
        tx_lanes = tx_lanes_by_width[PHY_BITS-1:0];
        for (ti = 1; ti < WIDTHS; ti = ti + 1) begin
          if ({30'd0, tx_width_t3_reg} == ti) tx_lanes = tx_lanes_by_width[ti*PHY_BITS+:PHY_BITS];
        end
      end

      always @(posedge clk) begin
        phy_tx_data_reg <= tx_lanes;
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          phy_tx_valid_reg <= 1'b0;
          phy_tx_stale_reg <= 1'b0;
        end else begin
          phy_tx_valid_reg <= tx_flit_valid & ~(stale_t3 & phy_ready);
          phy_tx_stale_reg <= stale_t3;
        end
      end

      // the protected beat of the small build
      // verilator lint_off UNUSEDSIGNAL
      wire [PHY_BITS-1:0] unused_beat = tx_beat;
      // verilator lint_on UNUSEDSIGNAL
    end else begin : g_tx_beat
      // SHARE FRAMING, T3 TO T6
      // Share j of a beat is loaded in T6 from tap 3 (x4), 2 + j (x2) or 1 + j (x1): tap 1
      // is the protected beat and taps 2 to 4 its copies one to three cycles later. A beat
      // is protected in T3 of its last share at x4 and x2 and in T2 at x1, so each tap is
      // read while it holds the share's own beat. The width travels with the share, so a
      // width change between slots splits no flit.
      localparam STAGES = 3;  // T4 to T6
      wire [1:0] part_t3;
      wire [2:0] tap_t3;
      reg [STAGES-1:0] valid_pipe_reg;
      reg [STAGES-1:0] stale_pipe_reg;
      reg [2*STAGES-1:0] part_pipe_reg;
      reg [3*STAGES-1:0] tap_pipe_reg;
      reg [`RGL_WIDTH_W*STAGES-1:0] width_pipe_reg;
      reg [PHY_BITS-1:0] tap2_reg;
      reg [PHY_BITS-1:0] tap3_reg;
      reg [PHY_BITS-1:0] tap4_reg;

      assign part_t3 = (tx_width_t3_reg == `RGL_WIDTH_FULL) ? 2'd0 :
          (tx_width_t3_reg == `RGL_WIDTH_HALF) ? {1'b0, tx_share[0]} : tx_share[1:0];
      assign tap_t3 = (tx_width_t3_reg == `RGL_WIDTH_FULL) ? 3'd3 :
          (tx_width_t3_reg == `RGL_WIDTH_HALF) ? {2'b01, tx_share[0]} : {1'b0, tx_share[1:0]} + 3'd1;

      always @(posedge clk) begin
        if (!rst_n) begin
          valid_pipe_reg <= {STAGES{1'b0}};
          stale_pipe_reg <= {STAGES{1'b0}};
          part_pipe_reg  <= {2 * STAGES{1'b0}};
          tap_pipe_reg   <= {3 * STAGES{1'b0}};
          width_pipe_reg <= {`RGL_WIDTH_W * STAGES{1'b0}};
        end else begin
          valid_pipe_reg <= {valid_pipe_reg[STAGES-2:0], tx_flit_valid};
          stale_pipe_reg <= {stale_pipe_reg[STAGES-2:0] | {(STAGES - 1) {~phy_ready}}, stale_t3};
          part_pipe_reg  <= {part_pipe_reg[2*STAGES-3:0], part_t3};
          tap_pipe_reg   <= {tap_pipe_reg[3*STAGES-4:0], tap_t3};
          width_pipe_reg <= {width_pipe_reg[`RGL_WIDTH_W*(STAGES-1)-1:0], tx_width_t3_reg};
        end
      end

      always @(posedge clk) begin
        tap2_reg <= tx_beat;
        tap3_reg <= tap2_reg;
        tap4_reg <= tap3_reg;
      end

      // Every share leaves from the protected beat.
      // verilator lint_off UNUSEDSIGNAL
      wire [PHY_BITS-1:0] unused_flit = tx_flit;
      // verilator lint_on UNUSEDSIGNAL

      // SOURCE BEAT, T6
      wire [1:0] part_t6 = part_pipe_reg[2*STAGES-1-:2];
      wire [2:0] tap_t6 = tap_pipe_reg[3*STAGES-1-:3];
      wire [`RGL_WIDTH_W-1:0] width_t6 = width_pipe_reg[`RGL_WIDTH_W*STAGES-1-:`RGL_WIDTH_W];
      reg [PHY_BITS-1:0] source;

      always @(*) begin
        case (tap_t6)
          3'd1: source = tx_beat;
          3'd2: source = tap2_reg;
          3'd3: source = tap3_reg;
          default: source = tap4_reg;
        endcase
      end

      // TRANSMIT STRIPING
      // Share byte j goes to lane j mod W at byte position j / W.
      wire [PHY_BITS*WIDTHS-1:0] tx_lanes_by_width;

      for (gw = 0; gw < WIDTHS; gw = gw + 1) begin : g_tx_width
        localparam W = LANES >> gw;
        localparam SHARE_BITS = W * `RGL_LANE_BITS;
        localparam PARTS = PHY_BITS / SHARE_BITS;
        wire [SHARE_BITS-1:0] parts[0:PARTS-1];
        wire [SHARE_BITS-1:0] share_bits;
        genvar gb;
        for (gb = 0; gb < PARTS; gb = gb + 1) begin : g_part
          assign parts[gb] = source[gb*SHARE_BITS+:SHARE_BITS];
        end
        if (PARTS == 1) begin : g_whole
          assign share_bits = parts[0];
        end else begin : g_split
          assign share_bits = parts[part_t6[$clog2(PARTS)-1:0]];
        end
        for (gl = 0; gl < LANES; gl = gl + 1) begin : g_lane
          for (gp = 0; gp < LANE_BYTES; gp = gp + 1) begin : g_byte
            if (gl < W) begin : g_used
              assign tx_lanes_by_width[gw*PHY_BITS+gl*`RGL_LANE_BITS+gp*8+:8] =
                  share_bits[(gp*W+gl)*8+:8];
            end else begin : g_idle
              assign tx_lanes_by_width[gw*PHY_BITS+gl*`RGL_LANE_BITS+gp*8+:8] = 8'd0;
            end
          end
        end
      end

      reg [PHY_BITS-1:0] tx_lanes;
      integer ti;
      always @(*) begin
        tx_lanes = tx_lanes_by_width[PHY_BITS-1:0];
        for (ti = 1; ti < WIDTHS; ti = ti + 1) begin
          if ({30'd0, width_t6} == ti) tx_lanes = tx_lanes_by_width[ti*PHY_BITS+:PHY_BITS];
        end
      end

      always @(posedge clk) begin
        phy_tx_data_reg <= tx_lanes;
      end

      // a share in flight when phy_ready falls is stale too
      wire stale_t6 = stale_pipe_reg[STAGES-1] | ~phy_ready;

      always @(posedge clk) begin
        if (!rst_n) begin
          phy_tx_valid_reg <= 1'b0;
          phy_tx_stale_reg <= 1'b0;
        end else begin
          phy_tx_valid_reg <= valid_pipe_reg[STAGES-1] & ~(stale_t6 & phy_ready);
          phy_tx_stale_reg <= stale_t6;
        end
      end
    end
  endgenerate

  // TRANSMIT FLIT INDEX
  // Counts flits whose last share has passed T3 since the framing restarted.
  reg [`RGL_FIDX_W-1:0] tx_index_reg;
  wire tx_last = tx_flit_valid & ({1'b0, tx_share} == beats_of(tx_width_t3_reg) - 5'd1);

  always @(posedge clk) begin
    if (!rst_n || stale_t3) begin
      tx_index_reg <= {`RGL_FIDX_W{1'b0}};
    end else if (tx_last) begin
      tx_index_reg <= tx_index_reg + 1'b1;
    end
  end

  // RECEIVE FRAMING
  // Framing restarts on the first valid beat after phy_ready rises. A switch takes effect at
  // the start of the flit two after the one on rx_flit when rx_switch is seen.
  reg restart_reg;
  reg [3:0] beat_reg;
  reg [`RGL_WIDTH_W-1:0] width_reg;
  reg switch_pending_reg;
  reg [`RGL_WIDTH_W-1:0] switch_width_reg;
  reg [`RGL_FIDX_W-1:0] switch_index_reg;
  reg [`RGL_FIDX_W-1:0] start_index_reg;  // index of the next flit to start
  reg [`RGL_FIDX_W-1:0] flit_index_reg;  // index of the flit in assembly
  reg [`RGL_FIDX_W-1:0] rx_index_reg;
  reg rx_valid_reg;

  wire beat_in = phy_rx_valid & phy_ready;
  wire flit_start = beat_in & (restart_reg | (beat_reg == 4'd0));
  wire [`RGL_FIDX_W-1:0] this_start_index = restart_reg ? {`RGL_FIDX_W{1'b0}} : start_index_reg;
  wire take_switch = flit_start & switch_pending_reg & ~restart_reg &
      (this_start_index == switch_index_reg);
  wire [`RGL_WIDTH_W-1:0] beat_width = restart_reg ? legal(
      rx_width
  ) : (take_switch ? switch_width_reg : width_reg);
  wire [3:0] beat_index = (restart_reg | flit_start) ? 4'd0 : beat_reg;
  wire [4:0] beat_count = beats_of(beat_width);
  wire flit_end = beat_in & ({1'b0, beat_index} == beat_count - 5'd1);

  always @(posedge clk) begin
    if (!rst_n || !phy_ready) begin
      restart_reg <= 1'b1;
      beat_reg <= 4'd0;
      width_reg <= `RGL_WIDTH_FULL;
      switch_pending_reg <= 1'b0;
      switch_width_reg <= `RGL_WIDTH_FULL;
      switch_index_reg <= {`RGL_FIDX_W{1'b0}};
      start_index_reg <= {`RGL_FIDX_W{1'b0}};
      flit_index_reg <= {`RGL_FIDX_W{1'b0}};
    end else begin
      if (beat_in) begin
        restart_reg <= 1'b0;
        width_reg <= beat_width;
        beat_reg <= flit_end ? 4'd0 : beat_index + 4'd1;
      end
      if (flit_start) begin
        start_index_reg <= this_start_index + 1'b1;
        flit_index_reg  <= this_start_index;
      end
      if (rx_switch) begin
        switch_pending_reg <= 1'b1;
        switch_width_reg   <= legal(rx_width);
        switch_index_reg   <= rx_index_reg + {{(`RGL_FIDX_W - 2) {1'b0}}, 2'd2};
      end else if (take_switch) begin
        switch_pending_reg <= 1'b0;
      end
    end
  end

  // RECEIVE ASSEMBLY
  // The large build assembles whole flits and the small build 64-byte beats, both the size of
  // a full-width PHY beat. Each byte is loaded from its fixed lane and position for the width
  // in use, when the PHY beat index within the assembled unit matches.
  localparam ASM_BYTES = PHY_BITS / 8;
  localparam FLIT_ASM = ASM_BYTES == `RGL_FLIT_BYTES;

  // the 64-byte beat of the flit and whether this PHY beat completes it
  wire [3:0] part_mask = (4'd1 << beat_width) - 4'd1;
  // verilator lint_off UNUSEDSIGNAL
  wire [3:0] unit_index = beat_index >> beat_width;  // at most 3 on the small build
  // verilator lint_on UNUSEDSIGNAL
  wire unit_end = FLIT_ASM ? flit_end : beat_in & ((beat_index & part_mask) == part_mask);

  reg [PHY_BITS-1:0] assembly_reg;
  reg [PHY_BITS-1:0] assembly_next;
  reg [PHY_BITS-1:0] rx_flit_reg;
  reg [`RGL_BEAT_W-1:0] rx_beat_reg;

  genvar gi;
  generate
    for (gi = 0; gi < ASM_BYTES; gi = gi + 1) begin : g_rx_byte
      wire [  WIDTHS-1:0] hit;
      wire [8*WIDTHS-1:0] source;
      for (gw = 0; gw < WIDTHS; gw = gw + 1) begin : g_width
        localparam W = LANES >> gw;
        localparam BEAT_BYTES = LANE_BYTES * W;
        localparam J = gi % BEAT_BYTES;
        localparam integer BEAT = gi / BEAT_BYTES;
        localparam [3:0] PART_MASK = FLIT_ASM ? 4'hf : (4'd1 << gw) - 4'd1;
        assign hit[gw] = (beat_width == gw) && ((beat_index & PART_MASK) == BEAT[3:0]);
        assign source[gw*8+:8] = phy_rx_data[(J%W)*`RGL_LANE_BITS+(J/W)*8+:8];
      end
      reg [7:0] value;
      integer wi;
      always @(*) begin
        value = assembly_reg[gi*8+:8];
        for (wi = 0; wi < WIDTHS; wi = wi + 1) begin
          if (beat_in && hit[wi]) value = source[wi*8+:8];
        end
      end
      always @(*) assembly_next[gi*8+:8] = value;
    end
  endgenerate

  always @(posedge clk) begin
    assembly_reg <= assembly_next;
    if (unit_end) rx_flit_reg <= assembly_next;
  end

  // The flit index moves with the flit's last beat, so it names the flit on rx_flit in R1 on
  // both builds.
  always @(posedge clk) begin
    if (!rst_n || !phy_ready) begin
      rx_valid_reg <= 1'b0;
      rx_beat_reg  <= {`RGL_BEAT_W{1'b0}};
      rx_index_reg <= {`RGL_FIDX_W{1'b0}};
    end else begin
      rx_valid_reg <= unit_end;
      if (unit_end) rx_beat_reg <= FLIT_ASM ? {`RGL_BEAT_W{1'b0}} : unit_index[`RGL_BEAT_W-1:0];
      if (flit_end) rx_index_reg <= flit_start ? this_start_index : flit_index_reg;
    end
  end

  // OUTPUTS
  assign phy_tx_data = phy_tx_data_reg;
  assign phy_tx_valid = phy_tx_valid_reg & ~(phy_tx_stale_reg & phy_ready);
  assign rx_flit = rx_flit_reg;
  assign rx_flit_valid = rx_valid_reg;
  assign rx_beat = rx_beat_reg;
  assign rx_flit_index = rx_index_reg;
  assign tx_flit_index = tx_index_reg;

endmodule
