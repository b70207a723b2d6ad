// Link state, init handshake and credit flow control of Redgum-LL.

`include "rgl_defs.vh"

module rgl_flow_control #(
    parameter LANES = 16
) (
    input wire clk,
    input wire rst_n,

    input wire        phy_link_up,
    input wire        phy_ready,
    input wire [15:0] init_timeout,
    input wire [ 7:0] bad_limit,

    // CLIENT TRANSMIT, observed
    input wire                              s_tx_valid,
    input wire                              s_tx_ready,
    input wire [             (LANES/2)-1:0] s_tx_seg_valid,
    input wire [             (LANES/2)-1:0] s_tx_start,
    input wire [(LANES/2)*`RGL_CLASS_W-1:0] s_tx_class,
    input wire [  (LANES/2)*`RGL_LEN_W-1:0] s_tx_length,

    // RECEIVED LINK PAYLOAD, R4
    input wire                 rx_lp_valid,
    input wire                 rx_good,
    // sequence and ack fields are the replay unit's
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`RGL_LP_W-1:0] rx_lp,
    /* verilator lint_on UNUSEDSIGNAL */

    // CREDIT RETURNS
    input wire [ `RGL_POOLS*4-1:0] ret_hdr,
    input wire [`RGL_POOLS*12-1:0] ret_data,
    input wire                     np_done,

    output wire [2:0] credit_ready,
    output wire [2:0] credit_pool,

    // MESSAGES
    output wire                  msg_valid,
    output wire [`RGL_MSG_W-1:0] msg,
    input  wire                  msg_taken,

    // LINK STATE
    output wire [`RGL_LINK_W-1:0] link_state,
    output wire                   link_active,
    output wire                   link_reset,
    output wire                   retrain_req,
    output wire                   ev_bad_retrain,
    output wire                   ev_link_up,
    output wire                   ev_link_down,
    output wire                   ev_protocol
);

  localparam SEGMENTS = LANES / 2;
  localparam HALF = SEGMENTS / 2;
  localparam CW = `RGL_CREDIT_W;
  localparam LIMITS = 2 * `RGL_POOLS;  // {pool, data}
  localparam LARGE = (LANES >= 16);
  localparam [CW+2:0] FLAG_HDR = LARGE ? `RGL_L_FLAG_HDR : `RGL_S_FLAG_HDR;
  localparam [CW+2:0] FLAG_DATA = LARGE ? `RGL_L_FLAG_DATA : `RGL_S_FLAG_DATA;
  localparam [31:0] NP_POOL = {30'd0, `RGL_CLASS_NP};

  // pool sizes, index {pool, data}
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

  // down phases
  localparam PHASE_W = 2;
  localparam [PHASE_W-1:0] PHASE_REQUEST = 2'd0;  // retrain after reset
  localparam [PHASE_W-1:0] PHASE_FALL = 2'd1;  // wait for phy_ready low
  localparam [PHASE_W-1:0] PHASE_RISE = 2'd2;  // wait for phy_ready high

  // RECEIVED LINK PAYLOAD DECODE
  wire [`RGL_COUNT_W-1:0] rx_count = rx_lp[`RGL_LP_COUNT];
  wire [`RGL_MSG_W-1:0] rx_msg = rx_lp[`RGL_LP_MSG];
  wire rx_checked = rx_lp_valid & rx_good;
  wire rx_reserved_count = (rx_count > 6'd59) & (rx_count != `RGL_COUNT_INIT);
  wire rx_init_flit = rx_checked & (rx_count == `RGL_COUNT_INIT);
  wire rx_other_flit = rx_checked & ~rx_reserved_count & (rx_count != `RGL_COUNT_INIT);
  wire rx_init_msg = (rx_msg[`RGL_MSG_KIND] == `RGL_KIND_CTRL) &
      (rx_msg[`RGL_MSG_SUB] == `RGL_SUB_INIT);
  wire rx_init_heard = rx_init_flit & rx_init_msg;
  wire rx_credit_msg = rx_other_flit & (rx_msg[`RGL_MSG_KIND] == `RGL_KIND_CREDIT);
  wire rx_rsvd_msg = rx_other_flit & (rx_msg[`RGL_MSG_KIND] == `RGL_KIND_RSVD);

  // LINK STATE
  reg [`RGL_LINK_W-1:0] state_reg;
  reg [`RGL_LINK_W-1:0] state_next;
  reg [PHASE_W-1:0] phase_reg;
  reg [PHASE_W-1:0] phase_next;
  reg heard_reg;  // good init flit seen in init
  reg heard_next;
  reg epoch_reg;  // own epoch, new after every link down
  reg epoch_next;
  reg peer_epoch_reg;  // partner's epoch, with heard
  reg peer_epoch_next;
  reg answered_reg;  // good non-init flit seen in active
  reg answered_next;
  reg [15:0] timer_reg;
  reg [15:0] timer_next;
  reg retrain_reg;
  reg retrain_next;
  reg link_reset_reg;
  reg ev_up_reg;
  reg ev_protocol_reg;

  wire active = (state_reg == `RGL_LINK_ACTIVE);
  wire [16:0] timer_plus = {1'b0, timer_reg} + 17'd1;
  wire timeout_hit = (timer_plus >= {1'b0, init_timeout});

  // An answer echoes the epoch of this entry into init, so a stale answer from an
  // earlier session never brings the link up.
  wire rx_answer = rx_checked & ~rx_reserved_count & rx_init_msg & rx_msg[`RGL_INIT_HEARD] &
      (rx_msg[`RGL_INIT_ECHO] == epoch_reg);

  always @(*) begin
    state_next = state_reg;
    phase_next = phase_reg;
    heard_next = heard_reg;
    epoch_next = epoch_reg;
    peer_epoch_next = peer_epoch_reg;
    answered_next = answered_reg;
    timer_next = timer_reg;
    retrain_next = 1'b0;

    case (state_reg)
      `RGL_LINK_DOWN: begin
        case (phase_reg)
          PHASE_REQUEST: begin
            retrain_next = 1'b1;
            phase_next   = PHASE_FALL;
          end
          PHASE_FALL: begin
            if (!phy_ready) phase_next = PHASE_RISE;
          end
          default: begin
            if (phy_ready && phy_link_up) begin
              state_next = `RGL_LINK_INIT;
            end
          end
        endcase
      end

      `RGL_LINK_INIT: begin
        if (rx_init_heard) heard_next = 1'b1;
        if (rx_init_heard || rx_answer) peer_epoch_next = rx_msg[`RGL_INIT_EPOCH];
        if (!phy_link_up) begin
          state_next = `RGL_LINK_DOWN;
          phase_next = PHASE_RISE;
        end else if (rx_answer) begin
          state_next = `RGL_LINK_ACTIVE;
          answered_next = rx_other_flit;
          timer_next = 16'd0;
        end
      end

      default: begin
        // Init flits still in the channel are ignored until the partner's first non-init flit.
        timer_next = timer_plus[15:0];
        if (rx_other_flit) answered_next = 1'b1;
        if (!phy_link_up || (answered_reg && rx_init_flit) ||
            (!answered_reg && !rx_other_flit && timeout_hit)) begin
          state_next = `RGL_LINK_DOWN;
          phase_next = PHASE_RISE;
        end
      end
    endcase

    if (state_next != `RGL_LINK_INIT) heard_next = 1'b0;

    // A new epoch for every session, already in the init flits sent while down.
    if ((state_next == `RGL_LINK_DOWN) && (state_reg != `RGL_LINK_DOWN)) epoch_next = ~epoch_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= `RGL_LINK_DOWN;
      phase_reg <= PHASE_REQUEST;
      heard_reg <= 1'b0;
      epoch_reg <= 1'b0;
      peer_epoch_reg <= 1'b0;
      answered_reg <= 1'b0;
      timer_reg <= 16'd0;
      retrain_reg <= 1'b0;
      link_reset_reg <= 1'b0;
      ev_up_reg <= 1'b0;
      ev_protocol_reg <= 1'b0;
    end else begin
      state_reg <= state_next;
      phase_reg <= phase_next;
      heard_reg <= heard_next;
      epoch_reg <= epoch_next;
      peer_epoch_reg <= peer_epoch_next;
      answered_reg <= answered_next;
      timer_reg <= timer_next;
      retrain_reg <= retrain_next;
      link_reset_reg <= active & (state_next != `RGL_LINK_ACTIVE);
      ev_up_reg <= ~active & (state_next == `RGL_LINK_ACTIVE);
      ev_protocol_reg <= active & rx_rsvd_msg;
    end
  end

  // BAD FLIT RUN
  // A run of bad flits means the receiver has lost the flit framing, for example after
  // beats were lost while phy_link_up was low. Nothing else need start a retrain then,
  // so the run asks for one, and retraining restarts the framing at both ends.
  reg [7:0] bad_run_reg;
  reg bad_retrain_reg;
  wire [8:0] bad_run_plus = {1'b0, bad_run_reg} + 9'd1;
  wire bad_run_hit = rx_lp_valid & ~rx_good & (bad_limit != 8'd0) &
      (bad_run_plus >= {1'b0, bad_limit});

  always @(posedge clk) begin
    if (!rst_n) begin
      bad_run_reg <= 8'd0;
      bad_retrain_reg <= 1'b0;
    end else begin
      bad_retrain_reg <= bad_run_hit;
      if (bad_run_hit || !phy_ready || (rx_lp_valid && rx_good)) bad_run_reg <= 8'd0;
      else if (rx_lp_valid) bad_run_reg <= bad_run_plus[7:0];
    end
  end

  wire run = active;

  // RECEIVE LIMITS
  // Limits start at the pool sizes and advance as the client frees ring space. The message
  // register takes a limit with the returns of its own cycle added, so an update holds every
  // return made before the cycle in which tx protect forms its link payload.
  wire [LIMITS*CW-1:0] rx_limit_next_flat;

  // sum and carry out of two 12-bit words
  function [12:0] low_add;
    input [11:0] a;
    input [11:0] b;
    reg [11:0] gen;
    reg [11:0] prop;
    reg [11:0] gen_next;
    reg [11:0] prop_next;
    integer bit_index;
    integer span;
    begin
      gen  = a & b;
      prop = a ^ b;
      for (span = 1; span < 12; span = span * 2) begin
        gen_next  = gen;
        prop_next = prop;
        for (bit_index = span; bit_index < 12; bit_index = bit_index + 1) begin
          gen_next[bit_index]  = gen[bit_index] | (prop[bit_index] & gen[bit_index-span]);
          prop_next[bit_index] = prop[bit_index] & prop[bit_index-span];
        end
        gen  = gen_next;
        prop = prop_next;
      end
      low_add = {gen[11], a ^ b ^ {gen[10:0], 1'b0}};
    end
  endfunction

  genvar gi;
  generate
    for (gi = 0; gi < LIMITS; gi = gi + 1) begin : g_rx_limit
      localparam POOL = gi / 2;
      reg  [CW-1:0] limit_reg;
      wire [  11:0] step;
      if (gi % 2 == 1) begin : g_data
        assign step = ret_data[POOL*12+:12];
      end else if (POOL == NP_POOL) begin : g_np_hdr
        assign step = {11'd0, np_done};
      end else begin : g_hdr
        assign step = {8'd0, ret_hdr[POOL*4+:4]};
      end

      // The returns arrive late in the cycle from the m_rx output register, so the low bits
      // take a parallel prefix add, and the top bits only choose between their value and its
      // increment by the carry of the low sum.
      wire [     12:0] low_sum = low_add(limit_reg[11:0], run ? step : 12'd0);
      wire [CW-1-12:0] high = limit_reg[CW-1:12];
      wire [CW-1-12:0] high_plus = high + 1'b1;
      wire [   CW-1:0] limit_next = {low_sum[12] ? high_plus : high, low_sum[11:0]};
      always @(posedge clk) begin
        if (!rst_n || !run) begin
          limit_reg <= POOL_SIZES[gi*CW+:CW];
        end else begin
          limit_reg <= limit_next;
        end
      end
      assign rx_limit_next_flat[gi*CW+:CW] = limit_next;
    end
  endgenerate

  // Non-posted header returns come from np_done, so the unpacker's count for that pool is unused.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [3:0] unused_np_hdr = ret_hdr[`RGL_CLASS_NP*4+:4];
  /* verilator lint_on UNUSEDSIGNAL */

  // MESSAGES
  // Until the partner's first non-init flit arrives, every flit carries the link-init
  // message, which tx protect sends ahead of all others.
  reg msg_valid_reg;
  reg [`RGL_MSG_W-1:0] msg_reg;
  reg msg_credit_reg;
  reg [2:0] select_reg;  // {pool, data}

  wire send_init = (state_next != `RGL_LINK_ACTIVE) | ~answered_next;
  wire init_heard = (state_next == `RGL_LINK_ACTIVE) | heard_next;
  reg [`RGL_MSG_W-1:0] init_msg;

  always @(*) begin
    init_msg = {`RGL_MSG_W{1'b0}};
    init_msg[`RGL_MSG_KIND] = `RGL_KIND_CTRL;
    init_msg[`RGL_MSG_SUB] = `RGL_SUB_INIT;
    init_msg[`RGL_INIT_HEARD] = init_heard;
    init_msg[`RGL_INIT_EPOCH] = epoch_next;
    init_msg[`RGL_INIT_ECHO] = init_heard & peer_epoch_next;
  end

  wire [2:0] select_next = (run && msg_credit_reg && msg_taken) ? select_reg + 3'd1 : select_reg;
  wire [CW-1:0] select_limit = rx_limit_next_flat[select_next*CW+:CW];

  always @(posedge clk) begin
    if (!rst_n) begin
      msg_valid_reg <= 1'b0;
      msg_reg <= {`RGL_MSG_W{1'b0}};
      msg_credit_reg <= 1'b0;
      select_reg <= 3'd0;
    end else begin
      msg_valid_reg  <= 1'b1;
      msg_credit_reg <= ~send_init;
      if (send_init) begin
        select_reg <= 3'd0;
        msg_reg <= init_msg;
      end else begin
        select_reg <= run ? select_next : 3'd0;
        msg_reg <= {`RGL_KIND_CREDIT, 1'b0, (run ? select_next : 3'd0), select_limit};
      end
    end
  end

  // TRANSMIT CHARGE, STAGE 1
  // Every started packet is charged to the pool its class flag chose when the beat was accepted.
  reg [SEGMENTS-1:0] st1_start_reg;
  reg [SEGMENTS*2-1:0] st1_pool_reg;
  reg [SEGMENTS*`RGL_LEN_W-1:0] st1_length_reg;
  reg [2:0] credit_ready_reg;
  reg [2:0] credit_pool_reg;

  wire accept = s_tx_valid & s_tx_ready & run;

  reg [SEGMENTS*2-1:0] seg_pool;
  reg [SEGMENTS-1:0] seg_start;
  reg [`RGL_POOLS-1:0] beat_pools;  // pools charged by the beat at the port
  integer si;
  always @(*) begin
    beat_pools = {`RGL_POOLS{1'b0}};
    for (si = 0; si < SEGMENTS; si = si + 1) begin
      seg_start[si] = s_tx_seg_valid[si] & s_tx_start[si];
      case (s_tx_class[si*2+:2])
        `RGL_CLASS_P: seg_pool[si*2+:2] = credit_pool_reg[0] ? `RGL_POOL_SHARED : `RGL_CLASS_P;
        `RGL_CLASS_CPL: seg_pool[si*2+:2] = credit_pool_reg[2] ? `RGL_POOL_SHARED : `RGL_CLASS_CPL;
        default: seg_pool[si*2+:2] = `RGL_CLASS_NP;
      endcase
      if (seg_start[si]) beat_pools[seg_pool[si*2+:2]] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      st1_start_reg <= {SEGMENTS{1'b0}};
    end else begin
      st1_start_reg <= accept ? seg_start : {SEGMENTS{1'b0}};
    end
  end

  always @(posedge clk) begin
    st1_pool_reg   <= seg_pool;
    st1_length_reg <= s_tx_length;
  end

  // TRANSMIT CHARGE, STAGE 2
  // Each pool's charge is summed in two halves of the segments, added to the count a cycle later.
  reg [4*`RGL_POOLS-1:0] st2_hdr_lo_reg;
  reg [4*`RGL_POOLS-1:0] st2_hdr_hi_reg;
  reg [12*`RGL_POOLS-1:0] st2_data_lo_reg;
  reg [12*`RGL_POOLS-1:0] st2_data_hi_reg;
  reg [`RGL_POOLS-1:0] st1_pools_reg;
  reg [`RGL_POOLS-1:0] st2_pools_reg;

  reg [4*`RGL_POOLS-1:0] hdr_lo;
  reg [4*`RGL_POOLS-1:0] hdr_hi;
  reg [12*`RGL_POOLS-1:0] data_lo;
  reg [12*`RGL_POOLS-1:0] data_hi;
  integer pi;
  integer sj;
  always @(*) begin
    hdr_lo  = {4 * `RGL_POOLS{1'b0}};
    hdr_hi  = {4 * `RGL_POOLS{1'b0}};
    data_lo = {12 * `RGL_POOLS{1'b0}};
    data_hi = {12 * `RGL_POOLS{1'b0}};
    for (pi = 0; pi < `RGL_POOLS; pi = pi + 1) begin
      for (sj = 0; sj < SEGMENTS; sj = sj + 1) begin
        if (st1_start_reg[sj] && (st1_pool_reg[sj*2+:2] == pi[1:0])) begin
          if (sj < HALF) begin
            hdr_lo[pi*4+:4] = hdr_lo[pi*4+:4] + 4'd1;
            data_lo[pi*12+:12] = data_lo[pi*12+:12] + {4'd0, st1_length_reg[sj*8+:8]} + 12'd1;
          end else begin
            hdr_hi[pi*4+:4] = hdr_hi[pi*4+:4] + 4'd1;
            data_hi[pi*12+:12] = data_hi[pi*12+:12] + {4'd0, st1_length_reg[sj*8+:8]} + 12'd1;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || !run) begin
      st1_pools_reg <= {`RGL_POOLS{1'b0}};
      st2_pools_reg <= {`RGL_POOLS{1'b0}};
    end else begin
      st1_pools_reg <= accept ? beat_pools : {`RGL_POOLS{1'b0}};
      st2_pools_reg <= st1_pools_reg;
    end
  end

  always @(posedge clk) begin
    st2_hdr_lo_reg  <= hdr_lo;
    st2_hdr_hi_reg  <= hdr_hi;
    st2_data_lo_reg <= data_lo;
    st2_data_hi_reg <= data_hi;
  end

  // TRANSMIT COUNTERS AND LIMITS
  // A limit of 0 and a count of 0 while not active, so the flags stay low until updates arrive.
  wire [LIMITS*CW-1:0] tx_avail_flat;

  generate
    for (gi = 0; gi < LIMITS; gi = gi + 1) begin : g_tx_pool
      localparam POOL = gi / 2;
      reg  [CW-1:0] consumed_reg;
      reg  [CW-1:0] limit_reg;
      wire [CW-1:0] charge;
      if (gi % 2 == 1) begin : g_data
        assign charge = {{(CW - 12) {1'b0}}, st2_data_lo_reg[POOL*12+:12]} +
            {{(CW - 12) {1'b0}}, st2_data_hi_reg[POOL*12+:12]};
      end else begin : g_hdr
        assign charge = {{(CW - 4) {1'b0}}, st2_hdr_lo_reg[POOL*4+:4]} +
            {{(CW - 4) {1'b0}}, st2_hdr_hi_reg[POOL*4+:4]};
      end
      wire update = run & rx_credit_msg & (rx_msg[`RGL_CREDIT_SEL] == gi);
      always @(posedge clk) begin
        if (!rst_n || !run) begin
          consumed_reg <= {CW{1'b0}};
          limit_reg <= {CW{1'b0}};
        end else begin
          if (st2_pools_reg[POOL]) consumed_reg <= consumed_reg + charge;
          if (update) limit_reg <= rx_msg[`RGL_CREDIT_LIMIT];
        end
      end
      assign tx_avail_flat[gi*CW+:CW] = limit_reg - consumed_reg;
    end
  endgenerate

  // CREDIT FLAGS
  // Every beat not yet in the counts (two in the pipeline, one at the port) is reserved at
  // the worst-case charge, and the flag asks for one more beat on top of that.
  function pool_ok;
    input [CW-1:0] hdr_avail;
    input [CW-1:0] data_avail;
    input [1:0] in_flight;
    reg [CW+2:0] hdr_need;
    reg [CW+2:0] data_need;
    begin
      hdr_need = ({{(CW + 1) {1'b0}}, in_flight} + 1'b1) * FLAG_HDR;
      data_need = ({{(CW + 1) {1'b0}}, in_flight} + 1'b1) * FLAG_DATA;
      pool_ok = ~hdr_avail[CW-1] & ~data_avail[CW-1] & ({3'd0, hdr_avail} >= hdr_need) &
          ({3'd0, data_avail} >= data_need);
    end
  endfunction

  reg [`RGL_POOLS-1:0] pool_good;
  reg [1:0] pending;
  integer qi;
  always @(*) begin
    for (qi = 0; qi < `RGL_POOLS; qi = qi + 1) begin
      pending = {1'b0, st1_pools_reg[qi]} + {1'b0, st2_pools_reg[qi]} +
          {1'b0, accept & beat_pools[qi]};
      pool_good[qi] =
          pool_ok(tx_avail_flat[(2*qi)*CW+:CW], tx_avail_flat[(2*qi+1)*CW+:CW], pending);
    end
  end

  // A presented beat that waits keeps the pools of the flags that were set. Its flags need
  // no keeping, because a flag's pools never drop below its charge while the beat waits
  // (the credit proof of dv/formal). A clear flag may still rise, or a beat presented
  // too early would wait for good.
  wire hold_flags = s_tx_valid & ~s_tx_ready;
  wire [2:0] flag_good;
  wire [2:0] flag_shared;
  wire [2:0] flag_keep = {3{hold_flags}} & credit_ready_reg;

  assign flag_good[0]   = pool_good[`RGL_CLASS_P] | pool_good[`RGL_POOL_SHARED];
  assign flag_shared[0] = ~pool_good[`RGL_CLASS_P];
  assign flag_good[1]   = pool_good[`RGL_CLASS_NP];
  assign flag_shared[1] = 1'b0;
  assign flag_good[2]   = pool_good[`RGL_CLASS_CPL] | pool_good[`RGL_POOL_SHARED];
  assign flag_shared[2] = ~pool_good[`RGL_CLASS_CPL];

  // Flags drop in the cycle the link leaves active, not one later.
  always @(posedge clk) begin
    if (!rst_n || (state_next != `RGL_LINK_ACTIVE)) begin
      credit_ready_reg <= 3'b000;
      credit_pool_reg  <= 3'b000;
    end else begin
      credit_ready_reg <= flag_good;
      credit_pool_reg  <= (flag_keep & credit_pool_reg) | (~flag_keep & flag_shared);
    end
  end

  // OUTPUTS
  assign credit_ready = credit_ready_reg;
  assign credit_pool = credit_pool_reg;
  assign msg_valid = msg_valid_reg;
  assign msg = msg_reg;
  assign link_state = state_reg;
  assign link_active = active;
  assign link_reset = link_reset_reg;
  assign retrain_req = retrain_reg | bad_retrain_reg;
  assign ev_bad_retrain = bad_retrain_reg;
  assign ev_link_up = ev_up_reg;
  assign ev_link_down = link_reset_reg;
  assign ev_protocol = ev_protocol_reg;

endmodule
