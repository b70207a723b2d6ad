// Cover points of the replay buffer and slot scheduler, bound into every instance.

`include "rgl_defs.vh"

// a misspelt name in the bind below must fail, not become an implicit net
`default_nettype none

module rgl_cover_replay (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    active,
    input wire                    decide,
    input wire                    pick_sel,
    input wire                    pick_gbn,
    input wire                    pick_new,
    input wire                    sel_from_side,
    input wire  [1:0]             side_valid,
    input wire                    queue_full,
    input wire                    msg_sel,
    input wire                    gbn_start_nak,
    input wire                    nak_inside,
    input wire                    held_ok,
    input wire                    held_resend,
    input wire                    retrain_resume,
    input wire                    gbn_step,
    input wire  [`RGL_SEQ_W-1:0]  gbn_eff,
    input wire                    t2_write,
    input wire  [`RGL_SEQ_W-1:0]  next_seq,
    input wire                    ev_sel_resend,
    input wire                    ev_gbn_resend,
    input wire                    ev_nak_ignored,
    input wire                    ev_timer_expiry,
    input wire                    retrain_req
);

  localparam [`RGL_SEQ_W-1:0] SEQ_LAST = {`RGL_SEQ_W{1'b1}};

  // RESENDS
  c_selective_resend : cover property (@(posedge clk) disable iff (!rst_n) ev_sel_resend);
  c_resend_from_side_store :
  cover property (@(posedge clk) disable iff (!rst_n) decide && pick_sel && sel_from_side);
  c_gbn_resend : cover property (@(posedge clk) disable iff (!rst_n) ev_gbn_resend);
  c_side_store_full : cover property (@(posedge clk) disable iff (!rst_n) side_valid == 2'b11);
  c_selective_queue_full : cover property (@(posedge clk) disable iff (!rst_n) queue_full);
  c_window_full :
  cover property (@(posedge clk) disable iff (!rst_n) decide && active && !pick_sel && !pick_gbn &&
      !pick_new);

  // NAKS AND HELD RANGES RECEIVED
  c_selective_nak_received :
  cover property (@(posedge clk) disable iff (!rst_n) msg_sel && nak_inside);
  c_gbn_nak_received : cover property (@(posedge clk) disable iff (!rst_n) gbn_start_nak);
  c_nak_ignored : cover property (@(posedge clk) disable iff (!rst_n) ev_nak_ignored);
  c_held_range_received : cover property (@(posedge clk) disable iff (!rst_n) held_ok);
  c_held_range_resend : cover property (@(posedge clk) disable iff (!rst_n) held_resend);

  // TIMER AND RETRAINING
  c_timer_expiry : cover property (@(posedge clk) disable iff (!rst_n) ev_timer_expiry);
  c_replay_limit_retrain : cover property (@(posedge clk) disable iff (!rst_n) retrain_req);
  c_resume_after_retrain : cover property (@(posedge clk) disable iff (!rst_n) retrain_resume);

  // SEQUENCE WRAP
  c_wrap_new_flit :
  cover property (@(posedge clk) disable iff (!rst_n) t2_write && next_seq == SEQ_LAST);
  c_wrap_in_gbn :
  cover property (@(posedge clk) disable iff (!rst_n) gbn_step && gbn_eff == SEQ_LAST);

endmodule

bind rgl_replay rgl_cover_replay u_cover_replay (
    .clk            (clk),
    .rst_n          (rst_n),
    .active         (active),
    .decide         (decide),
    .pick_sel       (pick_sel),
    .pick_gbn       (pick_gbn),
    .pick_new       (pick_new),
    .sel_from_side  (sel_from_side),
    .side_valid     (side_valid_reg),
    .queue_full     (queue_full),
    .msg_sel        (msg_sel),
    .gbn_start_nak  (gbn_start_nak),
    .nak_inside     (nak_inside),
    .held_ok        (held_ok),
    .held_resend    (held_resend),
    .retrain_resume (retrain_resume),
    .gbn_step       (gbn_step),
    .gbn_eff        (gbn_eff),
    .t2_write       (t2_write),
    .next_seq       (next_reg),
    .ev_sel_resend  (ev_sel_resend),
    .ev_gbn_resend  (ev_gbn_resend),
    .ev_nak_ignored (ev_nak_ignored),
    .ev_timer_expiry(ev_timer_expiry),
    .retrain_req    (retrain_req)
);

`default_nettype wire
