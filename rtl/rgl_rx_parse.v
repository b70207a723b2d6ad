// Receive prefix parse: entry-offset pointer doubling and word tagging.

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
    output reg                         out_valid,    // R5, delivered flit
    output reg  [   `RGL_PAY_BITS-1:0] out_words,
    output reg  [  `RGL_PAY_WORDS-1:0] out_skip,
    output reg  [2*`RGL_PAY_WORDS-1:0] out_tag,
    output reg  [  `RGL_PAY_WORDS-1:0] out_add,      // takes a client slot, delivered flit
    output reg  [  `RGL_PAY_WORDS-1:0] out_round,    // rounds up to a segment
    output reg                         ev_protocol
);

  localparam WORDS = `RGL_PAY_WORDS;
  localparam NODES = 64;  // pointer tables padded to the pointer range
  localparam PW = 6;  // word pointer
  localparam CW = 9;  // carry, 0 to 256 body words
  localparam SHORT_WORDS = 7;  // packets below 8 body words
  localparam TW = NODES * PW;  // one binary pointer table
  // Pointers travel as two one-hot groups of 8 (word bits 5:3 and 2:0), so a
  // lookup selects an entry with one AND gate and no decoder.
  localparam HW = 16;  // one pointer, two-hot
  localparam HTW = NODES * HW;  // one two-hot table

  // word tags, shared with the ring and the formatter
  localparam TAG_BODY = 2'd0;
  localparam TAG_LAST = 2'd1;
  localparam TAG_PREFIX = 2'd2;
  localparam TAG_LAST_SHORT = 2'd3;

  integer p;
  integer q;
  integer d;
  reg [5:0] node_step;  // the word two on, p + 2

  // TABLE LOOKUP, outer[inner[node]] as an AND-OR tree
  function [HW-1:0] ptr_jump;
    input [HTW-1:0] outer;
    input [HTW-1:0] inner;
    input integer node;
    integer entry;
    begin
      ptr_jump = {HW{1'b0}};
      // successors never point backwards
      for (entry = node; entry < NODES; entry = entry + 1) begin
        if (inner[HW*node+8+entry/8] && inner[HW*node+entry%8]) begin
          ptr_jump = ptr_jump | outer[HW*entry+:HW];
        end
      end
    end
  endfunction

  function [HW-1:0] ptr_hot;
    input integer node;
    begin
      ptr_hot = {HW{1'b0}};
      ptr_hot[8+node/8] = 1'b1;
      ptr_hot[node%8] = 1'b1;
    end
  endfunction

  function [PW-1:0] ptr_binary;
    input [HW-1:0] hot;
    integer bit_index;
    begin
      ptr_binary = {PW{1'b0}};
      for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1) begin
        if (hot[8+bit_index]) begin
          ptr_binary[5:3] = ptr_binary[5:3] | bit_index[2:0];
        end
        if (hot[bit_index]) begin
          ptr_binary[2:0] = ptr_binary[2:0] | bit_index[2:0];
        end
      end
    end
  endfunction

  // R2 DECODE
  // The pointers ignore the used-word count, so the doubling starts from the
  // words alone. A successor past the pointer range makes a node terminal;
  // the count is applied to the chain in R4.
  reg [   WORDS-1:0] r2_marker;
  reg [   WORDS-1:0] r2_bad;
  reg [   NODES-1:0] r2_short;
  reg [   NODES-1:0] r2_below;  // inside the used words
  reg [   NODES-1:0] r2_cross;  // successor at or past the count
  reg [   NODES-1:0] r2_exact;  // successor at the count
  reg [NODES*CW-1:0] r2_exit;
  reg [     HTW-1:0] r2_ptr1;
  reg [     HTW-1:0] r2_ptr2;
  reg [     HTW-1:0] r2_ptr4;
  reg [         8:0] r2_next;
  reg [         7:0] r2_low_hot;  // successor bits 2:0
  reg [         7:0] r2_high_hot;  // successor bits 5:3, without and with the carry
  reg [         7:0] r2_high_carry_hot;
  reg                r2_carry;
  reg                r2_over;
  reg [         6:0] r2_count;
  reg [        31:0] r2_word;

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
    for (p = 0; p < NODES; p = p + 1) begin
      r2_ptr2[HW*p+:HW] = ptr_jump(r2_ptr1, r2_ptr1, p);
    end
    for (p = 0; p < NODES; p = p + 1) begin
      r2_ptr4[HW*p+:HW] = ptr_jump(r2_ptr2, r2_ptr2, p);
    end
  end

  // R3 REGISTERS
  reg                     r3_valid_reg;
  reg [`RGL_PAY_BITS-1:0] r3_words_reg;
  reg [              6:0] r3_count_reg;
  reg [        WORDS-1:0] r3_marker_reg;
  reg [        WORDS-1:0] r3_bad_reg;
  reg [        NODES-1:0] r3_short_reg;
  reg [        NODES-1:0] r3_below_reg;
  reg [        NODES-1:0] r3_cross_reg;
  reg [        NODES-1:0] r3_exact_reg;
  reg [     NODES*CW-1:0] r3_exit_reg;
  reg [          HTW-1:0] r3_ptr1_reg;
  reg [          HTW-1:0] r3_ptr2_reg;
  reg [          HTW-1:0] r3_ptr4_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      r3_valid_reg <= 1'b0;
    end else begin
      r3_valid_reg <= in_valid && link_active && !link_reset;
    end
  end

  always @(posedge clk) begin
    r3_words_reg  <= in_words;
    r3_count_reg  <= r2_count;
    r3_marker_reg <= r2_marker;
    r3_bad_reg    <= r2_bad;
    r3_short_reg  <= r2_short;
    r3_below_reg  <= r2_below;
    r3_cross_reg  <= r2_cross;
    r3_exact_reg  <= r2_exact;
    r3_exit_reg   <= r2_exit;
    r3_ptr1_reg   <= r2_ptr1;
    r3_ptr2_reg   <= r2_ptr2;
    r3_ptr4_reg   <= r2_ptr4;
  end

  // R3 DOUBLING, successors 3, 5 to 8, 16, 24 and 32 steps on
  reg [HTW-1:0] r3_ptr3;
  reg [HTW-1:0] r3_ptr5;
  reg [HTW-1:0] r3_ptr6;
  reg [HTW-1:0] r3_ptr7;
  reg [HTW-1:0] r3_ptr8;
  reg [HTW-1:0] r3_ptr16;
  reg [HTW-1:0] r3_ptr24;
  reg [HTW-1:0] r3_ptr32;
  reg [TW*7-1:0] r3_near;  // 1 to 7 steps on, binary
  reg [WORDS*7-1:0] r3_short_end;  // prefix d words back opens a packet of d body words
  reg [`RGL_LEN_W-1:0] r3_len;

  always @* begin
    for (p = 0; p < NODES; p = p + 1) begin
      r3_ptr3[HW*p+:HW] = ptr_jump(r3_ptr2_reg, r3_ptr1_reg, p);
      r3_ptr5[HW*p+:HW] = ptr_jump(r3_ptr4_reg, r3_ptr1_reg, p);
      r3_ptr6[HW*p+:HW] = ptr_jump(r3_ptr4_reg, r3_ptr2_reg, p);
      r3_ptr8[HW*p+:HW] = ptr_jump(r3_ptr4_reg, r3_ptr4_reg, p);
    end
    for (p = 0; p < NODES; p = p + 1) begin
      r3_ptr7[HW*p+:HW]  = ptr_jump(r3_ptr4_reg, r3_ptr3, p);
      r3_ptr16[HW*p+:HW] = ptr_jump(r3_ptr8, r3_ptr8, p);
    end
    for (p = 0; p < NODES; p = p + 1) begin
      r3_ptr24[HW*p+:HW] = ptr_jump(r3_ptr16, r3_ptr8, p);
      r3_ptr32[HW*p+:HW] = ptr_jump(r3_ptr16, r3_ptr16, p);
    end
    for (p = 0; p < NODES; p = p + 1) begin
      r3_near[TW*0+PW*p+:PW] = ptr_binary(r3_ptr1_reg[HW*p+:HW]);
      r3_near[TW*1+PW*p+:PW] = ptr_binary(r3_ptr2_reg[HW*p+:HW]);
      r3_near[TW*2+PW*p+:PW] = ptr_binary(r3_ptr3[HW*p+:HW]);
      r3_near[TW*3+PW*p+:PW] = ptr_binary(r3_ptr4_reg[HW*p+:HW]);
      r3_near[TW*4+PW*p+:PW] = ptr_binary(r3_ptr5[HW*p+:HW]);
      r3_near[TW*5+PW*p+:PW] = ptr_binary(r3_ptr6[HW*p+:HW]);
      r3_near[TW*6+PW*p+:PW] = ptr_binary(r3_ptr7[HW*p+:HW]);
    end
    for (p = 0; p < WORDS; p = p + 1) begin
      for (d = 1; d <= SHORT_WORDS; d = d + 1) begin
        if (p >= d) begin
          r3_len = r3_words_reg[32*(p-d)+:`RGL_LEN_W];
          r3_short_end[7*p+d-1] = r3_words_reg[32*(p-d)+`RGL_PFX_MARK] &&
              (r3_len == d[`RGL_LEN_W-1:0] - 1'b1);
        end else begin
          r3_len = {`RGL_LEN_W{1'b0}};
          r3_short_end[7*p+d-1] = 1'b0;
        end
      end
    end
  end

  // R4 REGISTERS
  reg                     r4_valid_reg;
  reg [`RGL_PAY_BITS-1:0] r4_words_reg;
  reg [              6:0] r4_count_reg;
  reg [        WORDS-1:0] r4_marker_reg;
  reg [        WORDS-1:0] r4_bad_reg;
  reg [        NODES-1:0] r4_short_reg;
  reg [        NODES-1:0] r4_below_reg;
  reg [        NODES-1:0] r4_cross_reg;
  reg [        NODES-1:0] r4_exact_reg;
  reg [     NODES*CW-1:0] r4_exit_reg;
  reg [         TW*7-1:0] r4_near_reg;  // 1 to 7 steps on
  reg [        HTW*3-1:0] r4_mid_reg;  // 8, 16 and 24 steps on, two-hot
  reg [          HTW-1:0] r4_far_reg;  // 32 steps on, two-hot
  reg [      WORDS*7-1:0] r4_short_end_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      r4_valid_reg <= 1'b0;
    end else begin
      r4_valid_reg <= r3_valid_reg && link_active && !link_reset;
    end
  end

  always @(posedge clk) begin
    r4_words_reg     <= r3_words_reg;
    r4_count_reg     <= r3_count_reg;
    r4_marker_reg    <= r3_marker_reg;
    r4_bad_reg       <= r3_bad_reg;
    r4_short_reg     <= r3_short_reg;
    r4_below_reg     <= r3_below_reg;
    r4_cross_reg     <= r3_cross_reg;
    r4_exact_reg     <= r3_exact_reg;
    r4_exit_reg      <= r3_exit_reg;
    r4_near_reg      <= r3_near;
    r4_mid_reg       <= {r3_ptr24, r3_ptr16, r3_ptr8};
    r4_far_reg       <= r3_ptr32;
    r4_short_end_reg <= r3_short_end;
  end

  // R4 CHAIN FROM THE CARRY
  // The carry is also kept one-hot, so the walk starts at a register. Three
  // levels of 32, 8 and 1 steps (times 1, 1 to 3 and 1 to 7) reach every node
  // up to 63 steps on.
  reg     [     CW-1:0] carry_reg;
  reg     [  NODES-1:0] carry_hot_reg;  // carry below the pointer range
  reg                   open_short_reg;
  reg     [     CW-1:0] carry_next;
  reg     [  NODES-1:0] carry_hot_next;
  reg     [     CW-1:0] r4_carry_left;  // carry past this flit
  reg     [  WORDS-1:0] r4_exit_hit;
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
  integer               k;

  always @* begin
    r4_deliver = r4_valid_reg && in_deliver && link_active && !link_reset;
    r4_inside = carry_reg < {2'b00, r4_count_reg};
    r4_carry_left = carry_reg - {2'b00, r4_count_reg};

    r4_walk_far = carry_hot_reg;
    for (q = 1; q < NODES; q = q + 1) begin
      for (p = 0; p < q; p = p + 1) begin
        if (carry_hot_reg[p] && r4_far_reg[HW*p+8+q/8] && r4_far_reg[HW*p+q%8]) begin
          r4_walk_far[q] = 1'b1;
        end
      end
    end
    r4_walk_mid = r4_walk_far;
    for (q = 1; q < NODES; q = q + 1) begin
      for (p = 0; p < q; p = p + 1) begin
        for (k = 0; k < 3; k = k + 1) begin
          if (r4_walk_far[p] && r4_mid_reg[HTW*k+HW*p+8+q/8] && r4_mid_reg[HTW*k+HW*p+q%8]) begin
            r4_walk_mid[q] = 1'b1;
          end
        end
      end
    end
    r4_walk = r4_walk_mid;
    for (q = 1; q < NODES; q = q + 1) begin
      for (p = 0; p < q; p = p + 1) begin
        for (k = 0; k < 7; k = k + 1) begin
          if (r4_walk_mid[p] && r4_near_reg[TW*k+PW*p+:PW] == q[PW-1:0]) begin
            r4_walk[q] = 1'b1;
          end
        end
      end
    end

    // the chain inside the used words, and the node it leaves them from
    r4_chain = r4_walk & r4_below_reg & {NODES{r4_inside}};
    r4_leave = r4_chain & r4_cross_reg;
    for (d = 0; d < CW; d = d + 1) begin
      for (p = 0; p < WORDS; p = p + 1) begin
        r4_exit_hit[p] = r4_leave[p] && r4_exit_reg[CW*p+d];
      end
      r4_exit[d] = |r4_exit_hit;
    end
    r4_exit_short = |(r4_leave & r4_short_reg);
    r4_end_zero   = |(r4_chain & r4_exact_reg);
    if (r4_inside) begin
      carry_next = r4_exit;
      open_short_next = r4_exit_short;
    end else begin
      carry_next = r4_carry_left;
      open_short_next = open_short_reg;
      r4_end_zero = carry_reg == {2'b00, r4_count_reg};
    end
    // The one-hot carry picks decoded exits, so no decoder follows the walk.
    // Each bit is one OR over the nodes, written as a reduction so that it
    // is built as a tree.
    for (q = 0; q < NODES; q = q + 1) begin
      for (p = 0; p < WORDS; p = p + 1) begin
        r4_exit_hit[p] = r4_leave[p] && r4_exit_reg[CW*p+:CW] == q[CW-1:0];
      end
      if (r4_inside) begin
        carry_hot_next[q] = |r4_exit_hit;
      end else begin
        carry_hot_next[q] = r4_carry_left == q[CW-1:0];
      end
    end

    // word tags
    r4_protocol = 1'b0;
    for (p = 0; p < WORDS; p = p + 1) begin
      if (r4_below_reg[p+1]) begin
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
            if (r4_chain[p-d] && r4_short_end_reg[7*p+d-1]) begin
              r4_short_last = 1'b1;
            end
          end
        end
      end
      r4_skip[p] = !r4_below_reg[p] || (r4_chain[p] && !r4_marker_reg[p]);
      if (r4_chain[p]) begin
        r4_tag[2*p+:2] = TAG_PREFIX;
      end else if (r4_last) begin
        r4_tag[2*p+:2] = r4_short_last ? TAG_LAST_SHORT : TAG_LAST;
      end else begin
        r4_tag[2*p+:2] = TAG_BODY;
      end
      // the formatter's scan inputs, so its first gates need no tag decode
      r4_add[p] = !r4_skip[p] && !r4_chain[p];
      r4_round[p] = !r4_skip[p] && (r4_chain[p] ? (r4_marker_reg[p] && r4_short_reg[p]) :
          (r4_last && r4_short_last));
      if (r4_chain[p] && r4_bad_reg[p]) begin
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
    out_words <= r4_words_reg;
    out_skip  <= r4_skip;
    out_tag   <= r4_tag;
    out_add   <= r4_deliver ? r4_add : {WORDS{1'b0}};
    out_round <= r4_round;
  end

endmodule
