// Receive parse R4: the prefix chain from the carry, and the word tags.

`include "rgl_defs.vh"

module rgl_rx_parse_chain #(
    parameter NODES = 64,  // pointer tables padded to the pointer range
    parameter CW    = 9,   // carry, 0 to 256 body words
    parameter HW    = 16   // one pointer, two-hot
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        link_active,
    input  wire                        link_reset,
    input  wire                        r4_valid,
    input  wire [   `RGL_PAY_BITS-1:0] r4_words,
    input  wire [                 6:0] r4_count,
    input  wire [  `RGL_PAY_WORDS-1:0] r4_marker,
    input  wire [  `RGL_PAY_WORDS-1:0] r4_bad,
    input  wire [           NODES-1:0] r4_short,
    input  wire [           NODES-1:0] r4_below,
    input  wire [           NODES-1:0] r4_cross,
    input  wire [           NODES-1:0] r4_exact,
    input  wire [        NODES*CW-1:0] r4_node_exit,
    input  wire [     NODES*NODES-1:0] r4_reach,
    input  wire [      NODES*HW*3-1:0] r4_mid,
    input  wire [        NODES*HW-1:0] r4_far,
    input  wire [`RGL_PAY_WORDS*7-1:0] r4_short_end,
    input  wire                        in_deliver,    // R4
    output reg                         out_valid,     // R5, delivered flit
    output reg  [   `RGL_PAY_BITS-1:0] out_words,
    output reg  [  `RGL_PAY_WORDS-1:0] out_skip,
    output reg  [2*`RGL_PAY_WORDS-1:0] out_tag,
    output reg  [  `RGL_PAY_WORDS-1:0] out_add,       // takes a client slot, delivered flit
    output reg  [  `RGL_PAY_WORDS-1:0] out_round,     // rounds up to a segment
    output reg                         ev_protocol
);

  localparam WORDS = `RGL_PAY_WORDS;
  localparam SHORT_WORDS = 7;  // packets below 8 body words

  `include "rgl_rx_parse.vh"

  // word tags, shared with the ring and the formatter
  localparam TAG_BODY = 2'd0;
  localparam TAG_LAST = 2'd1;
  localparam TAG_PREFIX = 2'd2;
  localparam TAG_LAST_SHORT = 2'd3;

  integer               p;
  integer               q;
  integer               d;
  integer               k;

  // R4 CHAIN FROM THE CARRY
  // The carry is also kept one-hot, so the walk starts at a register. Two
  // levels of 32 and 8 steps (times 1 and 1 to 3) reach the nodes a multiple
  // of 8 steps on, and their reach rows add the 7 steps after each, so every
  // node up to 63 steps on is found.
  reg     [     CW-1:0] carry_reg;
  reg     [  NODES-1:0] carry_hot_reg;  // carry below the pointer range
  reg                   open_short_reg;
  reg     [     CW-1:0] carry_next;
  reg     [  NODES-1:0] carry_hot_next;
  reg     [     CW-1:0] r4_carry_left;  // carry past this flit
  reg                   open_short_next;
  reg                   r4_inside;
  reg     [  NODES-1:0] r4_walk_far;
  reg     [  NODES-1:0] r4_walk_mid;
  reg     [  NODES-1:0] r4_walk;
  reg     [  NODES-1:0] r4_chain;  // prefix and padding positions
  reg     [  NODES-1:0] r4_leave;  // the chain's last node
  reg     [     CW-1:0] r4_exit;
  reg                   r4_exit_short;
  reg                   r4_end_zero;  // the flit ends on a packet boundary
  reg                   r4_deliver;
  reg                   r4_next_chain;
  reg                   r4_last;
  reg                   r4_short_last;
  reg                   r4_protocol;
  reg     [  WORDS-1:0] r4_skip;
  reg     [2*WORDS-1:0] r4_tag;
  reg     [  WORDS-1:0] r4_add;
  reg     [  WORDS-1:0] r4_round;

  // EXIT TREE
  // The fields of the chain's last node are ORed over the nodes in levels of
  // four. The first two levels are kept nets: synthesis of the whole block
  // built this OR on the carry loop as a chain of some 18 gates, and the
  // kept levels hold it to a tree.
  localparam EXIT_W = NODES + CW + 1;  // one-hot carry, carry, short packet open
  localparam GROUPS = (WORDS + 3) / 4;
  localparam QUADS = (GROUPS + 3) / 4;

  integer                     g;
  reg     [ WORDS*EXIT_W-1:0] r4_node_field;
  (* keep *)
  reg     [GROUPS*EXIT_W-1:0] r4_exit_group;
  (* keep *)
  reg     [ QUADS*EXIT_W-1:0] r4_exit_quad;
  reg     [       EXIT_W-1:0] r4_exit_field;
  reg     [        NODES-1:0] r4_exit_hot;

  always @* begin
    r4_deliver = r4_valid && in_deliver && link_active && !link_reset;
    r4_inside = carry_reg < {2'b00, r4_count};
    r4_carry_left = carry_reg - {2'b00, r4_count};

    r4_walk_far = carry_hot_reg;
    for (q = 1; q < NODES; q = q + 1) begin
      for (p = 0; p < q; p = p + 1) begin
        if (carry_hot_reg[p] && r4_far[HW*p+8+q/8] && r4_far[HW*p+q%8]) begin
          r4_walk_far[q] = 1'b1;
        end
      end
    end
    r4_walk_mid = r4_walk_far;
    for (q = 1; q < NODES; q = q + 1) begin
      for (p = 0; p < q; p = p + 1) begin
        for (k = 0; k < 3; k = k + 1) begin
          if (r4_walk_far[p] && r4_mid[HTW*k+HW*p+8+q/8] && r4_mid[HTW*k+HW*p+q%8]) begin
            r4_walk_mid[q] = 1'b1;
          end
        end
      end
    end
    r4_walk = r4_walk_mid;
    for (q = 1; q < NODES; q = q + 1) begin
      for (p = 0; p < q; p = p + 1) begin
        if (r4_walk_mid[p] && r4_reach[NODES*p+q]) begin
          r4_walk[q] = 1'b1;
        end
      end
    end

    // the chain inside the used words, and the node it leaves them from
    r4_chain = r4_walk & r4_below & {NODES{r4_inside}};
    r4_leave = r4_chain & r4_cross;

    // The one-hot carry picks decoded exits, so no decoder follows the walk.
    for (p = 0; p < WORDS; p = p + 1) begin
      for (q = 0; q < NODES; q = q + 1) begin
        r4_node_field[EXIT_W*p+q] = r4_node_exit[CW*p+:CW] == q[CW-1:0];
      end
      r4_node_field[EXIT_W*p+NODES+:CW] = r4_node_exit[CW*p+:CW];
      r4_node_field[EXIT_W*p+NODES+CW]  = r4_short[p];
    end
    for (g = 0; g < GROUPS; g = g + 1) begin
      r4_exit_group[EXIT_W*g+:EXIT_W] = {EXIT_W{1'b0}};
      for (p = 4 * g; p < 4 * g + 4 && p < WORDS; p = p + 1) begin
        if (r4_leave[p]) begin
          r4_exit_group[EXIT_W*g+:EXIT_W] = r4_exit_group[EXIT_W*g+:EXIT_W] |
              r4_node_field[EXIT_W*p+:EXIT_W];
        end
      end
    end
    for (g = 0; g < QUADS; g = g + 1) begin
      r4_exit_quad[EXIT_W*g+:EXIT_W] = {EXIT_W{1'b0}};
      for (p = 4 * g; p < 4 * g + 4 && p < GROUPS; p = p + 1) begin
        r4_exit_quad[EXIT_W*g+:EXIT_W] = r4_exit_quad[EXIT_W*g+:EXIT_W] |
            r4_exit_group[EXIT_W*p+:EXIT_W];
      end
    end
    r4_exit_field = {EXIT_W{1'b0}};
    for (g = 0; g < QUADS; g = g + 1) begin
      r4_exit_field = r4_exit_field | r4_exit_quad[EXIT_W*g+:EXIT_W];
    end
    r4_exit_hot   = r4_exit_field[NODES-1:0];
    r4_exit       = r4_exit_field[NODES+:CW];
    r4_exit_short = r4_exit_field[NODES+CW];

    r4_end_zero   = |(r4_chain & r4_exact);
    if (r4_inside) begin
      carry_next = r4_exit;
      carry_hot_next = r4_exit_hot;
      open_short_next = r4_exit_short;
    end else begin
      carry_next = r4_carry_left;
      for (q = 0; q < NODES; q = q + 1) begin
        carry_hot_next[q] = r4_carry_left == q[CW-1:0];
      end
      open_short_next = open_short_reg;
      r4_end_zero = carry_reg == {2'b00, r4_count};
    end

    // word tags
    r4_protocol = 1'b0;
    for (p = 0; p < WORDS; p = p + 1) begin
      if (r4_below[p+1]) begin
        r4_next_chain = r4_chain[p+1];
      end else begin
        r4_next_chain = r4_end_zero;
      end
      r4_last = !r4_chain[p] && r4_next_chain;
      if (carry_hot_reg[p+1]) begin
        r4_short_last = open_short_reg;
      end else begin
        r4_short_last = 1'b0;
        for (d = 1; d <= SHORT_WORDS; d = d + 1) begin
          if (p >= d) begin
            if (r4_chain[p-d] && r4_short_end[7*p+d-1]) begin
              r4_short_last = 1'b1;
            end
          end
        end
      end
      r4_skip[p] = !r4_below[p] || (r4_chain[p] && !r4_marker[p]);
      if (r4_chain[p]) begin
        r4_tag[2*p+:2] = TAG_PREFIX;
      end else if (r4_last) begin
        r4_tag[2*p+:2] = r4_short_last ? TAG_LAST_SHORT : TAG_LAST;
      end else begin
        r4_tag[2*p+:2] = TAG_BODY;
      end
      // the formatter's scan inputs, so its first gates need no tag decode
      r4_add[p] = !r4_skip[p] && !r4_chain[p];
      r4_round[p] = !r4_skip[p] && (r4_chain[p] ? (r4_marker[p] && r4_short[p]) :
          (r4_last && r4_short_last));
      if (r4_chain[p] && r4_bad[p]) begin
        r4_protocol = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      carry_reg <= {CW{1'b0}};
      carry_hot_reg <= {{(NODES - 1) {1'b0}}, 1'b1};
      open_short_reg <= 1'b0;
      out_valid <= 1'b0;
      ev_protocol <= 1'b0;
    end else begin
      if (link_reset || !link_active) begin
        carry_reg <= {CW{1'b0}};
        carry_hot_reg <= {{(NODES - 1) {1'b0}}, 1'b1};
        open_short_reg <= 1'b0;
      end else if (r4_deliver) begin
        carry_reg <= carry_next;
        carry_hot_reg <= carry_hot_next;
        open_short_reg <= open_short_next;
      end
      out_valid   <= r4_deliver;
      ev_protocol <= r4_deliver && r4_protocol;
    end
  end

  // R5 REGISTERS
  always @(posedge clk) begin
    out_words <= r4_words;
    out_skip  <= r4_skip;
    out_tag   <= r4_tag;
    out_add   <= r4_deliver ? r4_add : {WORDS{1'b0}};
    out_round <= r4_round;
  end

endmodule
