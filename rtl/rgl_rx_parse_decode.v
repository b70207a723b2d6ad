// Receive parse R2: prefix decode and the pointer tables 1, 2 and 4 steps on, one module a lookup level.

`include "rgl_defs.vh"

module rgl_rx_parse_decode #(
    parameter NODES = 64,  // pointer tables padded to the pointer range
    parameter CW    = 9,   // carry, 0 to 256 body words
    parameter HW    = 16   // one pointer, two-hot
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      link_active,
    input  wire                      link_reset,
    input  wire                      in_valid,
    input  wire [ `RGL_PAY_BITS-1:0] in_words,
    input  wire [  `RGL_COUNT_W-1:0] in_count,
    output reg                       r3_valid,
    output reg  [ `RGL_PAY_BITS-1:0] r3_words,
    output reg  [               6:0] r3_count,
    output reg  [`RGL_PAY_WORDS-1:0] r3_marker,
    output reg  [`RGL_PAY_WORDS-1:0] r3_bad,
    output reg  [         NODES-1:0] r3_short,
    output reg  [         NODES-1:0] r3_below,      // inside the used words
    output reg  [         NODES-1:0] r3_cross,      // successor at or past the count
    output reg  [         NODES-1:0] r3_exact,      // successor at the count
    output reg  [      NODES*CW-1:0] r3_node_exit,  // successor less the count
    output reg  [      NODES*HW-1:0] r3_ptr1,       // one step on, two-hot
    output reg  [      NODES*HW-1:0] r3_ptr2,
    output reg  [      NODES*HW-1:0] r3_ptr4
);

  localparam HTW = NODES * HW;  // one two-hot table

  // R2 LEVELS
  // The decode and each lookup level of the doubling are modules of their
  // own, and this stage holds only the registers, so that the equivalence
  // job of each module holds a single level.
  wire [               6:0] r2_count;
  wire [`RGL_PAY_WORDS-1:0] r2_marker;
  wire [`RGL_PAY_WORDS-1:0] r2_bad;
  wire [         NODES-1:0] r2_short;
  wire [         NODES-1:0] r2_below;
  wire [         NODES-1:0] r2_cross;
  wire [         NODES-1:0] r2_exact;
  wire [      NODES*CW-1:0] r2_exit;
  wire [           HTW-1:0] r2_ptr1;
  wire [           HTW-1:0] r2_ptr2;
  wire [           HTW-1:0] r2_ptr4;

  rgl_rx_parse_prefix #(
      .NODES(NODES),
      .CW   (CW),
      .HW   (HW)
  ) u_prefix (
      .in_words (in_words),
      .in_count (in_count),
      .r2_count (r2_count),
      .r2_marker(r2_marker),
      .r2_bad   (r2_bad),
      .r2_short (r2_short),
      .r2_below (r2_below),
      .r2_cross (r2_cross),
      .r2_exact (r2_exact),
      .r2_exit  (r2_exit),
      .r2_ptr1  (r2_ptr1)
  );

  rgl_rx_parse_step2 #(
      .NODES(NODES),
      .HW   (HW)
  ) u_step2 (
      .ptr1(r2_ptr1),
      .ptr2(r2_ptr2)
  );

  rgl_rx_parse_step4 #(
      .NODES(NODES),
      .HW   (HW)
  ) u_step4 (
      .ptr2(r2_ptr2),
      .ptr4(r2_ptr4)
  );

  // R3 REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      r3_valid <= 1'b0;
    end else begin
      r3_valid <= in_valid && link_active && !link_reset;
    end
  end

  always @(posedge clk) begin
    r3_words     <= in_words;
    r3_count     <= r2_count;
    r3_marker    <= r2_marker;
    r3_bad       <= r2_bad;
    r3_short     <= r2_short;
    r3_below     <= r2_below;
    r3_cross     <= r2_cross;
    r3_exact     <= r2_exact;
    r3_node_exit <= r2_exit;
    r3_ptr1      <= r2_ptr1;
    r3_ptr2      <= r2_ptr2;
    r3_ptr4      <= r2_ptr4;
  end

endmodule
