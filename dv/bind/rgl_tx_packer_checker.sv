// Handshake, queue and flit invariants of the transmit packer.

module rgl_tx_packer_checker #(
    parameter int LANES = 16,
    parameter int QW = 8,
    parameter int OW = 7,
    parameter int DEPTH = 202,
    parameter int BEAT_MAX = 72,
    parameter int WIDTHS = 4
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     s_tx_valid,
    input logic                     s_tx_ready,
    input logic [(LANES/2)*256-1:0] s_tx_data,
    input logic [    (LANES/2)-1:0] s_tx_seg_valid,
    input logic [    (LANES/2)-1:0] s_tx_start,
    input logic [    (LANES/2)-1:0] s_tx_end,
    input logic [  (LANES/2)*3-1:0] s_tx_offset,
    input logic [  (LANES/2)*3-1:0] s_tx_empty,
    input logic [  (LANES/2)*2-1:0] s_tx_class,
    input logic [  (LANES/2)*8-1:0] s_tx_length,
    input logic [              2:0] credit_ready,
    input logic [              2:0] credit_pool,
    input logic                     link_active,
    input logic                     link_reset,
    input logic                     row_free,
    input logic                     accept,
    input logic                     keep,
    input logic                     drop,
    input logic [           OW-1:0] beat_count,
    input logic [           QW-1:0] queue_count,
    input logic [           OW-1:0] stage_count,
    input logic [           QW-1:0] available,
    input logic                     place,
    input logic [              5:0] placed,
    input logic [              5:0] share_size,
    input logic                     closed_now,
    input logic [     DEPTH*32-1:0] queue_kept,
    input logic [     2*WIDTHS-1:0] drops,
    input logic [(LANES >= 16 ? 1888 : 512)-1:0] flit_words,
    input logic [              5:0] flit_count,
    input logic                     flit_done
);

  localparam int SEGMENTS = LANES / 2;
  localparam int PAY = 59;

  logic [ 2:0] starts;
  logic [31:0] words_in;
  logic [31:0] words_out;

  always_comb begin
    starts = 3'd0;
    for (int s = 0; s < SEGMENTS; s++) begin
      if (s_tx_seg_valid[s] && s_tx_start[s] && s_tx_class[2*s+:2] != 2'd3) begin
        starts[s_tx_class[2*s+:2]] = 1'b1;
      end
    end
  end

  // WORD CONSERVATION
  // Words kept since the last link reset, less words placed, are exactly the
  // words in stage 1 and in the queue.
  always_ff @(posedge clk) begin
    if (!rst_n || link_reset) begin
      words_in  <= 32'd0;
      words_out <= 32'd0;
    end else begin
      words_in  <= words_in + (keep ? 32'(beat_count) : 32'd0);
      words_out <= words_out + 32'(placed);
    end
  end

  a_conserve :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      link_reset
  ) && $past(
      rst_n
  ) |-> words_in - words_out == 32'(available))
  else $error("packer: queued words %0d, kept %0d, placed %0d", available, words_in, words_out);

  // CLIENT HANDSHAKE
  a_valid_hold :
  assert property (@(posedge clk) disable iff (!rst_n) s_tx_valid && !s_tx_ready |=> s_tx_valid);

  a_beat_hold :
  assert property (@(posedge clk) disable iff (!rst_n) s_tx_valid && !s_tx_ready |=> $stable(
      s_tx_data
  ) && $stable(
      s_tx_seg_valid
  ) && $stable(
      s_tx_start
  ) && $stable(
      s_tx_end
  ) && $stable(
      s_tx_offset
  ) && $stable(
      s_tx_empty
  ) && $stable(
      s_tx_class
  ) && $stable(
      s_tx_length
  ));

  // The credit flags of a waiting beat stay until it is accepted, unless the
  // link leaves the active state.
  for (genvar c = 0; c < 3; c++) begin : g_credit
    a_credit_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        s_tx_valid && !s_tx_ready && starts[c] && credit_ready[c] && link_active |=>
        link_reset || !link_active || (credit_ready[c] && $stable(
        credit_pool[c]
    )));
  end

  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_tx_ready);

  a_ready_terms :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_tx_ready && !drop |-> link_active && row_free && ((starts & ~credit_ready) == 3'd0));

  a_accept :
  assert property (@(posedge clk) accept == (s_tx_valid && s_tx_ready));

  a_keep :
  assert property (@(posedge clk) disable iff (!rst_n) keep |-> accept && !drop && !link_reset);

  // QUEUE
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(queue_count) <= DEPTH && int'(available) <= DEPTH);

  a_stage_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(stage_count) <= BEAT_MAX && int'(beat_count) <= BEAT_MAX);

  // The stage-1 beat is merged into the queue by OR, so every queued word at
  // and above the count must be zero.
  a_queue_zero_above :
  assert property (@(posedge clk) disable iff (!rst_n)
      (queue_kept >> (32 * int'(queue_count))) == '0);

  // Placed words are dropped from the queue by one shift leg at most.
  a_one_drop :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(drops));

  a_queue_next :
  assert property (@(posedge clk) disable iff (!rst_n) !link_reset |=> queue_count == $past(
      available - QW'(placed)
  ));

  // PLACEMENT
  a_placed :
  assert property (@(posedge clk) disable iff (!rst_n)
      placed == (place ? ((available < QW'(share_size)) ? 6'(available) : share_size) : 6'd0));

  a_closed :
  assert property (@(posedge clk) disable iff (!rst_n) closed_now |-> placed == 6'd0);

  // FLIT
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(flit_count) <= PAY);

  // On the small build the register holds the flit's last beat, words 48 to 63.
  localparam int TailBase = (LANES >= 16) ? 0 : 48;
  wire [5:0] tail_words = (int'(flit_count) > TailBase) ? 6'(int'(flit_count) - TailBase) : 6'd0;

  a_zero_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
      flit_done |-> (flit_words >> (32 * int'(tail_words))) == '0);

endmodule

bind rgl_tx_packer rgl_tx_packer_checker #(
    .LANES(LANES),
    .QW(QW),
    .OW(OW),
    .DEPTH(DEPTH),
    .BEAT_MAX(BEAT_MAX),
    .WIDTHS(WIDTHS)
) u_rgl_tx_packer_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_tx_valid(s_tx_valid),
    .s_tx_ready(s_tx_ready),
    .s_tx_data(s_tx_data),
    .s_tx_seg_valid(s_tx_seg_valid),
    .s_tx_start(s_tx_start),
    .s_tx_end(s_tx_end),
    .s_tx_offset(s_tx_offset),
    .s_tx_empty(s_tx_empty),
    .s_tx_class(s_tx_class),
    .s_tx_length(s_tx_length),
    .credit_ready(credit_ready),
    .credit_pool(credit_pool),
    .link_active(link_active),
    .link_reset(link_reset),
    .row_free(row_free),
    .accept(accept),
    .keep(keep),
    .drop(drop_reg),
    .beat_count(beat_count),
    .queue_count(queue_count_reg),
    .stage_count(stage_count_reg),
    .available(available),
    .place(place),
    .placed(placed),
    .share_size(share_size),
    .closed_now(closed_now),
    .queue_kept(queue_kept),
    .drops({drop_full_reg, drop_last_reg}),
    .flit_words(flit_words),
    .flit_count(flit_count),
    .flit_done(flit_done)
);
