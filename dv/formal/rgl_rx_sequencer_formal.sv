// Formal harness of the receive sequencer: flits are delivered in sequence order, each once.

`include "rgl_defs.vh"

module rgl_rx_sequencer_formal #(
    parameter LANES = 4
) (
    input wire clk,
    input wire rst_n,

    input wire [`RGL_LINK_W-1:0] link_state,
    input wire [            8:0] hold_room,
    input wire [           15:0] nak_retry,
    input wire [            7:0] held_repeat,
    input wire [`RGL_WIDTH_W-1:0] tx_width,

    input wire [  `RGL_SEQ_W-1:0] fe_flit_tag,
    input wire [`RGL_COUNT_W-1:0] fe_flit_count,
    input wire                    fe_flit_start,
    input wire                    fe_good,
    input wire [   `RGL_LP_W-1:0] fe_lp,
    input wire                    msg_taken
);

  localparam SEQ_W = `RGL_SEQ_W;
  localparam BEAT_BITS = `RGL_BEAT_BITS;

  // FLIT STREAM
  // A flit comes as four beats in consecutive cycles from fe_flit_start, at
  // most one flit per four cycles. Only a tag in the low bits of beat 0 is
  // followed; it is the flit's sequence number. The link payload comes two
  // cycles after beat 0, as from the FEC.
  reg  [`RGL_BEAT_W-1:0] beat_reg;  // next beat of the flit in progress
  reg                    more_reg;  // beats 1 to 3 are due
  reg  [      SEQ_W-1:0] tag_reg;
  reg  [`RGL_COUNT_W-1:0] count_reg;

  wire fe_flit_valid = fe_flit_start | more_reg;
  wire [`RGL_BEAT_W-1:0] fe_flit_beat = fe_flit_start ? {`RGL_BEAT_W{1'b0}} : beat_reg;
  wire [SEQ_W-1:0] flit_tag = fe_flit_start ? fe_flit_tag : tag_reg;
  wire [`RGL_COUNT_W-1:0] flit_count = fe_flit_start ? fe_flit_count : count_reg;
  wire [BEAT_BITS-1:0] fe_flit_words = {{(BEAT_BITS - SEQ_W) {1'b0}}, flit_tag};

  reg                      arrive_r3_reg;
  reg                      arrive_r4_reg;
  reg  [        SEQ_W-1:0] tag_r3_reg;
  reg  [        SEQ_W-1:0] tag_r4_reg;
  reg                      active_reg;
  reg                      first_reg = 1'b1;

  always @(posedge clk) begin
    first_reg <= 1'b0;
    if (!rst_n) begin
      more_reg <= 1'b0;
      beat_reg <= {`RGL_BEAT_W{1'b0}};
      arrive_r3_reg <= 1'b0;
      arrive_r4_reg <= 1'b0;
      active_reg <= 1'b0;
    end else begin
      if (fe_flit_valid) begin
        more_reg <= fe_flit_beat != `RGL_BEAT_W'(`RGL_BEATS - 1);
        beat_reg <= fe_flit_beat + 1'b1;
      end
      arrive_r3_reg <= fe_flit_start;
      arrive_r4_reg <= arrive_r3_reg;
      active_reg <= (link_state == `RGL_LINK_ACTIVE);
    end
    if (fe_flit_start) begin
      tag_reg <= fe_flit_tag;
      count_reg <= fe_flit_count;
    end
    tag_r3_reg <= flit_tag;
    tag_r4_reg <= tag_r3_reg;
  end

  wire fe_lp_valid = arrive_r4_reg;
  wire link_reset = active_reg & (link_state != `RGL_LINK_ACTIVE);

  always @(*) begin
    if (first_reg) assume (!rst_n);
    if (more_reg) assume (!fe_flit_start);
    assume (link_state != 2'd3);
    if (fe_lp_valid) assume (fe_lp[`RGL_LP_SEQ] == tag_r4_reg);
  end

  // UNIT
  wire                   upk_valid;
  wire [  BEAT_BITS-1:0] upk_words;
  wire [`RGL_BEAT_W-1:0] upk_beat;
  wire                   upk_deliver;

  rgl_rx_sequencer #(
      .LANES(LANES)
  ) u_sequencer (
      .clk          (clk),
      .rst_n        (rst_n),
      .link_state   (link_state),
      .link_reset   (link_reset),
      .hold_room    (hold_room),
      .nak_retry    (nak_retry),
      .held_repeat  (held_repeat),
      .tx_width     (tx_width),
      .fe_flit_words(fe_flit_words),
      .fe_flit_beat (fe_flit_beat),
      .fe_flit_count(flit_count),
      .fe_flit_valid(fe_flit_valid),
      .fe_lp_valid  (fe_lp_valid),
      .fe_good      (fe_good),
      .fe_lp        (fe_lp),
      .fe_lead_valid(1'b0),
      .fe_lead_beat (2'd0),
      .fe_lead_words({`RGL_BEAT_BITS{1'b0}}),
      .upk_valid    (upk_valid),
      .upk_words    (upk_words),
      .upk_beat     (upk_beat),
      .upk_count    (),
      .upk_deliver  (upk_deliver),
      .upk_lead_valid(),
      .upk_lead_beat(),
      .upk_lead_words(),
      .ack_seq      (),
      .msg_valid    (),
      .msg          (),
      .msg_taken    (msg_taken),
      .ev_duplicate (),
      .ev_held      (),
      .ev_nak_sent  (),
      .ev_gbn_nak   (),
      .ev_rx_flit   ()
  );

  // DELIVERIES
  // Beat 0 shown at R2 is delivered by upk_deliver at R4.
  reg             shown_r3_reg;
  reg             shown_r4_reg;
  reg [SEQ_W-1:0] shown_r3_tag_reg;
  reg [SEQ_W-1:0] shown_r4_tag_reg;
  reg [SEQ_W-1:0] next_reg;  // number due next

  always @(posedge clk) begin
    if (!rst_n || link_reset) begin
      shown_r3_reg <= 1'b0;
      shown_r4_reg <= 1'b0;
      next_reg <= {SEQ_W{1'b0}};
    end else begin
      shown_r3_reg <= upk_valid & (upk_beat == {`RGL_BEAT_W{1'b0}});
      shown_r4_reg <= shown_r3_reg;
      if (upk_deliver) next_reg <= next_reg + 1'b1;
    end
    shown_r3_tag_reg <= upk_words[SEQ_W-1:0];
    shown_r4_tag_reg <= shown_r3_tag_reg;
  end

  // PROPERTY
  // Every delivery carries the number due, so numbers leave in order, none twice
  // and none skipped.
  always @(*) begin
    if (rst_n && upk_deliver) begin
      a_delivered_in_order : assert (shown_r4_reg && shown_r4_tag_reg == next_reg);
    end
  end

endmodule
