// Formal harness of transmit credit flow control.

`include "rgl_defs.vh"

module rgl_credit_formal #(
    parameter LANES = 4
) (
    input wire clk,
    input wire rst_n,

    // CLIENT
    input wire                              s_tx_valid,
    input wire                              s_tx_ready,
    input wire [             (LANES/2)-1:0] s_tx_seg_valid,
    input wire [             (LANES/2)-1:0] s_tx_start,
    input wire [(LANES/2)*`RGL_CLASS_W-1:0] s_tx_class,
    input wire [  (LANES/2)*`RGL_LEN_W-1:0] s_tx_length,

    // PHY AND RECEIVE PATH
    input wire                     phy_link_up,
    input wire                     phy_ready,
    input wire [             15:0] init_timeout,
    input wire                     rx_lp_valid,
    input wire                     rx_good,
    input wire [    `RGL_LP_W-1:0] rx_lp,
    input wire [ `RGL_POOLS*4-1:0] ret_hdr,
    input wire [`RGL_POOLS*12-1:0] ret_data,
    input wire                     np_done,
    input wire                     msg_taken
);

  localparam SEGMENTS = LANES / 2;
  localparam CW = `RGL_CREDIT_W;
  localparam LIMITS = 2 * `RGL_POOLS;
  localparam LARGE = (LANES >= 16);
  localparam [CW-1:0] FLAG_HDR = LARGE ? `RGL_L_FLAG_HDR : `RGL_S_FLAG_HDR;
  localparam [CW-1:0] FLAG_DATA = LARGE ? `RGL_L_FLAG_DATA : `RGL_S_FLAG_DATA;
  localparam [CW-1:0] SIZE_0 = LARGE ? `RGL_L_HDR_P : `RGL_S_HDR_P;
  localparam [CW-1:0] SIZE_1 = LARGE ? `RGL_L_DATA_P : `RGL_S_DATA_P;
  localparam [CW-1:0] SIZE_2 = LARGE ? `RGL_L_HDR_NP : `RGL_S_HDR_NP;
  localparam [CW-1:0] SIZE_3 = LARGE ? `RGL_L_DATA_NP : `RGL_S_DATA_NP;
  localparam [CW-1:0] SIZE_4 = LARGE ? `RGL_L_HDR_CPL : `RGL_S_HDR_CPL;
  localparam [CW-1:0] SIZE_5 = LARGE ? `RGL_L_DATA_CPL : `RGL_S_DATA_CPL;
  localparam [CW-1:0] SIZE_6 = LARGE ? `RGL_L_HDR_SH : `RGL_S_HDR_SH;
  localparam [CW-1:0] SIZE_7 = LARGE ? `RGL_L_DATA_SH : `RGL_S_DATA_SH;
  localparam [LIMITS*CW-1:0] POOL_SIZES = {
    SIZE_7, SIZE_6, SIZE_5, SIZE_4, SIZE_3, SIZE_2, SIZE_1, SIZE_0
  };

  // UNITS
  wire [            2:0] credit_ready;
  wire [            2:0] credit_pool;
  wire                   link_active;
  wire                   link_reset;
  wire [`RGL_LINK_W-1:0] link_state;

  rgl_flow_control #(
      .LANES(LANES)
  ) u_flow_control (
      .clk           (clk),
      .rst_n         (rst_n),
      .phy_link_up   (phy_link_up),
      .phy_ready     (phy_ready),
      .init_timeout  (init_timeout),
      .bad_limit     (8'd0),
      .s_tx_valid    (s_tx_valid),
      .s_tx_ready    (s_tx_ready),
      .s_tx_seg_valid(s_tx_seg_valid),
      .s_tx_start    (s_tx_start),
      .s_tx_class    (s_tx_class),
      .s_tx_length   (s_tx_length),
      .rx_lp_valid   (rx_lp_valid),
      .rx_good       (rx_good),
      .rx_lp         (rx_lp),
      .ret_hdr       (ret_hdr),
      .ret_data      (ret_data),
      .np_done       (np_done),
      .credit_ready  (credit_ready),
      .credit_pool   (credit_pool),
      .msg_valid     (),
      .msg           (),
      .msg_taken     (msg_taken),
      .link_state    (link_state),
      .link_active   (link_active),
      .link_reset    (link_reset),
      .retrain_req   (),
      .ev_bad_retrain(),
      .ev_link_up    (),
      .ev_link_down  (),
      .ev_protocol   ()
  );

  // RESET AT THE START
  reg first_reg = 1'b1;
  always @(posedge clk) first_reg <= 1'b0;
  always @(*) if (first_reg) assume (!rst_n);

  // CLIENT FORMAT
  // Valid segments run from segment 0. A packet that starts before the beat's last
  // start ends inside the beat, so those bodies share the beat's words with at
  // least one word of the last packet.
  reg [31:0] early_words;
  integer si;
  always @(*) begin
    early_words = 32'd0;
    for (si = 0; si < SEGMENTS - 1; si = si + 1) begin
      if (s_tx_seg_valid[si] && s_tx_start[si] && (((s_tx_seg_valid & s_tx_start) >> (si + 1)) != 0))
        early_words = early_words + {24'd0, s_tx_length[si*8+:8]} + 32'd1;
    end
  end

  integer vi;
  always @(*) begin
    for (vi = 1; vi < SEGMENTS; vi = vi + 1) assume (!s_tx_seg_valid[vi] || s_tx_seg_valid[vi-1]);
    assume (early_words <= SEGMENTS * `RGL_SEG_WORDS - 1);
  end

  // BEATS SENT
  // A beat counts when taken while the link is active; each started packet is
  // charged one header and length+1 data words to the pool its class flag chose.
  wire sent = s_tx_valid & s_tx_ready & link_active;
  reg [CW-1:0] beat_charge[0:LIMITS-1];
  reg [2:0] starts_class;
  reg starts_reserved;
  integer bi;
  integer ci;
  always @(*) begin
    for (bi = 0; bi < LIMITS; bi = bi + 1) beat_charge[bi] = {CW{1'b0}};
    starts_class = 3'd0;
    starts_reserved = 1'b0;
    for (bi = 0; bi < SEGMENTS; bi = bi + 1) begin
      if (s_tx_seg_valid[bi] && s_tx_start[bi]) begin
        ci = s_tx_class[bi*2+:2];
        if (ci == 3) starts_reserved = 1'b1;
        else starts_class[ci] = 1'b1;
        if (ci == 0 || ci == 2) ci = credit_pool[ci] ? 3 : ci;
        else ci = 1;
        beat_charge[2*ci]   = beat_charge[2*ci] + 16'd1;
        beat_charge[2*ci+1] = beat_charge[2*ci+1] + {8'd0, s_tx_length[bi*8+:8]} + 16'd1;
      end
    end
  end

  // PACKER
  // A beat that starts a packet is taken only with its class flag set.
  always @(*) begin
    if (link_active && s_tx_valid && s_tx_ready)
      assume (!starts_reserved && (starts_class & ~credit_ready) == 3'b000);
  end

  // SHADOW COUNTS
  wire [`RGL_COUNT_W-1:0] rx_count = rx_lp[`RGL_LP_COUNT];
  wire [`RGL_MSG_W-1:0] rx_msg = rx_lp[`RGL_LP_MSG];
  wire rx_update = link_active & rx_lp_valid & rx_good & (rx_count <= 6'd59) &
      (rx_msg[`RGL_MSG_KIND] == `RGL_KIND_CREDIT);
  wire [2:0] rx_select = rx_msg[`RGL_CREDIT_SEL];
  wire [CW-1:0] rx_limit = rx_msg[`RGL_CREDIT_LIMIT];

  reg [CW-1:0] sent_reg[0:LIMITS-1];  // charges of sent beats
  reg [CW-1:0] sent_d1_reg[0:LIMITS-1];
  reg [CW-1:0] sent_d2_reg[0:LIMITS-1];  // as the unit's counters see them
  reg [CW-1:0] limit_reg[0:LIMITS-1];
  integer gi;
  always @(posedge clk) begin
    for (gi = 0; gi < LIMITS; gi = gi + 1) begin
      if (!rst_n || !link_active) begin
        sent_reg[gi] <= {CW{1'b0}};
        sent_d1_reg[gi] <= {CW{1'b0}};
        sent_d2_reg[gi] <= {CW{1'b0}};
        limit_reg[gi] <= {CW{1'b0}};
      end else begin
        if (sent) sent_reg[gi] <= sent_reg[gi] + beat_charge[gi];
        sent_d1_reg[gi] <= sent_reg[gi];
        sent_d2_reg[gi] <= sent_d1_reg[gi];
        if (rx_update && rx_select == gi) limit_reg[gi] <= rx_limit;
      end
    end
  end

  // PARTNER
  // The partner's limits only advance, and stay at most a pool size ahead of what
  // it has been sent.
  wire [CW-1:0] update_step = rx_limit - limit_reg[rx_select];
  wire [CW-1:0] update_lead = rx_limit - sent_reg[rx_select];
  wire [CW-1:0] update_size = POOL_SIZES[rx_select*CW+:CW];
  always @(*) begin
    if (rx_update) begin
      assume (!update_step[CW-1]);
      assume (update_lead <= update_size);
    end
  end

  // PROPERTIES
  // The sender never sends past a received limit, and the unit charges exactly
  // the beats taken, nothing lost or doubled. A set flag means its pools cover
  // one more beat.
  generate
    genvar pg;
    for (pg = 0; pg < LIMITS; pg = pg + 1) begin : g_pool
      wire [CW-1:0] avail = limit_reg[pg] - sent_reg[pg];
      always @(*) begin
        if (rst_n && link_active) begin
          a_within_limit : assert (!avail[CW-1]);
          a_charge_exact : assert (u_flow_control.g_tx_pool[pg].consumed_reg == sent_d2_reg[pg]);
        end
      end
    end

    // The unit's own counts and its two charge stages add up to the shadow, which
    // closes the induction.
    for (pg = 0; pg < LIMITS; pg = pg + 1) begin : g_stage
      localparam POOL = pg / 2;
      wire [CW-1:0] st1_charge = (pg % 2 == 1) ?
          {4'd0, u_flow_control.data_lo[POOL*12+:12]} + {4'd0, u_flow_control.data_hi[POOL*12+:12]} :
          {12'd0, u_flow_control.hdr_lo[POOL*4+:4]} + {12'd0, u_flow_control.hdr_hi[POOL*4+:4]};
      wire [CW-1:0] st1_part = u_flow_control.st1_pools_reg[POOL] ? st1_charge : {CW{1'b0}};
      wire [CW-1:0] st2_part = u_flow_control.st2_pools_reg[POOL] ?
          u_flow_control.g_tx_pool[pg].charge : {CW{1'b0}};
      wire [CW-1:0] consumed = u_flow_control.g_tx_pool[pg].consumed_reg;
      always @(*) begin
        if (!first_reg) begin
          a_limit_shadow : assert (u_flow_control.g_tx_pool[pg].limit_reg == limit_reg[pg]);
        end
        if (!first_reg && rst_n && link_active) begin
          a_d1_shadow : assert (sent_d1_reg[pg] == consumed + st2_part);
          a_sent_shadow : assert (sent_reg[pg] == consumed + st2_part + st1_part);
        end
      end
    end

    genvar sg;
    for (sg = 0; sg < `RGL_POOLS; sg = sg + 1) begin : g_st1
      reg hit;
      integer hs;
      always @(*) begin
        hit = 1'b0;
        for (hs = 0; hs < SEGMENTS; hs = hs + 1)
        if (u_flow_control.st1_start_reg[hs] && u_flow_control.st1_pool_reg[hs*2+:2] == sg)
          hit = 1'b1;
        if (!first_reg && rst_n && link_active) begin
          a_st1_pools : assert (u_flow_control.st1_pools_reg[sg] == hit);
        end
      end
    end

    genvar cg;
    for (cg = 0; cg < 3; cg = cg + 1) begin : g_class
      wire [1:0] pool = (cg != 1 && credit_pool[cg]) ? 2'd3 : cg;
      wire [CW-1:0] hdr_avail = limit_reg[2*pool] - sent_reg[2*pool];
      wire [CW-1:0] data_avail = limit_reg[2*pool+1] - sent_reg[2*pool+1];
      always @(*) begin
        if (rst_n && credit_ready[cg]) begin
          a_flag_covered :
          assert (!hdr_avail[CW-1] && !data_avail[CW-1] &&
                                   hdr_avail >= FLAG_HDR && data_avail >= FLAG_DATA);
        end
      end
    end
  endgenerate

  // WAITING BEATS
  // A flag that is set while a beat waits is one that its pools still cover, so the
  // flags need no keeping term (a_flags_held of the bound checker is the same rule at
  // the ports).
  always @(*) begin
    if (!first_reg && rst_n) begin
      a_kept_flag_good : assert ((u_flow_control.flag_keep & ~u_flow_control.flag_good) == 3'b000);
    end
  end

endmodule
