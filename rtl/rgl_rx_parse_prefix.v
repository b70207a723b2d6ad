// Receive parse R2: every payload word decoded as a prefix, with its successor one step on.

`include "rgl_defs.vh"

module rgl_rx_parse_prefix #(
    parameter NODES = 64,  // pointer tables padded to the pointer range
    parameter CW    = 9,   // carry, 0 to 256 body words
    parameter HW    = 16   // one pointer, two-hot
) (
    input  wire [ `RGL_PAY_BITS-1:0] in_words,
    input  wire [  `RGL_COUNT_W-1:0] in_count,
    output reg  [               6:0] r2_count,
    output reg  [`RGL_PAY_WORDS-1:0] r2_marker,
    output reg  [`RGL_PAY_WORDS-1:0] r2_bad,
    output reg  [         NODES-1:0] r2_short,
    output reg  [         NODES-1:0] r2_below,   // inside the used words
    output reg  [         NODES-1:0] r2_cross,   // successor at or past the count
    output reg  [         NODES-1:0] r2_exact,   // successor at the count
    output reg  [      NODES*CW-1:0] r2_exit,    // successor less the count
    output reg  [      NODES*HW-1:0] r2_ptr1     // two-hot
);

  localparam WORDS = `RGL_PAY_WORDS;
  localparam SHORT_WORDS = 7;  // packets below 8 body words

  `include "rgl_rx_parse.vh"

  integer        p;
  integer        d;
  reg     [ 5:0] node_step;  // the word two on, p + 2

  // R2 DECODE
  // The pointers ignore the used-word count, so the doubling starts from the
  // words alone. A successor past the pointer range makes a node terminal;
  // the count is applied to the chain in R4.
  reg     [ 8:0] r2_next;
  reg     [ 7:0] r2_low_hot;  // successor bits 2:0
  reg     [ 7:0] r2_high_hot;  // successor bits 5:3, without and with the carry
  reg     [ 7:0] r2_high_carry_hot;
  reg            r2_carry;
  reg            r2_over;
  reg     [31:0] r2_word;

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

endmodule
