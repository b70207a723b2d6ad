// Receive unpacker: prefix parse, receive ring and segment formatter.

`include "rgl_defs.vh"

module rgl_rx_unpacker #(
    parameter LANES   = 16,
    // derived, a flit on the large build and a beat on the small build
    parameter IN_BITS = (LANES >= 16) ? `RGL_PAY_BITS : `RGL_BEAT_BITS
) (
    input  wire                               clk,
    input  wire                               rst_n,
    input  wire                               link_active,
    input  wire                               link_reset,
    input  wire                               in_valid,
    input  wire [            `RGL_BEAT_W-1:0] in_beat,
    input  wire [                IN_BITS-1:0] in_words,
    input  wire [           `RGL_COUNT_W-1:0] in_count,
    input  wire                               in_lead_valid,   // small build only
    input  wire [            `RGL_BEAT_W-1:0] in_lead_beat,
    input  wire [         `RGL_BEAT_BITS-1:0] in_lead_words,
    input  wire                               in_deliver,
    output wire                               m_rx_valid,
    input  wire                               m_rx_ready,
    output wire [(LANES/2)*`RGL_SEG_BITS-1:0] m_rx_data,
    output wire [              (LANES/2)-1:0] m_rx_seg_valid,
    output wire [              (LANES/2)-1:0] m_rx_start,
    output wire [              (LANES/2)-1:0] m_rx_end,
    output wire [            (LANES/2)*3-1:0] m_rx_offset,
    output wire [            (LANES/2)*3-1:0] m_rx_empty,
    output wire [ (LANES/2)*`RGL_CLASS_W-1:0] m_rx_class,
    output wire [   (LANES/2)*`RGL_LEN_W-1:0] m_rx_length,
    output wire [              (LANES/2)-1:0] m_rx_abort,
    output wire [           `RGL_POOLS*4-1:0] ret_hdr,
    output wire [          `RGL_POOLS*12-1:0] ret_data,
    output wire                               ev_protocol
);

  localparam SEGMENTS = LANES / 2;
  // the large build parses a flit a cycle, the small build a beat
  localparam WORDS = (LANES >= 16) ? `RGL_PAY_WORDS : `RGL_BEAT_WORDS;
  // Formatter entries: every word of a flit or beat, or a beat of slots from
  // the ring. On the large build a power of two keeps the slot scans at six
  // levels, and 64 ring words a cycle still drain faster than 59-word flits
  // arrive; on the small build 16 a cycle drain 16-word beats.
  localparam NSRC = (SEGMENTS * `RGL_SEG_WORDS > WORDS) ? SEGMENTS * `RGL_SEG_WORDS : WORDS;

  wire                r5_valid;
  wire [WORDS*32-1:0] r5_words;
  wire [   WORDS-1:0] r5_skip;
  wire [ 2*WORDS-1:0] r5_tag;
  wire [   WORDS-1:0] r5_add;
  wire [   WORDS-1:0] r5_round;
  wire                ring_empty;
  wire [    NSRC-1:0] ring_present;
  wire [    NSRC-1:0] ring_live;
  wire [ NSRC*32-1:0] ring_words;
  wire [  NSRC*2-1:0] ring_tag;
  wire [    NSRC-1:0] ring_add;
  wire [    NSRC-1:0] ring_round;
  wire                ring_take;
  wire                ring_wr_valid;
  // read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        17:0] ring_level;
  wire                ring_stage_conflict;
  /* verilator lint_on UNUSEDSIGNAL */

  // PARSE
  generate
    if (LANES >= 16) begin : g_flit
      // beat index always 0, and no lead beat
      /* verilator lint_off UNUSEDSIGNAL */
      wire [`RGL_BEAT_W-1:0] unused_beat = in_beat;
      wire [`RGL_BEAT_W+`RGL_BEAT_BITS:0] unused_lead = {
        in_lead_valid, in_lead_beat, in_lead_words
      };
      /* verilator lint_on UNUSEDSIGNAL */

      rgl_rx_parse u_parse (
          .clk        (clk),
          .rst_n      (rst_n),
          .link_active(link_active),
          .link_reset (link_reset),
          .in_valid   (in_valid),
          .in_words   (in_words),
          .in_count   (in_count),
          .in_deliver (in_deliver),
          .out_valid  (r5_valid),
          .out_words  (r5_words),
          .out_skip   (r5_skip),
          .out_tag    (r5_tag),
          .out_add    (r5_add),
          .out_round  (r5_round),
          .ev_protocol(ev_protocol)
      );
    end else begin : g_beat
      rgl_rx_beat_parse u_parse (
          .clk          (clk),
          .rst_n        (rst_n),
          .link_active  (link_active),
          .link_reset   (link_reset),
          .in_valid     (in_valid),
          .in_beat      (in_beat),
          .in_words     (in_words),
          .in_count     (in_count),
          .in_lead_valid(in_lead_valid),
          .in_lead_beat (in_lead_beat),
          .in_lead_words(in_lead_words),
          .in_deliver   (in_deliver),
          .out_valid    (r5_valid),
          .out_words    (r5_words),
          .out_skip     (r5_skip),
          .out_tag      (r5_tag),
          .out_add      (r5_add),
          .out_round    (r5_round),
          .ev_protocol  (ev_protocol)
      );
    end
  endgenerate

  rgl_rx_ring #(
      .LANES(LANES),
      .NSRC (NSRC),
      .WORDS(WORDS)
  ) u_ring (
      .clk           (clk),
      .rst_n         (rst_n),
      .link_reset    (link_reset),
      .wr_valid      (ring_wr_valid),
      .wr_offer      (r5_valid),
      .wr_words      (r5_words),
      .wr_skip       (r5_skip),
      .wr_tag        (r5_tag),
      .wr_add        (r5_add),
      .wr_round      (r5_round),
      .empty         (ring_empty),
      .src_present   (ring_present),
      .src_live      (ring_live),
      .src_words     (ring_words),
      .src_tag       (ring_tag),
      .src_add       (ring_add),
      .src_round     (ring_round),
      .take          (ring_take),
      .level         (ring_level),
      .stage_conflict(ring_stage_conflict)
  );

  rgl_rx_format #(
      .LANES(LANES),
      .NSRC (NSRC),
      .WORDS(WORDS)
  ) u_format (
      .clk           (clk),
      .rst_n         (rst_n),
      .link_active   (link_active),
      .link_reset    (link_reset),
      .byp_valid     (r5_valid),
      .byp_words     (r5_words),
      .byp_skip      (r5_skip),
      .byp_tag       (r5_tag),
      .byp_add       (r5_add),
      .byp_round     (r5_round),
      .ring_empty    (ring_empty),
      .src_present   (ring_present),
      .src_live      (ring_live),
      .src_words     (ring_words),
      .src_tag       (ring_tag),
      .src_add       (ring_add),
      .src_round     (ring_round),
      .take          (ring_take),
      .wr_valid      (ring_wr_valid),
      .m_rx_valid    (m_rx_valid),
      .m_rx_ready    (m_rx_ready),
      .m_rx_data     (m_rx_data),
      .m_rx_seg_valid(m_rx_seg_valid),
      .m_rx_start    (m_rx_start),
      .m_rx_end      (m_rx_end),
      .m_rx_offset   (m_rx_offset),
      .m_rx_empty    (m_rx_empty),
      .m_rx_class    (m_rx_class),
      .m_rx_length   (m_rx_length),
      .m_rx_abort    (m_rx_abort),
      .ret_hdr       (ret_hdr),
      .ret_data      (ret_data)
  );

endmodule
