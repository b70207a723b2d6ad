// Receive parse R3: pointer doubling to 32 steps on, and the nodes each node reaches in fewer than 8.

`include "rgl_defs.vh"

module rgl_rx_parse_double #(
    parameter NODES = 64,  // pointer tables padded to the pointer range
    parameter CW    = 9,   // carry, 0 to 256 body words
    parameter HW    = 16   // one pointer, two-hot
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        link_active,
    input  wire                        link_reset,
    input  wire                        r3_valid,
    input  wire [   `RGL_PAY_BITS-1:0] r3_words,
    input  wire [                 6:0] r3_count,
    input  wire [  `RGL_PAY_WORDS-1:0] r3_marker,
    input  wire [  `RGL_PAY_WORDS-1:0] r3_bad,
    input  wire [           NODES-1:0] r3_short,
    input  wire [           NODES-1:0] r3_below,
    input  wire [           NODES-1:0] r3_cross,
    input  wire [           NODES-1:0] r3_exact,
    input  wire [        NODES*CW-1:0] r3_node_exit,
    input  wire [        NODES*HW-1:0] r3_ptr1,
    input  wire [        NODES*HW-1:0] r3_ptr2,
    input  wire [        NODES*HW-1:0] r3_ptr4,
    output reg                         r4_valid,
    output reg  [   `RGL_PAY_BITS-1:0] r4_words,
    output reg  [                 6:0] r4_count,
    output reg  [  `RGL_PAY_WORDS-1:0] r4_marker,
    output reg  [  `RGL_PAY_WORDS-1:0] r4_bad,
    output reg  [           NODES-1:0] r4_short,
    output reg  [           NODES-1:0] r4_below,
    output reg  [           NODES-1:0] r4_cross,
    output reg  [           NODES-1:0] r4_exact,
    output reg  [        NODES*CW-1:0] r4_node_exit,
    output reg  [     NODES*NODES-1:0] r4_reach,      // nodes 0 to 7 steps on
    output reg  [      NODES*HW*3-1:0] r4_mid,        // 8, 16 and 24 steps on, two-hot
    output reg  [        NODES*HW-1:0] r4_far,        // 32 steps on, two-hot
    output reg  [`RGL_PAY_WORDS*7-1:0] r4_short_end
);

  localparam WORDS = `RGL_PAY_WORDS;
  localparam SHORT_WORDS = 7;  // packets below 8 body words

  `include "rgl_rx_parse.vh"

  integer                   p;
  integer                   d;

  // R3 DOUBLING
  // Pointers 3 and 5 to 8 steps on give each node's reach row, which R4
  // looks up in place of an eighth of the walk; 16, 24 and 32 steps on stay
  // pointers. Each lookup level is a module of its own, and this stage holds
  // only the registers and the short packet ends, so that the equivalence
  // job of each module holds a single level.
  wire    [        HTW-1:0] r3_ptr3;
  wire    [        HTW-1:0] r3_ptr5;
  wire    [        HTW-1:0] r3_ptr6;
  wire    [        HTW-1:0] r3_ptr7;
  wire    [        HTW-1:0] r3_ptr8;
  wire    [        HTW-1:0] r3_ptr16;
  wire    [        HTW-1:0] r3_ptr24;
  wire    [        HTW-1:0] r3_ptr32;
  wire    [NODES*NODES-1:0] r3_reach;  // one row per node, 0 to 7 steps on
  reg     [    WORDS*7-1:0] r3_short_end;  // prefix d words back opens a packet of d body words
  reg     [ `RGL_LEN_W-1:0] r3_len;

  rgl_rx_parse_step8 #(
      .NODES(NODES),
      .HW   (HW)
  ) u_step8 (
      .ptr1(r3_ptr1),
      .ptr2(r3_ptr2),
      .ptr4(r3_ptr4),
      .ptr3(r3_ptr3),
      .ptr5(r3_ptr5),
      .ptr6(r3_ptr6),
      .ptr8(r3_ptr8)
  );

  rgl_rx_parse_step16 #(
      .NODES(NODES),
      .HW   (HW)
  ) u_step16 (
      .ptr3 (r3_ptr3),
      .ptr4 (r3_ptr4),
      .ptr8 (r3_ptr8),
      .ptr7 (r3_ptr7),
      .ptr16(r3_ptr16)
  );

  rgl_rx_parse_step32 #(
      .NODES(NODES),
      .HW   (HW)
  ) u_step32 (
      .ptr8 (r3_ptr8),
      .ptr16(r3_ptr16),
      .ptr24(r3_ptr24),
      .ptr32(r3_ptr32)
  );

  rgl_rx_parse_reach #(
      .NODES(NODES),
      .HW   (HW)
  ) u_reach (
      .steps({r3_ptr7, r3_ptr6, r3_ptr5, r3_ptr4, r3_ptr3, r3_ptr2, r3_ptr1}),
      .reach(r3_reach)
  );

  // SHORT PACKET ENDS
  always @* begin
    for (p = 0; p < WORDS; p = p + 1) begin
      for (d = 1; d <= SHORT_WORDS; d = d + 1) begin
        if (p >= d) begin
          r3_len = r3_words[32*(p-d)+:`RGL_LEN_W];
          r3_short_end[7*p+d-1] = r3_words[32*(p-d)+`RGL_PFX_MARK] &&
              (r3_len == d[`RGL_LEN_W-1:0] - 1'b1);
        end else begin
          r3_len = {`RGL_LEN_W{1'b0}};
          r3_short_end[7*p+d-1] = 1'b0;
        end
      end
    end
  end

  // R4 REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      r4_valid <= 1'b0;
    end else begin
      r4_valid <= r3_valid && link_active && !link_reset;
    end
  end

  always @(posedge clk) begin
    r4_words     <= r3_words;
    r4_count     <= r3_count;
    r4_marker    <= r3_marker;
    r4_bad       <= r3_bad;
    r4_short     <= r3_short;
    r4_below     <= r3_below;
    r4_cross     <= r3_cross;
    r4_exact     <= r3_exact;
    r4_node_exit <= r3_node_exit;
    r4_reach     <= r3_reach;
    r4_mid       <= {r3_ptr24, r3_ptr16, r3_ptr8};
    r4_far       <= r3_ptr32;
    r4_short_end <= r3_short_end;
  end

endmodule
