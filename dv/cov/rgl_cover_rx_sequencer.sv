// Cover points of the receive sequencer, bound into every instance.

`include "rgl_defs.vh"

// a misspelt name in the bind below must fail, not become an implicit net
`default_nettype none

module rgl_cover_rx_sequencer (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   good_flit,
    input wire                   bad_flit,
    input wire                   deliver_now,
    input wire                   duplicate,
    input wire                   hold,
    input wire                   drop,
    input wire                   far,
    input wire                   rd_issue,
    input wire                   rel_step,
    input wire  [`RGL_SEQ_W-1:0] rel_seq,
    input wire                   retry_due,
    input wire                   load_held,
    input wire                   send_top,
    input wire                   msg_taken,
    input wire                   msg_valid,
    input wire                   msg_nak,
    input wire                   msg_gbn
);

  localparam [`RGL_SEQ_W-1:0] SEQ_LAST = {`RGL_SEQ_W{1'b1}};

  wire msg_sent = msg_taken && msg_valid;

  // ARRIVALS
  c_expected_delivered : cover property (@(posedge clk) disable iff (!rst_n) deliver_now);
  c_duplicate_dropped : cover property (@(posedge clk) disable iff (!rst_n) duplicate);
  c_held : cover property (@(posedge clk) disable iff (!rst_n) hold);
  c_dropped_distance : cover property (@(posedge clk) disable iff (!rst_n) drop && far);
  c_dropped_room : cover property (@(posedge clk) disable iff (!rst_n) drop && !far);
  c_bad_flit : cover property (@(posedge clk) disable iff (!rst_n) bad_flit);
  c_release_with_arrival :
  cover property (@(posedge clk) disable iff (!rst_n) rd_issue && good_flit);
  c_sequence_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) rel_step && rel_seq == SEQ_LAST);

  // MESSAGES SENT
  c_selective_nak_sent :
  cover property (@(posedge clk) disable iff (!rst_n) msg_sent && msg_nak && !msg_gbn);
  c_gbn_nak_sent : cover property (@(posedge clk) disable iff (!rst_n) msg_sent && msg_gbn);
  c_held_range_sent : cover property (@(posedge clk) disable iff (!rst_n) msg_sent && !msg_nak);
  c_second_held_range : cover property (@(posedge clk) disable iff (!rst_n) load_held && send_top);
  c_nak_retry : cover property (@(posedge clk) disable iff (!rst_n) retry_due);

endmodule

bind rgl_rx_sequencer rgl_cover_rx_sequencer u_cover_rx_sequencer (
    .clk        (clk),
    .rst_n      (rst_n),
    .good_flit  (good_flit),
    .bad_flit   (bad_flit),
    .deliver_now(deliver_now),
    .duplicate  (duplicate),
    .hold       (hold),
    .drop       (drop),
    .far        (far),
    .rd_issue   (rd_issue),
    .rel_step   (rel_step),
    .rel_seq    (rel_reg),
    .retry_due  (retry_due),
    .load_held  (load_held),
    .send_top   (send_top),
    .msg_taken  (msg_taken),
    .msg_valid  (msg_valid_reg),
    .msg_nak    (msg_nak_reg),
    .msg_gbn    (msg_gbn_reg)
);

`default_nettype wire
