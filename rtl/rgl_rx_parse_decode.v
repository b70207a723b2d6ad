// Receive parse R2: prefix decode and the pointer tables 1, 2 and 4 steps on.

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

  localparam WORDS = `RGL_PAY_WORDS;
  localparam SHORT_WORDS = 7;  // packets below 8 body words

  `include "rgl_rx_parse.vh"

  integer                p;
  integer                d;
  reg     [         5:0] node_step;  // the word two on, p + 2

  // R2 DECODE
  // The pointers ignore the used-word count, so the doubling starts from the
  // words alone. A successor past the pointer range makes a node terminal;
  // the count is applied to the chain in R4.
  reg     [   WORDS-1:0] r2_marker;
  reg     [   WORDS-1:0] r2_bad;
  reg     [   NODES-1:0] r2_short;
  reg     [   NODES-1:0] r2_below;
  reg     [   NODES-1:0] r2_cross;
  reg     [   NODES-1:0] r2_exact;
  reg     [NODES*CW-1:0] r2_exit;
  reg     [     HTW-1:0] r2_ptr1;
  wire    [     HTW-1:0] r2_ptr2;
  wire    [     HTW-1:0] r2_ptr4;
  reg     [         8:0] r2_next;
  reg     [         7:0] r2_low_hot;  // successor bits 2:0
  reg     [         7:0] r2_high_hot;  // successor bits 5:3, without and with the carry
  reg     [         7:0] r2_high_carry_hot;
  reg                    r2_carry;
  reg                    r2_over;
  reg     [         6:0] r2_count;
  reg     [        31:0] r2_word;

  always @* begin
    r2_count = (in_count > WORDS) ? 7'd0 : {1'b0, in_count};
    for (p = 0; p < WORDS; p = p + 1) begin
      r2_word = in_words[32*p+:32];
      r2_marker[p] = r2_word[`RGL_PFX_MARK];
      r2_bad[p] = r2_word[`RGL_PFX_MARK] ? (r2_word[`RGL_PFX_CLASS] == 2'd3) : (r2_word != 32'd0);
      r2_short[p] = r2_word[`RGL_PFX_MARK] && (r2_word[`RGL_PFX_LEN] < SHORT_WORDS);
      r2_next = r2_word[`RGL_PFX_MARK] ? (p[8:0] + {1'b0, r2_word[`RGL_PFX_LEN]} + 9'd2) :
          (p[8:0] + 9'd1);
      // the successor p + length + 2 by rotating the length's one-hot groups,
      // a constant rotation per word in place of an adder
      for (d = 0; d < 8; d = d + 1) begin
        r2_low_hot[(d+p+2)%8] = r2_word[2:0] == d[2:0];
        r2_high_hot[(d+(p+2)/8)%8] = r2_word[5:3] == d[2:0];
        r2_high_carry_hot[(d+(p+2)/8+1)%8] = r2_word[5:3] == d[2:0];
      end
      node_step = p[5:0] + 6'd2;
      r2_carry = {1'b0, r2_word[2:0]} >= 4'd8 - {1'b0, node_step[2:0]};
      r2_over = (r2_word[7:6] != 2'd0) ||
          ({1'b0, r2_word[5:3]} + {3'd0, r2_carry} >= 4'd8 - {1'b0, node_step[5:3]});
      // terminal nodes point at themselves
      if (!r2_word[`RGL_PFX_MARK]) begin
        r2_ptr1[HW*p+:HW] = ptr_hot(p + 1);
      end else if (r2_over) begin
        r2_ptr1[HW*p+:HW] = ptr_hot(p);
      end else begin
        r2_ptr1[HW*p+:HW] = {r2_carry ? r2_high_carry_hot : r2_high_hot, r2_low_hot};
      end
      r2_below[p] = p < r2_count;
      r2_cross[p] = r2_next >= {2'b00, r2_count};
      r2_exact[p] = r2_next == {2'b00, r2_count};
      r2_exit[CW*p+:CW] = r2_next - {2'b00, r2_count};
    end
    for (p = WORDS; p < NODES; p = p + 1) begin
      r2_short[p] = 1'b0;
      r2_below[p] = 1'b0;
      r2_cross[p] = 1'b0;
      r2_exact[p] = 1'b0;
      r2_ptr1[HW*p+:HW] = ptr_hot(p);
      r2_exit[CW*p+:CW] = {CW{1'b0}};
    end
  end

  // R2 DOUBLING
  // Each lookup is a module of its own, so that the equivalence job of each
  // holds a single level of the doubling.
  rgl_rx_parse_jump #(
      .NODES(NODES),
      .HW   (HW)
  ) u_jump2 (
      .outer_ptr(r2_ptr1),
      .inner_ptr(r2_ptr1),
      .jump     (r2_ptr2)
  );

  rgl_rx_parse_jump #(
      .NODES(NODES),
      .HW   (HW)
  ) u_jump4 (
      .outer_ptr(r2_ptr2),
      .inner_ptr(r2_ptr2),
      .jump     (r2_ptr4)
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
