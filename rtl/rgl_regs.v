// APB4 register file, event counters and interrupt of Redgum-LL.

`include "rgl_defs.vh"

module rgl_regs #(
    parameter LANES = 16
) (
    input wire clk,
    input wire rst_n,

    // APB4 SLAVE
    input  wire                   s_apb_psel,
    input  wire                   s_apb_penable,
    input  wire                   s_apb_pwrite,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`RGL_APB_AW-1:0] s_apb_paddr,    // bits 1:0 ignored
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [           31:0] s_apb_pwdata,
    input  wire [            3:0] s_apb_pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [            2:0] s_apb_pprot,    // ignored, every access is allowed
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [           31:0] s_apb_prdata,
    output wire                   s_apb_pready,
    output wire                   s_apb_pslverr,
    output wire                   irq,

    // EVENTS AND STATUS
    input wire [`RGL_COUNTERS-1:0] events,
    input wire [  `RGL_LINK_W-1:0] link_state,
    input wire                     ev_link_up,
    input wire                     ev_link_down,
    input wire                     ev_bad_flit,
    input wire                     ev_replay,
    input wire                     ev_retrain,
    input wire                     ev_l0p_done,
    input wire                     ev_l0p_fail,
    input wire                     ev_protocol,
    input wire                     phy_ready,
    input wire [ `RGL_WIDTH_W-1:0] width,
    input wire [              2:0] l0p_state,
    input wire [              1:0] l0p_outcome,

    // CONFIGURATION
    output wire [            15:0] replay_timer,
    output wire [             7:0] replay_limit,
    output wire [            15:0] nak_retry,
    output wire [             8:0] hold_room,
    output wire [             7:0] held_repeat,
    output wire [             7:0] bad_limit,
    output wire [            15:0] l0p_ack_limit,
    output wire [            15:0] l0p_abandon_limit,
    output wire [            15:0] init_timeout,
    output wire                    l0p_req,
    output wire [`RGL_WIDTH_W-1:0] l0p_width,
    output wire                    l0p_prio,
    output wire                    retrain_req
);

  localparam SEGMENTS = LANES / 2;
  localparam ROWS = (LANES >= 16) ? 256 : 64;
  localparam [31:0] BUILD_VALUE = (ROWS << 16) | (SEGMENTS << 8) | LANES;
  localparam CNT_W = 32;

  // register select indices
  localparam SEL_ID = 0;
  localparam SEL_BUILD = 1;
  localparam SEL_CONTROL = 2;
  localparam SEL_STATUS = 3;
  localparam SEL_INT_STATUS = 4;
  localparam SEL_INT_ENABLE = 5;
  localparam SEL_REPLAY_TIMER = 6;
  localparam SEL_REPLAY_LIMIT = 7;
  localparam SEL_NAK_RETRY = 8;
  localparam SEL_HOLD_ROOM = 9;
  localparam SEL_L0P_ACK_LIMIT = 10;
  localparam SEL_L0P_ABANDON_LIMIT = 11;
  localparam SEL_INIT_TIMEOUT = 12;
  localparam SEL_HELD_REPEAT = 13;
  localparam SEL_L0P_REQUEST = 14;
  localparam SEL_L0P_STATUS = 15;
  localparam SEL_BAD_LIMIT = 16;
  localparam SELECTS = 17;

  // SETUP PHASE DECODE
  wire [`RGL_APB_AW-1:0] address = {s_apb_paddr[`RGL_APB_AW-1:2], 2'b00};

  /* verilator lint_off UNUSEDSIGNAL */
  wire [`RGL_APB_AW-1:0] cnt_offset = address - `RGL_REG_CNT_BASE;
  wire in_cnt_range = (address >= `RGL_REG_CNT_BASE) &&
      (address < `RGL_REG_CNT_BASE + 4 * `RGL_COUNTERS);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [4:0] cnt_index = cnt_offset[6:2];

  reg [SELECTS-1:0] select_next;
  reg [`RGL_COUNTERS-1:0] count_select_next;
  integer ci;
  always @(*) begin
    select_next = {SELECTS{1'b0}};
    case (address)
      `RGL_REG_ID: select_next[SEL_ID] = 1'b1;
      `RGL_REG_BUILD: select_next[SEL_BUILD] = 1'b1;
      `RGL_REG_CONTROL: select_next[SEL_CONTROL] = 1'b1;
      `RGL_REG_STATUS: select_next[SEL_STATUS] = 1'b1;
      `RGL_REG_INT_STATUS: select_next[SEL_INT_STATUS] = 1'b1;
      `RGL_REG_INT_ENABLE: select_next[SEL_INT_ENABLE] = 1'b1;
      `RGL_REG_REPLAY_TIMER: select_next[SEL_REPLAY_TIMER] = 1'b1;
      `RGL_REG_REPLAY_LIMIT: select_next[SEL_REPLAY_LIMIT] = 1'b1;
      `RGL_REG_NAK_RETRY: select_next[SEL_NAK_RETRY] = 1'b1;
      `RGL_REG_HOLD_ROOM: select_next[SEL_HOLD_ROOM] = 1'b1;
      `RGL_REG_L0P_ACK_LIMIT: select_next[SEL_L0P_ACK_LIMIT] = 1'b1;
      `RGL_REG_L0P_ABANDON_LIMIT: select_next[SEL_L0P_ABANDON_LIMIT] = 1'b1;
      `RGL_REG_INIT_TIMEOUT: select_next[SEL_INIT_TIMEOUT] = 1'b1;
      `RGL_REG_HELD_REPEAT: select_next[SEL_HELD_REPEAT] = 1'b1;
      `RGL_REG_L0P_REQUEST: select_next[SEL_L0P_REQUEST] = 1'b1;
      `RGL_REG_L0P_STATUS: select_next[SEL_L0P_STATUS] = 1'b1;
      `RGL_REG_BAD_LIMIT: select_next[SEL_BAD_LIMIT] = 1'b1;
      default: ;
    endcase
    for (ci = 0; ci < `RGL_COUNTERS; ci = ci + 1) begin
      count_select_next[ci] = in_cnt_range && ({27'd0, cnt_index} == ci);
    end
  end

  // APB4 holds the address from the setup phase through the access phase, so
  // the decode is registered in the setup phase and the access phase only
  // gates it. It is loaded in reset too and needs no reset value, because a
  // transfer set up in the last cycle of reset completes in the first cycle after it.
  reg [SELECTS-1:0] select_reg;
  reg [`RGL_COUNTERS-1:0] count_select_reg;
  reg mapped_reg;

  always @(posedge clk) begin
    if (s_apb_psel && !s_apb_penable) begin
      select_reg <= select_next;
      count_select_reg <= count_select_next;
      mapped_reg <= (|select_next) | in_cnt_range;
    end
  end

  // ACCESS PHASE
  // Reset takes priority in every register that a write loads, so rst_n is left out of the write.
  wire access = s_apb_psel & s_apb_penable;
  wire read_access = access & ~s_apb_pwrite;
  wire write_access = access & s_apb_pwrite;
  wire [SELECTS-1:0] write_hit = {SELECTS{write_access}} & select_reg;

  wire [31:0] strobe_mask = {
    {8{s_apb_pstrb[3]}}, {8{s_apb_pstrb[2]}}, {8{s_apb_pstrb[1]}}, {8{s_apb_pstrb[0]}}
  };

  // Only the control pulses and the clear bits are taken from the raw write data.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] wdata_masked = s_apb_pwdata & strobe_mask;
  /* verilator lint_on UNUSEDSIGNAL */

  // CONFIGURATION REGISTERS
  reg [15:0] replay_timer_reg;
  reg [7:0] replay_limit_reg;
  reg [15:0] nak_retry_reg;
  reg [8:0] hold_room_reg;
  reg [15:0] l0p_ack_limit_reg;
  reg [15:0] l0p_abandon_limit_reg;
  reg [15:0] init_timeout_reg;
  reg [7:0] held_repeat_reg;
  reg [7:0] bad_limit_reg;
  reg [`RGL_WIDTH_W-1:0] l0p_width_reg;
  reg l0p_prio_reg;
  reg l0p_req_reg;
  reg retrain_req_reg;
  reg [`RGL_INTS-1:0] int_enable_reg;

  // Bytes with a strobe low keep their value. Reserved bits of the merged word are dropped.
  reg [31:0] read_value;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] write_merged = (read_value & ~strobe_mask) | (s_apb_pwdata & strobe_mask);
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n) begin
      replay_timer_reg <= `RGL_DEF_REPLAY_TIMER;
      replay_limit_reg <= `RGL_DEF_REPLAY_LIMIT;
      nak_retry_reg <= `RGL_DEF_NAK_RETRY;
      hold_room_reg <= `RGL_DEF_HOLD_ROOM;
      l0p_ack_limit_reg <= `RGL_DEF_L0P_ACK_LIMIT;
      l0p_abandon_limit_reg <= `RGL_DEF_L0P_ABANDON_LIMIT;
      init_timeout_reg <= `RGL_DEF_INIT_TIMEOUT;
      held_repeat_reg <= `RGL_DEF_HELD_REPEAT;
      bad_limit_reg <= `RGL_DEF_BAD_LIMIT;
      l0p_width_reg <= `RGL_WIDTH_FULL;
      l0p_prio_reg <= 1'b0;
      int_enable_reg <= {`RGL_INTS{1'b0}};
      l0p_req_reg <= 1'b0;
      retrain_req_reg <= 1'b0;
    end else begin
      retrain_req_reg <= write_hit[SEL_CONTROL] & wdata_masked[0];
      l0p_req_reg <= write_hit[SEL_L0P_REQUEST] & wdata_masked[31];
      if (write_hit[SEL_INT_ENABLE]) int_enable_reg <= write_merged[`RGL_INTS-1:0];
      if (write_hit[SEL_REPLAY_TIMER]) replay_timer_reg <= write_merged[15:0];
      if (write_hit[SEL_REPLAY_LIMIT]) replay_limit_reg <= write_merged[7:0];
      if (write_hit[SEL_NAK_RETRY]) nak_retry_reg <= write_merged[15:0];
      if (write_hit[SEL_HOLD_ROOM]) hold_room_reg <= write_merged[8:0];
      if (write_hit[SEL_L0P_ACK_LIMIT]) l0p_ack_limit_reg <= write_merged[15:0];
      if (write_hit[SEL_L0P_ABANDON_LIMIT]) l0p_abandon_limit_reg <= write_merged[15:0];
      if (write_hit[SEL_INIT_TIMEOUT]) init_timeout_reg <= write_merged[15:0];
      if (write_hit[SEL_HELD_REPEAT]) held_repeat_reg <= write_merged[7:0];
      if (write_hit[SEL_BAD_LIMIT]) bad_limit_reg <= write_merged[7:0];
      if (write_hit[SEL_L0P_REQUEST]) begin
        l0p_width_reg <= write_merged[1:0];
        l0p_prio_reg  <= write_merged[2];
      end
    end
  end

  // INTERRUPTS
  // A status bit written 1 in the cycle its event fires stays set.
  wire [`RGL_INTS-1:0] int_events;
  assign int_events[`RGL_INT_LINK_UP] = ev_link_up;
  assign int_events[`RGL_INT_LINK_DOWN] = ev_link_down;
  assign int_events[`RGL_INT_BAD_FLIT] = ev_bad_flit;
  assign int_events[`RGL_INT_REPLAY] = ev_replay;
  assign int_events[`RGL_INT_RETRAIN] = ev_retrain;
  assign int_events[`RGL_INT_L0P_DONE] = ev_l0p_done;
  assign int_events[`RGL_INT_L0P_FAIL] = ev_l0p_fail;
  assign int_events[`RGL_INT_PROTOCOL] = ev_protocol;

  reg [`RGL_INTS-1:0] int_status_reg;
  reg irq_reg;

  wire [`RGL_INTS-1:0] int_clear = {`RGL_INTS{write_hit[SEL_INT_STATUS]}} & wdata_masked[`RGL_INTS-1:0];
  wire [`RGL_INTS-1:0] int_status_next = (int_status_reg & ~int_clear) | int_events;
  wire [`RGL_INTS-1:0] int_enable_next = write_hit[SEL_INT_ENABLE] ? write_merged[`RGL_INTS-1:0] : int_enable_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      int_status_reg <= {`RGL_INTS{1'b0}};
      irq_reg <= 1'b0;
    end else begin
      int_status_reg <= int_status_next;
      irq_reg <= |(int_status_next & int_enable_next);
    end
  end

  // EVENT COUNTERS
  // A write clears the counter whatever the strobes, and an event in the same cycle still counts.
  wire [`RGL_COUNTERS*CNT_W-1:0] count_flat;

  genvar gi;
  generate
    for (gi = 0; gi < `RGL_COUNTERS; gi = gi + 1) begin : g_count
      reg [CNT_W-1:0] value_reg;
      wire clear_hit = write_access & count_select_reg[gi];
      // The event only enables the increment, so neither it nor the clear enters the carry chain.
      wire [CNT_W-1:0] value_plus = value_reg + {{(CNT_W - 1) {1'b0}}, 1'b1};
      always @(posedge clk) begin
        if (!rst_n) begin
          value_reg <= {CNT_W{1'b0}};
        end else if (clear_hit) begin
          value_reg <= {{(CNT_W - 1) {1'b0}}, events[gi]};
        end else if (events[gi]) begin
          value_reg <= value_plus;
        end
      end
      assign count_flat[gi*CNT_W+:CNT_W] = value_reg;
    end
  endgenerate

  // READ DATA
  // The selects are one-hot or zero, so the words are merged by OR.
  wire [SELECTS*32-1:0] register_words;
  assign register_words[SEL_ID*32+:32] = `RGL_ID_VALUE;
  assign register_words[SEL_BUILD*32+:32] = BUILD_VALUE;
  assign register_words[SEL_CONTROL*32+:32] = 32'd0;
  assign register_words[SEL_STATUS*32+:32] = {24'd0, l0p_state, width, phy_ready, link_state};
  assign register_words[SEL_INT_STATUS*32+:32] = {{(32 - `RGL_INTS) {1'b0}}, int_status_reg};
  assign register_words[SEL_INT_ENABLE*32+:32] = {{(32 - `RGL_INTS) {1'b0}}, int_enable_reg};
  assign register_words[SEL_REPLAY_TIMER*32+:32] = {16'd0, replay_timer_reg};
  assign register_words[SEL_REPLAY_LIMIT*32+:32] = {24'd0, replay_limit_reg};
  assign register_words[SEL_NAK_RETRY*32+:32] = {16'd0, nak_retry_reg};
  assign register_words[SEL_HOLD_ROOM*32+:32] = {23'd0, hold_room_reg};
  assign register_words[SEL_L0P_ACK_LIMIT*32+:32] = {16'd0, l0p_ack_limit_reg};
  assign register_words[SEL_L0P_ABANDON_LIMIT*32+:32] = {16'd0, l0p_abandon_limit_reg};
  assign register_words[SEL_INIT_TIMEOUT*32+:32] = {16'd0, init_timeout_reg};
  assign register_words[SEL_HELD_REPEAT*32+:32] = {24'd0, held_repeat_reg};
  assign register_words[SEL_L0P_REQUEST*32+:32] = {29'd0, l0p_prio_reg, l0p_width_reg};
  assign register_words[SEL_L0P_STATUS*32+:32] = {25'd0, width, l0p_outcome, l0p_state};
  assign register_words[SEL_BAD_LIMIT*32+:32] = {24'd0, bad_limit_reg};

  integer ri;
  always @(*) begin
    read_value = 32'd0;
    for (ri = 0; ri < SELECTS; ri = ri + 1) begin
      read_value = read_value | ({32{select_reg[ri]}} & register_words[ri*32+:32]);
    end
    for (ri = 0; ri < `RGL_COUNTERS; ri = ri + 1) begin
      read_value = read_value | ({CNT_W{count_select_reg[ri]}} & count_flat[ri*CNT_W+:CNT_W]);
    end
  end

  // OUTPUTS
  // PREADY follows rst_n, so there are no wait states and nothing is accepted in reset.
  assign s_apb_pready = rst_n;
  assign s_apb_prdata = read_access ? read_value : 32'd0;
  assign s_apb_pslverr = access & rst_n & ~mapped_reg;
  assign irq = irq_reg;

  assign replay_timer = replay_timer_reg;
  assign replay_limit = replay_limit_reg;
  assign nak_retry = nak_retry_reg;
  assign hold_room = hold_room_reg;
  assign held_repeat = held_repeat_reg;
  assign bad_limit = bad_limit_reg;
  assign l0p_ack_limit = l0p_ack_limit_reg;
  assign l0p_abandon_limit = l0p_abandon_limit_reg;
  assign init_timeout = init_timeout_reg;
  assign l0p_req = l0p_req_reg;
  assign l0p_width = l0p_width_reg;
  assign l0p_prio = l0p_prio_reg;
  assign retrain_req = retrain_req_reg;

endmodule
