// Cover points of the transmit packer, bound into every instance.

`include "rgl_defs.vh"

// a misspelt name in the bind below must fail, not become an implicit net
`default_nettype none

module rgl_cover_tx_packer #(
    parameter LANES = 16
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     link_active,
    input wire                     s_tx_valid,
    input wire                     s_tx_ready,
    input wire  [LANES/2-1:0]      s_tx_seg_valid,
    input wire  [LANES/2-1:0]      s_tx_start,
    input wire  [LANES/2*2-1:0]    s_tx_class,
    input wire  [LANES/2*8-1:0]    s_tx_length,
    input wire  [2:0]              credit_pool,
    input wire                     place,
    input wire                     short,
    input wire                     stream_open,
    input wire                     drop,
    input wire  [`RGL_WIDTH_W-1:0] tx_width,
    input wire                     share_valid,
    input wire                     flit_done,
    input wire  [`RGL_COUNT_W-1:0] flit_count
);

  localparam SEGMENTS = LANES / 2;

  wire flit_out = share_valid && flit_done && link_active;
  wire accept = s_tx_valid && s_tx_ready && link_active;

  // STARTS OF THE ACCEPTED BEAT, by class, pool and body length
  logic [2:0] class_dedicated;
  logic [2:0] class_shared;
  logic [5:0] length_seen;  // bodies of 1, 2, 7, 8, 59 and 256 words

  always_comb begin
    class_dedicated = 3'd0;
    class_shared = 3'd0;
    length_seen = 6'd0;
    for (int s = 0; s < SEGMENTS; s++) begin
      if (accept && s_tx_seg_valid[s] && s_tx_start[s]) begin
        for (int c = 0; c < 3; c++) begin
          if (s_tx_class[2*s+:2] == 2'(c)) begin
            class_dedicated[c] = class_dedicated[c] | !credit_pool[c];
            class_shared[c] = class_shared[c] | credit_pool[c];
          end
        end
        length_seen[0] = length_seen[0] | (s_tx_length[8*s+:8] == 8'd0);
        length_seen[1] = length_seen[1] | (s_tx_length[8*s+:8] == 8'd1);
        length_seen[2] = length_seen[2] | (s_tx_length[8*s+:8] == 8'd6);
        length_seen[3] = length_seen[3] | (s_tx_length[8*s+:8] == 8'd7);
        length_seen[4] = length_seen[4] | (s_tx_length[8*s+:8] == 8'd58);
        length_seen[5] = length_seen[5] | (s_tx_length[8*s+:8] == 8'd255);
      end
    end
  end

  // PACKETS
  c_posted_dedicated : cover property (@(posedge clk) disable iff (!rst_n) class_dedicated[0]);
  c_posted_shared : cover property (@(posedge clk) disable iff (!rst_n) class_shared[0]);
  c_non_posted : cover property (@(posedge clk) disable iff (!rst_n) class_dedicated[1]);
  c_completion_dedicated : cover property (@(posedge clk) disable iff (!rst_n) class_dedicated[2]);
  c_completion_shared : cover property (@(posedge clk) disable iff (!rst_n) class_shared[2]);
  c_body_1 : cover property (@(posedge clk) disable iff (!rst_n) length_seen[0]);
  c_body_2 : cover property (@(posedge clk) disable iff (!rst_n) length_seen[1]);
  c_body_7 : cover property (@(posedge clk) disable iff (!rst_n) length_seen[2]);
  c_body_8 : cover property (@(posedge clk) disable iff (!rst_n) length_seen[3]);
  c_body_59 : cover property (@(posedge clk) disable iff (!rst_n) length_seen[4]);
  c_body_256 : cover property (@(posedge clk) disable iff (!rst_n) length_seen[5]);

  // FLITS
  c_count_nop : cover property (@(posedge clk) disable iff (!rst_n) flit_out && flit_count == 6'd0);
  c_count_1 : cover property (@(posedge clk) disable iff (!rst_n) flit_out && flit_count == 6'd1);
  c_count_58 :
  cover property (@(posedge clk) disable iff (!rst_n) flit_out && flit_count == 6'd58);
  c_count_59 :
  cover property (@(posedge clk) disable iff (!rst_n) flit_out && flit_count == 6'd59);
  c_closed_inside_packet :
  cover property (@(posedge clk) disable iff (!rst_n) place && short && stream_open);
  c_short_share_reduced_width :
  cover property (@(posedge clk) disable iff (!rst_n) place && short &&
      tx_width != `RGL_WIDTH_FULL);

  // CLIENT
  c_client_waits :
  cover property (@(posedge clk) disable iff (!rst_n) link_active && s_tx_valid && !s_tx_ready);
  c_rest_dropped_after_reset : cover property (@(posedge clk) disable iff (!rst_n) drop && s_tx_valid);

endmodule

bind rgl_tx_packer rgl_cover_tx_packer #(
    .LANES(LANES)
) u_cover_tx_packer (
    .clk        (clk),
    .rst_n      (rst_n),
    .link_active(link_active),
    .s_tx_valid (s_tx_valid),
    .s_tx_ready (s_tx_ready),
    .s_tx_seg_valid(s_tx_seg_valid),
    .s_tx_start (s_tx_start),
    .s_tx_class (s_tx_class),
    .s_tx_length(s_tx_length),
    .credit_pool(credit_pool),
    .place      (place),
    .short      (short),
    .stream_open(stream_open),
    .drop       (drop_reg),
    .tx_width   (tx_width),
    .share_valid(share_valid),
    .flit_done  (flit_done),
    .flit_count (flit_count)
);

`default_nettype wire
