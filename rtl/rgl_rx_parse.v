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

  // word tags, shared with the ring and the formatter
  localparam TAG_BODY = 2'd0;
  localparam TAG_LAST = 2'd1;
  localparam TAG_PREFIX = 2'd2;
  localparam TAG_LAST_SHORT = 2'd3;

  integer p;
  integer q;
  integer d;
  integer lvl;

  // TABLE LOOKUPS as one-hot AND-OR trees
  function [PW-1:0] ptr_jump;
    input [NODES*PW-1:0] table_in;
    input integer node;
    integer entry;
    begin
      ptr_jump = {PW{1'b0}};
      // successors never point backwards
      for (entry = node; entry < NODES; entry = entry + 1) begin
        if (table_in[PW*node+:PW] == entry[PW-1:0]) begin
          ptr_jump = ptr_jump | table_in[PW*entry+:PW];
        end
      end
    end
  endfunction

  function [PW-1:0] ptr_pick;
    input [NODES*PW-1:0] table_in;
    input [PW-1:0] index;
    integer entry;
    begin
      ptr_pick = {PW{1'b0}};
      for (entry = 0; entry < NODES; entry = entry + 1) begin
        if (index == entry[PW-1:0]) begin
          ptr_pick = ptr_pick | table_in[PW*entry+:PW];
        end
      end
    end
  endfunction

  function [CW:0] exit_pick;
    input [NODES*CW-1:0] exit_in;
    input [NODES-1:0] short_in;
    input [PW-1:0] index;
    integer entry;
    begin
      exit_pick = {(CW + 1) {1'b0}};
      for (entry = 0; entry < NODES; entry = entry + 1) begin
        if (index == entry[PW-1:0]) begin
          exit_pick = exit_pick | {short_in[entry], exit_in[CW*entry+:CW]};
        end
      end
    end
  endfunction

  // R2 DECODE
  reg [   WORDS-1:0] r2_marker;
  reg [   WORDS-1:0] r2_bad;
  reg [NODES*PW-1:0] r2_ptr0;
  reg [NODES*CW-1:0] r2_exit;
  reg [   NODES-1:0] r2_short;
  reg [NODES*PW-1:0] r2_ptr1;
  reg [NODES*PW-1:0] r2_ptr2;
  reg [         8:0] r2_next;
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
      // terminal nodes point at themselves
      if (r2_next < {2'b00, r2_count}) begin
        r2_ptr0[PW*p+:PW] = r2_next[PW-1:0];
      end else begin
        r2_ptr0[PW*p+:PW] = p[PW-1:0];
      end
      r2_exit[CW*p+:CW] = r2_next - {2'b00, r2_count};
    end
    for (p = WORDS; p < NODES; p = p + 1) begin
      r2_short[p] = 1'b0;
      r2_ptr0[PW*p+:PW] = p[PW-1:0];
      r2_exit[CW*p+:CW] = {CW{1'b0}};
    end
    for (p = 0; p < NODES; p = p + 1) begin
      r2_ptr1[PW*p+:PW] = ptr_jump(r2_ptr0, p);
    end
    for (p = 0; p < NODES; p = p + 1) begin
      r2_ptr2[PW*p+:PW] = ptr_jump(r2_ptr1, p);
    end
  end

  // R3 REGISTERS
  reg                     r3_valid_reg;
  reg [`RGL_PAY_BITS-1:0] r3_words_reg;
  reg [              6:0] r3_count_reg;
  reg [        WORDS-1:0] r3_marker_reg;
  reg [        WORDS-1:0] r3_bad_reg;
  reg [        NODES-1:0] r3_short_reg;
  reg [     NODES*CW-1:0] r3_exit_reg;
  reg [     NODES*PW-1:0] r3_ptr0_reg;
  reg [     NODES*PW-1:0] r3_ptr1_reg;
  reg [     NODES*PW-1:0] r3_ptr2_reg;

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
    r3_exit_reg   <= r2_exit;
    r3_ptr0_reg   <= r2_ptr0;
    r3_ptr1_reg   <= r2_ptr1;
    r3_ptr2_reg   <= r2_ptr2;
  end

  // R3 DOUBLING
  reg [NODES*PW-1:0] r3_ptr3;
  reg [NODES*PW-1:0] r3_ptr4;
  reg [NODES*PW-1:0] r3_ptr5;
  reg [NODES*PW-1:0] r3_term;
  reg [WORDS*7-1:0] r3_short_end;  // prefix d words back opens a packet of d body words
  reg [`RGL_LEN_W-1:0] r3_len;

  always @* begin
    for (p = 0; p < NODES; p = p + 1) begin
      r3_ptr3[PW*p+:PW] = ptr_jump(r3_ptr2_reg, p);
    end
    for (p = 0; p < NODES; p = p + 1) begin
      r3_ptr4[PW*p+:PW] = ptr_jump(r3_ptr3, p);
    end
    for (p = 0; p < NODES; p = p + 1) begin
      r3_ptr5[PW*p+:PW] = ptr_jump(r3_ptr4, p);
    end
    for (p = 0; p < NODES; p = p + 1) begin
      r3_term[PW*p+:PW] = ptr_jump(r3_ptr5, p);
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
  reg [     NODES*CW-1:0] r4_exit_reg;
  reg [   NODES*PW*6-1:0] r4_ptr_reg;  // 2^k successors, k = 0 to 5
  reg [     NODES*PW-1:0] r4_term_reg;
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
    r4_exit_reg      <= r3_exit_reg;
    r4_ptr_reg       <= {r3_ptr5, r3_ptr4, r3_ptr3, r3_ptr2_reg, r3_ptr1_reg, r3_ptr0_reg};
    r4_term_reg      <= r3_term;
    r4_short_end_reg <= r3_short_end;
  end

  // R4 SELECT BY CARRY
  reg [     CW-1:0] carry_reg;
  reg               open_short_reg;
  reg [     CW-1:0] carry_next;
  reg               open_short_next;
  reg               r4_inside;
  reg [     PW-1:0] r4_entry_term;
  reg [  NODES-1:0] r4_chain;  // prefix and padding positions
  reg [  WORDS-1:0] r4_chain_step;
  reg               r4_deliver;
  reg               r4_next_chain;
  reg               r4_last;
  reg               r4_short_last;
  reg               r4_protocol;
  reg [  WORDS-1:0] r4_skip;
  reg [2*WORDS-1:0] r4_tag;
  reg [  WORDS-1:0] r4_add;
  reg [  WORDS-1:0] r4_round;

  always @* begin
    r4_deliver = r4_valid_reg && in_deliver && link_active && !link_reset;
    r4_inside = carry_reg < {2'b00, r4_count_reg};
    r4_entry_term = ptr_pick(r4_term_reg, carry_reg[PW-1:0]);
    if (r4_inside) begin
      {open_short_next, carry_next} = exit_pick(r4_exit_reg, r4_short_reg, r4_entry_term);
    end else begin
      carry_next = carry_reg - {2'b00, r4_count_reg};
      open_short_next = open_short_reg;
    end

    // chain from the entry offset, one doubling level at a time
    // the carry compare gates the result late, off the walk's path
    r4_chain = {NODES{1'b0}};
    r4_chain[carry_reg[PW-1:0]] = 1'b1;
    for (lvl = 5; lvl >= 0; lvl = lvl - 1) begin
      r4_chain_step = r4_chain[WORDS-1:0];
      for (q = 1; q < WORDS; q = q + 1) begin
        for (p = 0; p < q; p = p + 1) begin
          if (r4_chain_step[p] && (r4_ptr_reg[PW*(NODES*lvl+p)+:PW] == q[PW-1:0])) begin
            r4_chain[q] = 1'b1;
          end
        end
      end
    end
    if (!r4_inside) begin
      r4_chain = {NODES{1'b0}};
    end

    // word tags
    r4_protocol = 1'b0;
    for (p = 0; p < WORDS; p = p + 1) begin
      if (p + 1 < r4_count_reg) begin
        r4_next_chain = r4_chain[p+1];
      end else begin
        r4_next_chain = (carry_next == {CW{1'b0}});
      end
      r4_last = !r4_chain[p] && r4_next_chain;
      if (carry_reg == p[CW-1:0] + 1'b1) begin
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
      r4_skip[p] = (p >= r4_count_reg) || (r4_chain[p] && !r4_marker_reg[p]);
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
      open_short_reg <= 1'b0;
      out_valid <= 1'b0;
      ev_protocol <= 1'b0;
    end else begin
      if (link_reset || !link_active) begin
        carry_reg <= {CW{1'b0}};
        open_short_reg <= 1'b0;
      end else if (r4_deliver) begin
        carry_reg <= carry_next;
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
