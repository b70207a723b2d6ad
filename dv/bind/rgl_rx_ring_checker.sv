// Assertions on the receive ring's pointers and window, bound into every instance.

module rgl_rx_ring_checker #(
    parameter PTR_W = 17,
    parameter NSRC  = 72,
    parameter WORDS = 59
) (
    input wire             clk,
    input wire             rst_n,
    input wire [PTR_W-1:0] wp,
    input wire [PTR_W-1:0] rp,
    input wire [PTR_W-1:0] fill,
    input wire [      6:0] written,
    input wire [ NSRC-1:0] present,
    input wire             link_reset,
    input wire             take,
    input wire [      6:0] take_count,
    input wire [      6:0] stay_count,
    input wire [      6:0] carry,
    input wire             complete,
    input wire [      8:0] shift_w2,
    input wire [      8:0] shift_w1,
    input wire [      8:0] shift_arrival,
    input wire             w1_valid,
    input wire [      6:0] w1_length,
    input wire [WORDS-1:0] w2_keep,
    input wire [      2:0] enable,
    // the merge's flag_*_reg, as {enable, arrival, W1, W2}
    input wire [3*$clog2(NSRC+WORDS)+2:0] flag_copy
);

  // FILL REGISTER, kept beside the pointers with the words written this cycle
  a_fill_pointers :
  assert property (@(posedge clk) disable iff (!rst_n) fill == wp + written - rp);

  // PRESENT WORDS, a run from entry 0 within the stored words
  a_present_run :
  assert property (@(posedge clk) disable iff (!rst_n) (present & (present + 1'b1)) == '0);

  a_present_stored :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(present) <= fill);

  // READ POINTER, moved on by the count of the take or of the cycle without one
  a_take_moves :
  assert property (@(posedge clk) disable iff (!rst_n) take && !link_reset |=> rp == $past(
      rp + PTR_W'(take_count)
  ));

  a_stay :
  assert property (@(posedge clk) disable iff (!rst_n) !take && !link_reset |=> rp == $past(
      rp + PTR_W'(stay_count)
  ));

  // a take never covers more than one beat of entries
  a_count_beat :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> take_count <= NSRC);

  // entries taken as an arrival and not yet counted: nothing older is left
  a_carry_drained :
  assert property (@(posedge clk) disable iff (!rst_n) carry != 7'd0 |-> fill == '0);

  // the chunk is a run of placed words from the read pointer
  a_present_placed :
  assert property (@(posedge clk) disable iff (!rst_n) present == '0 ||
      $countones(present) + written <= fill);

  // MERGED-SOURCE FIELDS, loaded a cycle ahead, against the same cycle's registers
  logic [PTR_W-1:0] placed_left;
  logic [      8:0] offset_w1;
  logic             complete_ref;

  always_comb begin
    placed_left = fill - PTR_W'(written);
    offset_w1   = (carry != 7'd0) ? 9'(0) - 9'(carry) : 9'(fill);
    if (fill >= PTR_W'(128)) begin
      complete_ref = 1'b0;
    end else if (fill <= PTR_W'(written)) begin
      complete_ref = (present == '0);
    end else begin
      complete_ref = (placed_left == PTR_W'($countones(present)));
    end
  end

  a_w2_keep :
  assert property (@(posedge clk) disable iff (!rst_n) w2_keep == WORDS'((64'd1 << written) - 1));

  // each part's shifter is enabled exactly when the chunk is complete and an entry lands in M
  function automatic logic reaches(input logic [8:0] amount, input logic zero_ok);
    return !amount[8] && amount < 9'(NSRC + WORDS) && (zero_ok || amount != 9'd0);
  endfunction

  a_enable :
  assert property (@(posedge clk) disable iff (!rst_n) enable == {
    complete && reaches(shift_arrival, 1'b0),
    complete && reaches(shift_w1, 1'b1) && w1_valid,
    complete && reaches(shift_w2, 1'b1)
  });

  a_complete :
  assert property (@(posedge clk) disable iff (!rst_n) complete == complete_ref);

  a_shift_w2 :
  assert property (@(posedge clk) disable iff (!rst_n) shift_w2 == 9'(NSRC - placed_left));

  a_shift_w1 :
  assert property (@(posedge clk) disable iff (!rst_n) shift_w1 == 9'(NSRC) - offset_w1);

  a_shift_arrival :
  assert property (@(posedge clk) disable iff (!rst_n)
      shift_arrival == 9'(NSRC) - offset_w1 - 9'(w1_length));

  // the flag shifters' amounts and enables are copies of the registers above
  localparam SW = $clog2(NSRC + WORDS);

  a_flag_copy :
  assert property (@(posedge clk) disable iff (!rst_n) flag_copy == {
    enable, shift_arrival[SW-1:0], shift_w1[SW-1:0], shift_w2[SW-1:0]
  });

endmodule

bind rgl_rx_ring rgl_rx_ring_checker #(
    .PTR_W(PTR_W),
    .NSRC (NSRC),
    .WORDS(WORDS)
) u_ring_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .wp           (wp_reg),
    .rp           (rp_reg),
    .fill         (fill_reg),
    .written      (w2_n),
    .present      (present_reg),
    .link_reset   (link_reset),
    .take         (take),
    .take_count   (take_count),
    .stay_count   (stay_count),
    .carry        (carry),
    .complete     (complete),
    .shift_w2     (shift_w2),
    .shift_w1     (shift_w1),
    .shift_arrival(shift_arrival),
    .w1_valid     (w1_copy_valid),
    .w1_length    (w1_length),
    .w2_keep      (w2_keep),
    .enable       (enable),
    .flag_copy    ({
      u_merge.flag_enable_reg,
      u_merge.flag_shift_arrival_reg,
      u_merge.flag_shift_w1_reg,
      u_merge.flag_shift_w2_reg
    })
);
