// Assertions on link state and transmit credits, bound into rgl_flow_control.

`include "rgl_defs.vh"

module rgl_flow_control_checker #(
    parameter LANES = 16
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              phy_link_up,
    input logic                              s_tx_valid,
    input logic                              s_tx_ready,
    input logic [             (LANES/2)-1:0] s_tx_seg_valid,
    input logic [             (LANES/2)-1:0] s_tx_start,
    input logic [(LANES/2)*`RGL_CLASS_W-1:0] s_tx_class,
    input logic [  (LANES/2)*`RGL_LEN_W-1:0] s_tx_length,
    input logic                              rx_lp_valid,
    input logic                              rx_good,
    input logic [             `RGL_LP_W-1:0] rx_lp,
    input logic [                       2:0] credit_ready,
    input logic [                       2:0] credit_pool,
    input logic                              msg_valid,
    input logic [            `RGL_MSG_W-1:0] msg,
    input logic [           `RGL_LINK_W-1:0] link_state,
    input logic                              link_active,
    input logic                              link_reset,
    input logic                              retrain_req,
    input logic                              ev_bad_retrain,
    input logic                              ev_link_up,
    input logic                              ev_link_down
);

  localparam SEGMENTS = LANES / 2;
  localparam FLAG_HDR = (LANES >= 16) ? `RGL_L_FLAG_HDR : `RGL_S_FLAG_HDR;
  localparam FLAG_DATA = (LANES >= 16) ? `RGL_L_FLAG_DATA : `RGL_S_FLAG_DATA;
  localparam POOLS = `RGL_POOLS;

  // LINK STATE
  wire is_active = (link_state == `RGL_LINK_ACTIVE);
  a_state_code :
  assert property (@(posedge clk) disable iff (!rst_n) link_state != 2'd3);

  a_active_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_active == (link_state == `RGL_LINK_ACTIVE));

  a_down_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_state == `RGL_LINK_DOWN |=> link_state != `RGL_LINK_ACTIVE);

  a_active_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_state == `RGL_LINK_ACTIVE |=> link_state != `RGL_LINK_INIT);

  // A reset of one cycle leaves the state of the cycle before it in $past, so the edge
  // checks start in the second cycle after reset.
  a_reset_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> link_reset == ($past(
      is_active
  ) && !is_active));

  a_up_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> ev_link_up == ($past(
      !is_active
  ) && is_active));

  a_down_event :
  assert property (@(posedge clk) disable iff (!rst_n) ev_link_down == link_reset);

  // RETRAIN REQUESTS
  // One request in the second cycle after reset, and the rest from bad flits, each in R5 of
  // a bad flit. With BAD_LIMIT = 1 bad flits in a row ask in consecutive cycles.
  logic [1:0] rst_history;  // rst_n two cycles and one cycle back
  always_ff @(posedge clk) rst_history <= {rst_history[0], rst_n};
  wire after_reset = (rst_history == 2'b01);

  a_retrain_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) after_reset |-> retrain_req);

  a_retrain_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      retrain_req |-> after_reset || ev_bad_retrain);

  a_bad_retrain_flit :
  assert property (@(posedge clk) disable iff (!rst_n) ev_bad_retrain |-> $past(
      rx_lp_valid && !rx_good
  ));

  a_retrain_low_in_reset :
  assert property (@(posedge clk) !rst_n |=> !retrain_req);

  a_message_held :
  assert property (@(posedge clk) rst_n ##1 rst_n |-> msg_valid);

  // INIT MESSAGES
  // The epoch of the message in force is the block's own epoch.
  wire [`RGL_COUNT_W-1:0] rx_count = rx_lp[`RGL_LP_COUNT];
  wire [`RGL_MSG_W-1:0] rx_msg = rx_lp[`RGL_LP_MSG];
  wire msg_init = (msg[`RGL_MSG_KIND] == `RGL_KIND_CTRL) && (msg[`RGL_MSG_SUB] == `RGL_SUB_INIT);
  wire rx_init_msg = (rx_msg[`RGL_MSG_KIND] == `RGL_KIND_CTRL) &&
      (rx_msg[`RGL_MSG_SUB] == `RGL_SUB_INIT);
  wire rx_other = rx_lp_valid && rx_good && (rx_count <= 6'd59);
  wire rx_answer = rx_lp_valid && rx_good && (rx_count <= 6'd59 || rx_count == `RGL_COUNT_INIT) &&
      rx_init_msg && rx_msg[`RGL_INIT_HEARD] && (rx_msg[`RGL_INIT_ECHO] == msg[`RGL_INIT_EPOCH]);

  a_init_msg_inactive :
  assert property (@(posedge clk) rst_n ##1 rst_n && !link_active |-> msg_init);

  a_init_echo_heard :
  assert property (@(posedge clk) disable iff (!rst_n)
      msg_init && !msg[`RGL_INIT_HEARD] |-> !msg[`RGL_INIT_ECHO]);

  a_init_unused_zero :
  assert property (@(posedge clk) disable iff (!rst_n) msg_init |-> msg[17:3] == 15'd0);

  a_heard_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_active && msg_init |-> msg[`RGL_INIT_HEARD]);

  // A new epoch in the first message after every link down, and the same epoch until the next.
  logic [`RGL_LINK_W-1:0] state_q;
  logic epoch_q;
  logic epoch_known;

  always_ff @(posedge clk) begin
    state_q <= rst_n ? link_state : `RGL_LINK_DOWN;
    if (!rst_n) epoch_known <= 1'b0;
    else if (msg_init) epoch_known <= 1'b1;
    if (msg_init) epoch_q <= msg[`RGL_INIT_EPOCH];
  end

  wire down_entry = (link_state == `RGL_LINK_DOWN) && (state_q != `RGL_LINK_DOWN);

  a_epoch_new :
  assert property (@(posedge clk) disable iff (!rst_n)
      down_entry && epoch_known |-> msg_init && msg[`RGL_INIT_EPOCH] != epoch_q);

  a_epoch_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      msg_init && epoch_known && !down_entry |-> msg[`RGL_INIT_EPOCH] == epoch_q);

  // Only a good flit with heard set that echoes the block's epoch brings the link up.
  a_up_on_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_state == `RGL_LINK_INIT ##1 link_active |-> $past(
      rx_answer
  ));

  a_answer_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_state == `RGL_LINK_INIT && phy_link_up && rx_answer |=> link_active);

  // The link-init message goes in every flit until the first good non-init flit.
  a_init_msg_on_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_state == `RGL_LINK_INIT ##1 link_active |-> msg_init == !$past(
      rx_other
  ));

  a_init_msg_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_active && msg_init && !rx_other |=> msg_init);

  a_init_msg_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_active && (rx_other || !msg_init) |=> !link_active || !msg_init);

  // FLAGS
  a_flags_low_down :
  assert property (@(posedge clk) disable iff (!rst_n) !link_active |-> credit_ready == 3'b000);

  a_np_dedicated :
  assert property (@(posedge clk) disable iff (!rst_n) !credit_pool[1]);

  // Set flags and their pool choices stay put while a presented beat waits.
  for (genvar c = 0; c < 3; c++) begin : g_held
    a_flags_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        s_tx_valid && !s_tx_ready && link_active && credit_ready[c] |=>
        !link_active || (credit_ready[c] && $stable(
        credit_pool[c]
    )));
  end

  // SHADOW CREDITS
  // Limits from the received updates and charges taken at once from each accepted beat.
  logic [15:0] shadow_limit[2*POOLS];
  logic [15:0] shadow_used[2*POOLS];
  logic [15:0] beat_hdr[POOLS];
  logic [15:0] beat_data[POOLS];
  logic [3:0] class_starts;
  wire accept = s_tx_valid && s_tx_ready && link_active;
  wire rx_update = link_active && rx_lp_valid && rx_good && (rx_count <= 6'd59) &&
      (rx_msg[`RGL_MSG_KIND] == `RGL_KIND_CREDIT);

  always_comb begin
    for (int p = 0; p < POOLS; p++) begin
      beat_hdr[p]  = 0;
      beat_data[p] = 0;
    end
    class_starts = 0;
    for (int s = 0; s < SEGMENTS; s++) begin
      int c;
      int p;
      c = int'(s_tx_class[2*s+:2]);
      p = (c == 3 || (c != 1 && credit_pool[c])) ? 3 : c;
      if (s_tx_seg_valid[s] && s_tx_start[s]) begin
        class_starts[c] = 1;
        beat_hdr[p] += 1;
        beat_data[p] += 16'(s_tx_length[8*s+:8]) + 1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !link_active) begin
      for (int i = 0; i < 2 * POOLS; i++) begin
        shadow_limit[i] <= 0;
        shadow_used[i]  <= 0;
      end
    end else begin
      for (int p = 0; p < POOLS; p++) begin
        if (accept) begin
          shadow_used[2*p]   <= shadow_used[2*p] + beat_hdr[p];
          shadow_used[2*p+1] <= shadow_used[2*p+1] + beat_data[p];
        end
      end
      if (rx_update) shadow_limit[rx_msg[`RGL_CREDIT_SEL]] <= rx_msg[`RGL_CREDIT_LIMIT];
    end
  end

  // A beat that starts a packet of a class needs that class's flag.
  a_start_needs_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept |-> (class_starts[2:0] & ~credit_ready) == 3'b000 && !class_starts[3]);

  // The sender never goes past a limit, and a flag means its pools cover the flag's charge.
  for (genvar gp = 0; gp < 2 * POOLS; gp++) begin : g_pool
    wire [15:0] avail = shadow_limit[gp] - shadow_used[gp];
    a_never_negative :
    assert property (@(posedge clk) disable iff (!rst_n) link_active |-> !avail[15]);
  end

  for (genvar gc = 0; gc < 3; gc++) begin : g_class
    wire [ 1:0] pool = (gc != 1 && credit_pool[gc]) ? 2'd3 : 2'(gc);
    wire [15:0] hdr_avail = shadow_limit[2*pool] - shadow_used[2*pool];
    wire [15:0] data_avail = shadow_limit[2*pool+1] - shadow_used[2*pool+1];
    a_flag_covered :
    assert property (@(posedge clk) disable iff (!rst_n)
        credit_ready[gc] |-> !hdr_avail[15] && !data_avail[15] &&
        hdr_avail >= FLAG_HDR && data_avail >= FLAG_DATA);
  end

endmodule

bind rgl_flow_control rgl_flow_control_checker #(
    .LANES(LANES)
) u_flow_control_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .phy_link_up   (phy_link_up),
    .s_tx_valid    (s_tx_valid),
    .s_tx_ready    (s_tx_ready),
    .s_tx_seg_valid(s_tx_seg_valid),
    .s_tx_start    (s_tx_start),
    .s_tx_class    (s_tx_class),
    .s_tx_length   (s_tx_length),
    .rx_lp_valid   (rx_lp_valid),
    .rx_good       (rx_good),
    .rx_lp         (rx_lp),
    .credit_ready  (credit_ready),
    .credit_pool   (credit_pool),
    .msg_valid     (msg_valid),
    .msg           (msg),
    .link_state    (link_state),
    .link_active   (link_active),
    .link_reset    (link_reset),
    .retrain_req   (retrain_req),
    .ev_bad_retrain(ev_bad_retrain),
    .ev_link_up    (ev_link_up),
    .ev_link_down  (ev_link_down)
);
