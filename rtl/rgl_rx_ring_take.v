// Receive ring take: next window, fill, pointer and merged-source fields for the count of words taken.

module rgl_rx_ring_take #(
    parameter NSRC  = 64,
    parameter CHUNK = 64,
    parameter WORDS = 59   // raw entries of an arrival
) (
    input  wire [     5:0] rp_off,
    input  wire [     8:0] fill_low,            // words stored, low bits
    input  wire            fill_high,           // 512 or more stored
    input  wire [     6:0] w1_n,                // words reaching W2 next cycle
    input  wire [     8:0] base_w2,             // next merged-source amounts, count 0
    input  wire [     8:0] base_w1,
    input  wire [     8:0] base_arrival,
    input  wire [     3:0] cand_ok,             // lines rp_line to rp_line + 3 can enter the window
    input  wire [  NSRC:0] count_hot,           // words taken this cycle, one-hot
    output wire [     1:0] advance,             // lines the window moves on
    output wire [     5:0] off_next,
    output wire [     8:0] fill_low_next,
    output wire            fill_less,           // the high fill bits step down
    output wire            fill_more,           // or up
    output wire [NSRC-1:0] present_next,
    output wire            complete_next,       // next chunk holds every placed word
    output wire [     8:0] shift_w2_next,       // NSRC less the part's position
    output wire [     8:0] shift_w1_next,
    output wire [     8:0] shift_arrival_next,
    output wire [     2:0] reach_next           // W2, W1 copy, arrival: some entry lands in M
);

  integer                     i;

  reg     [              7:0] count_sum;
  reg     [              8:0] count_left;
  reg     [              1:0] count_ok;
  // only the line bits of a window position are read
  /* verilator lint_off UNUSEDSIGNAL */
  reg     [              7:0] span_pos;
  /* verilator lint_on UNUSEDSIGNAL */
  reg     [       2*NSRC-1:0] span_fill;  // a stored word lies this far from the read pointer
  reg     [       4*NSRC-1:0] span_line;  // and in this candidate line
  reg     [              1:0] end_line;
  reg     [              9:0] fill_sum;
  integer                     c;

  // Every next-state field is formed for each count from registers, then
  // picked by the one-hot count with one AND-OR per bit.
  reg     [   (NSRC+1)*2-1:0] each_advance;
  reg     [   (NSRC+1)*6-1:0] each_off;
  reg     [   (NSRC+1)*9-1:0] each_fill;
  reg     [           NSRC:0] each_borrow;
  reg     [           NSRC:0] each_carry;
  reg     [(NSRC+1)*NSRC-1:0] each_present;
  reg     [           NSRC:0] each_complete;
  reg     [   (NSRC+1)*9-1:0] each_shift_w2;
  reg     [   (NSRC+1)*9-1:0] each_shift_w1;
  reg     [   (NSRC+1)*9-1:0] each_shift_arrival;
  reg     [   (NSRC+1)*3-1:0] each_reach;
  reg     [              8:0] amount;
  reg     [           NSRC:0] pick_column;
  integer                     f;

  // only the line bits of the last placed word are read
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [              9:0] last_pos = {4'd0, rp_off} + {1'b0, fill_low} - 10'd1;
  /* verilator lint_on UNUSEDSIGNAL */
  reg     [              1:0] count_line;

  always @* begin
    for (i = 0; i < 2 * NSRC; i = i + 1) begin
      span_pos = {2'b00, rp_off} + i[7:0];
      span_line[2*i+:2] = span_pos[7:6];
      span_fill[i] = fill_high || (i[8:0] < fill_low);
    end
    for (c = 0; c <= NSRC; c = c + 1) begin
      count_sum = {2'b00, rp_off} + c[7:0];
      count_left = fill_low - c[8:0];
      // the next fill adds the words that reach W2 next cycle
      fill_sum = {1'b0, count_left} + {3'd0, w1_n};
      // the window the count leaves, as the formatter will see it
      count_ok = (count_sum[7:6] == 2'd0) ? cand_ok[1:0] :
          (count_sum[7:6] == 2'd1) ? cand_ok[2:1] : cand_ok[3:2];
      each_advance[2*c+:2] = count_sum[7:6];
      each_off[6*c+:6] = count_sum[5:0];
      each_fill[9*c+:9] = fill_sum[8:0];
      each_borrow[c] = (fill_low < c[8:0]) && !fill_sum[9];
      each_carry[c] = fill_sum[9] && !(fill_low < c[8:0]);
      // The chunk of this column is complete when no placed word is left,
      // or when the rest fits one beat and the lines of its first and last
      // words can both enter the window (the same line or neighbours).
      count_line = count_sum[7:6];
      each_complete[c] = !fill_high && ((fill_low <= c[8:0]) ||
          (count_left <= CHUNK[8:0] && cand_ok[count_line] && cand_ok[last_pos[7:6]]));
      // the next s is fill - c, so each amount moves on by the count
      each_shift_w2[9*c+:9] = base_w2 + c[8:0];
      each_shift_w1[9*c+:9] = base_w1 + c[8:0];
      each_shift_arrival[9*c+:9] = base_arrival + c[8:0];
      // an amount from 0 (1 for the arrival) to NSRC + WORDS - 1 lands an entry below NSRC
      amount = each_shift_w2[9*c+:9];
      each_reach[3*c] = !amount[8] && (amount < NSRC + WORDS);
      amount = each_shift_w1[9*c+:9];
      each_reach[3*c+1] = !amount[8] && (amount < NSRC + WORDS);
      amount = each_shift_arrival[9*c+:9];
      each_reach[3*c+2] = !amount[8] && (amount < NSRC + WORDS) && (amount != 9'd0);
      // Entry i of the next chunk is present when its word is stored and
      // lies in the window's first line, or in the second one if that is
      // ready, and the chunk holds at most one beat's slots.
      for (i = 0; i < NSRC; i = i + 1) begin
        end_line = span_line[2*((c+i)%(2*NSRC))+:2];
        each_present[NSRC*c+i] = (i < CHUNK) && span_fill[(c+i)%(2*NSRC)] && count_ok[0] &&
            (end_line == count_sum[7:6] || (end_line == count_sum[7:6] + 2'd1 && count_ok[1]));
      end
    end
  end

  // PICK BY THE CHUNK COUNT
  // Each column's fields are packed into one record, and every record bit is
  // picked by the one-hot count with one AND-OR.
  localparam FW = 2 + 6 + 9 + NSRC + 9 + 9 + 9 + 3 + 3;  // record bits
  reg [(NSRC+1)*FW-1:0] each_record;
  reg [         FW-1:0] picked;

  always @* begin
    for (c = 0; c <= NSRC; c = c + 1) begin
      each_record[FW*c+:FW] = {
        each_advance[2*c+:2],
        each_off[6*c+:6],
        each_fill[9*c+:9],
        each_present[NSRC*c+:NSRC],
        each_shift_w2[9*c+:9],
        each_shift_w1[9*c+:9],
        each_shift_arrival[9*c+:9],
        each_reach[3*c+:3],
        each_borrow[c],
        each_carry[c],
        each_complete[c]
      };
    end
    for (f = 0; f < FW; f = f + 1) begin
      for (c = 0; c <= NSRC; c = c + 1) begin
        pick_column[c] = each_record[FW*c+f];
      end
      picked[f] = |(count_hot & pick_column);
    end
  end

  assign {advance, off_next, fill_low_next, present_next, shift_w2_next, shift_w1_next,
          shift_arrival_next, reach_next, fill_less, fill_more, complete_next} = picked;

endmodule
