// Receive prefix parse: decode, pointer doubling and the chain from the carry, one stage each.

`include "rgl_defs.vh"

module rgl_rx_parse (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        link_active,
    input  wire                        link_reset,
    input  wire                        in_valid,     // R2
    input  wire [   `RGL_PAY_BITS-1:0] in_words,
    input  wire [    `RGL_COUNT_W-1:0] in_count,
    input  wire                        in_deliver,   // R4
    output wire                        out_valid,    // R5, delivered flit
    output wire [   `RGL_PAY_BITS-1:0] out_words,
    output wire [  `RGL_PAY_WORDS-1:0] out_skip,
    output wire [2*`RGL_PAY_WORDS-1:0] out_tag,
    output wire [  `RGL_PAY_WORDS-1:0] out_add,      // takes a client slot, delivered flit
    output wire [  `RGL_PAY_WORDS-1:0] out_round,    // rounds up to a segment
    output wire                        ev_protocol
);

  localparam WORDS = `RGL_PAY_WORDS;
  localparam NODES = 64;  // pointer tables padded to the pointer range
  localparam CW = 9;  // carry, 0 to 256 body words
  localparam HW = 16;  // one pointer, two-hot

  // R3 REGISTERS
  wire                     r3_valid;
  wire [`RGL_PAY_BITS-1:0] r3_words;
  wire [              6:0] r3_count;
  wire [        WORDS-1:0] r3_marker;
  wire [        WORDS-1:0] r3_bad;
  wire [        NODES-1:0] r3_short;
  wire [        NODES-1:0] r3_below;
  wire [        NODES-1:0] r3_cross;
  wire [        NODES-1:0] r3_exact;
  wire [     NODES*CW-1:0] r3_node_exit;
  wire [     NODES*HW-1:0] r3_ptr1;
  wire [     NODES*HW-1:0] r3_ptr2;
  wire [     NODES*HW-1:0] r3_ptr4;

  // R4 REGISTERS
  wire                     r4_valid;
  wire [`RGL_PAY_BITS-1:0] r4_words;
  wire [              6:0] r4_count;
  wire [        WORDS-1:0] r4_marker;
  wire [        WORDS-1:0] r4_bad;
  wire [        NODES-1:0] r4_short;
  wire [        NODES-1:0] r4_below;
  wire [        NODES-1:0] r4_cross;
  wire [        NODES-1:0] r4_exact;
  wire [     NODES*CW-1:0] r4_node_exit;
  wire [  NODES*NODES-1:0] r4_reach;
  wire [   NODES*HW*3-1:0] r4_mid;
  wire [     NODES*HW-1:0] r4_far;
  wire [      WORDS*7-1:0] r4_short_end;

  rgl_rx_parse_decode u_decode (
      .clk         (clk),
      .rst_n       (rst_n),
      .link_active (link_active),
      .link_reset  (link_reset),
      .in_valid    (in_valid),
      .in_words    (in_words),
      .in_count    (in_count),
      .r3_valid    (r3_valid),
      .r3_words    (r3_words),
      .r3_count    (r3_count),
      .r3_marker   (r3_marker),
      .r3_bad      (r3_bad),
      .r3_short    (r3_short),
      .r3_below    (r3_below),
      .r3_cross    (r3_cross),
      .r3_exact    (r3_exact),
      .r3_node_exit(r3_node_exit),
      .r3_ptr1     (r3_ptr1),
      .r3_ptr2     (r3_ptr2),
      .r3_ptr4     (r3_ptr4)
  );

  rgl_rx_parse_double u_double (
      .clk         (clk),
      .rst_n       (rst_n),
      .link_active (link_active),
      .link_reset  (link_reset),
      .r3_valid    (r3_valid),
      .r3_words    (r3_words),
      .r3_count    (r3_count),
      .r3_marker   (r3_marker),
      .r3_bad      (r3_bad),
      .r3_short    (r3_short),
      .r3_below    (r3_below),
      .r3_cross    (r3_cross),
      .r3_exact    (r3_exact),
      .r3_node_exit(r3_node_exit),
      .r3_ptr1     (r3_ptr1),
      .r3_ptr2     (r3_ptr2),
      .r3_ptr4     (r3_ptr4),
      .r4_valid    (r4_valid),
      .r4_words    (r4_words),
      .r4_count    (r4_count),
      .r4_marker   (r4_marker),
      .r4_bad      (r4_bad),
      .r4_short    (r4_short),
      .r4_below    (r4_below),
      .r4_cross    (r4_cross),
      .r4_exact    (r4_exact),
      .r4_node_exit(r4_node_exit),
      .r4_reach    (r4_reach),
      .r4_mid      (r4_mid),
      .r4_far      (r4_far),
      .r4_short_end(r4_short_end)
  );

  rgl_rx_parse_chain u_chain (
      .clk         (clk),
      .rst_n       (rst_n),
      .link_active (link_active),
      .link_reset  (link_reset),
      .r4_valid    (r4_valid),
      .r4_words    (r4_words),
      .r4_count    (r4_count),
      .r4_marker   (r4_marker),
      .r4_bad      (r4_bad),
      .r4_short    (r4_short),
      .r4_below    (r4_below),
      .r4_cross    (r4_cross),
      .r4_exact    (r4_exact),
      .r4_node_exit(r4_node_exit),
      .r4_reach    (r4_reach),
      .r4_mid      (r4_mid),
      .r4_far      (r4_far),
      .r4_short_end(r4_short_end),
      .in_deliver  (in_deliver),
      .out_valid   (out_valid),
      .out_words   (out_words),
      .out_skip    (out_skip),
      .out_tag     (out_tag),
      .out_add     (out_add),
      .out_round   (out_round),
      .ev_protocol (ev_protocol)
  );

endmodule
