`include "rgl_defs.vh"

module rgl_replay_checker #(
    parameter int LANES = 16,
    parameter int ROWS  = 256,
    parameter int ROW_W = 8
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   link_reset,
    input logic [ `RGL_SEQ_W-1:0] next_reg,
    input logic [ `RGL_SEQ_W-1:0] base_reg,
    input logic [       ROWS-1:0] row_valid_reg,
    input logic [       ROWS-1:0] free_mask,
    input logic [            1:0] side_valid_reg,
    input logic [ `RGL_SEQ_W-1:0] side_seq_reg   [   2],
    input logic [ `RGL_SEQ_W-1:0] row_seq_reg    [ROWS],
    input logic                   decide,
    input logic                   sel_copy,
    input logic [ `RGL_SEQ_W-1:0] queue_head_seq,
    input logic                   t2_write,
    input logic [            4:0] queue_count_reg,
    input logic                   out_valid,
    input logic                   out_resend,
    input logic                   out_payload,
    input logic [ `RGL_SEQ_W-1:0] out_seq,
    input logic                   slot_new,
    input logic                   row_free,
    input logic [`RGL_LINK_W-1:0] link_state,
    input logic                   rx_lp_valid,
    input logic                   rx_good,
    input logic [  `RGL_LP_W-1:0] rx_lp
);

  localparam int SeqW = `RGL_SEQ_W;

  // WINDOW
  wire [SeqW-1:0] span = next_reg - base_reg;

  a_window :
  assert property (@(posedge clk) disable iff (!rst_n) {1'b0, span} <= (SeqW + 1)'(`RGL_SEQ_HALF))
  else $error("span from the oldest unacknowledged flit reached %0d", span);

  // ROWS
  // A valid row holds a flit inside the unacknowledged span, and a row is
  // freed only when an ack or held range covers it, when its flit moves to the
  // side store, or when the link goes down.
  logic [ROWS-1:0] outside;
  logic [ROWS-1:0] copy_mask;

  always_comb begin
    for (int r = 0; r < ROWS; r++) begin
      outside[r] = row_valid_reg[r] && (SeqW'(row_seq_reg[r] - base_reg) >= span
          || row_seq_reg[r][ROW_W-1:0] != ROW_W'(r));
    end
    copy_mask = '0;
    if (decide && sel_copy) copy_mask[queue_head_seq[ROW_W-1:0]] = 1'b1;
  end

  a_rows_in_span :
  assert property (@(posedge clk) disable iff (!rst_n) outside == '0)
  else $error("a valid row holds a flit outside the unacknowledged span");

  // coverage by the received link payload, worked out here from its fields
  wire lp_use = rx_lp_valid && rx_good && link_state == `RGL_LINK_ACTIVE &&
      rx_lp[`RGL_LP_COUNT] != `RGL_COUNT_INIT;
  wire [SeqW-1:0] ack_dist = SeqW'(rx_lp[`RGL_LP_ACK] - base_reg);
  wire [`RGL_MSG_W-1:0] lp_msg = rx_lp[`RGL_LP_MSG];
  wire held = lp_use && lp_msg[`RGL_MSG_KIND] == `RGL_KIND_HELD;
  wire [SeqW-1:0] low_dist = SeqW'(lp_msg[`RGL_HELD_MISSING] - base_reg);
  wire [SeqW-1:0] high_dist = SeqW'(lp_msg[`RGL_HELD_HIGH] - base_reg);
  logic [ROWS-1:0] covered;

  always_comb begin
    for (int r = 0; r < ROWS; r++) begin
      automatic logic [SeqW-1:0] d = SeqW'(row_seq_reg[r] - base_reg);
      covered[r] = (lp_use && ack_dist <= span && d < ack_dist)
          || (held && high_dist < span && d > low_dist && d <= high_dist);
    end
  end

  a_row_freed_by_ack :
  assert property (@(posedge clk) disable iff (!rst_n || link_reset) !$past(
      link_reset
  ) |-> ($past(
      row_valid_reg
  ) & ~row_valid_reg & ~$past(
      covered | copy_mask
  )) == '0)
  else $error("a row was freed without an acknowledgement covering it");

  a_free_only_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (free_mask & ~row_valid_reg) == '0)
  else $error("free mask names an empty row");

  a_write_free_row :
  assert property (@(posedge clk) disable iff (!rst_n) t2_write |-> !row_valid_reg[next_reg[ROW_W-1:0]])
  else $error("new flit written over a valid row");

  // NEW FLITS LEAVE IN SEQUENCE ORDER
  logic [SeqW-1:0] expect_seq;

  always_ff @(posedge clk) begin
    if (!rst_n || link_reset) expect_seq <= '0;
    else if (out_valid && out_payload && !out_resend) expect_seq <= expect_seq + 1'b1;
  end

  a_new_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || link_reset)
      out_valid && out_payload && !out_resend |-> out_seq == expect_seq)
  else $error("new flit %0d out of sequence, %0d expected", out_seq, expect_seq);

  // a resend may have been acknowledged after its slot was decided, so it can
  // be just behind the window, never ahead of it; a slot left over from before
  // a link reset keeps its source but is not sequenced (no payload)
  a_resend_sent :
  assert property (@(posedge clk) disable iff (!rst_n || link_reset)
      out_valid && out_resend && out_payload |->
      SeqW'(next_reg - out_seq - 1'b1) < SeqW'(`RGL_SEQ_HALF))
  else $error("resent flit %0d was never sent", out_seq);

  // side entries hold unacknowledged flits only
  a_side_in_span :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!side_valid_reg[0] || SeqW'(side_seq_reg[0] - base_reg) < span) &&
      (!side_valid_reg[1] || SeqW'(side_seq_reg[1] - base_reg) < span))
  else $error("side store holds an acknowledged flit");

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count_reg <= 5'd16)
  else $error("selective queue count beyond its depth");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({out_valid, slot_new, row_free}))
  else $error("control output unknown");

endmodule

bind rgl_replay rgl_replay_checker #(
    .LANES(LANES),
    .ROWS (ROWS),
    .ROW_W(ROW_W)
) u_replay_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .link_reset     (link_reset),
    .next_reg       (next_reg),
    .base_reg       (base_reg),
    .row_valid_reg  (row_valid_reg),
    .free_mask      (free_mask),
    .side_valid_reg (side_valid_reg),
    .side_seq_reg   (side_seq_reg),
    .row_seq_reg    (row_seq_reg),
    .decide         (decide),
    .sel_copy       (sel_copy),
    .queue_head_seq (queue_head_seq),
    .t2_write       (t2_write),
    .queue_count_reg(queue_count_reg),
    .out_valid      (out_valid),
    .out_resend     (out_resend),
    .out_payload    (out_payload),
    .out_seq        (out_seq),
    .slot_new       (slot_new),
    .row_free       (row_free),
    .link_state     (link_state),
    .rx_lp_valid    (rx_lp_valid),
    .rx_good        (rx_good),
    .rx_lp          (rx_lp)
);
