// Link payload, CRC-64 and RS parity of every outgoing flit.

`include "rgl_defs.vh"

module rgl_tx_protect #(
    parameter LANES = 16
) (
    input wire clk,
    input wire rst_n,
    input wire [`RGL_LINK_W-1:0] link_state,

    // PACKER, T2
    input  wire [(LANES >= 16 ? `RGL_PAY_BITS : `RGL_BEAT_BITS)-1:0] pk_flit_words,
    input  wire [                                  `RGL_COUNT_W-1:0] pk_flit_count,
    input  wire                                                      pk_share_valid,
    input  wire [                                               3:0] pk_share,
    input  wire                                                      pk_flit_done,
    input  wire [                                   `RGL_BEAT_W-1:0] pk_beat,
    input  wire                                                      pk_beat_done,
    input  wire                                                      pk_beat_early,
    output wire [                                              63:0] pay_crc,
    output wire [                                              47:0] pay_parity,

    // REPLAY, T3
    input wire                                                      rp_valid,
    input wire                                                      rp_resend,
    input wire                                                      rp_payload,
    input wire [                                    `RGL_SEQ_W-1:0] rp_seq,
    input wire [(LANES >= 16 ? `RGL_PAY_BITS : `RGL_BEAT_BITS)-1:0] rp_words,
    input wire [                                  `RGL_COUNT_W-1:0] rp_count,
    input wire [                                              63:0] rp_crc,
    input wire [                                              47:0] rp_parity,
    input wire [                                               3:0] rp_share,

    // ACK AND MESSAGES, T3
    input  wire [`RGL_SEQ_W-1:0] ack_seq,
    input  wire                  sq_msg_valid,
    input  wire [`RGL_MSG_W-1:0] sq_msg,
    output wire                  sq_msg_taken,
    input  wire                  wc_msg_valid,
    input  wire [`RGL_MSG_W-1:0] wc_msg,
    output wire                  wc_msg_taken,
    input  wire                  fc_msg_valid,
    input  wire [`RGL_MSG_W-1:0] fc_msg,
    output wire                  fc_msg_taken,

    // FLIT OR BEAT, T3, AND PROTECTED BEAT, T4
    output wire [LANES*`RGL_LANE_BITS-1:0] flit,
    output wire                            flit_valid,
    output wire [                     3:0] share,
    output wire [LANES*`RGL_LANE_BITS-1:0] protected_beat,
    output wire                            ev_tx_flit,
    output wire                            ev_tx_nop
);

  localparam PAY_BYTES = `RGL_PAY_BITS / 8;
  localparam LP_BYTES = `RGL_LP_W / 8;
  localparam TAIL_BYTES = `RGL_FEC_BYTE - `RGL_LP_BYTE;  // link payload and CRC
  localparam END_BYTES = `RGL_FLIT_BYTES - `RGL_LP_BYTE;  // with parity
  localparam MIN_LANES = (LANES >> 3) > 0 ? LANES >> 3 : 1;
  localparam MIN_BEAT_BYTES = MIN_LANES * `RGL_LANE_BITS / 8;
  localparam MAX_SHARES = `RGL_FLIT_BYTES / MIN_BEAT_BYTES;
  localparam [31:0] SPLIT_SHARE = `RGL_LP_BYTE / MIN_BEAT_BYTES;
  localparam [31:0] LAST_SHARE = MAX_SHARES - 1;
  localparam [3:0] SPLIT_INDEX = SPLIT_SHARE[3:0];
  localparam [3:0] LAST_INDEX = LAST_SHARE[3:0];
  // The small build protects a flit beat by beat, and its shares carry no payload terms.
  localparam SMALL = (LANES >= 16) ? 0 : 1;
  localparam WORDS_BITS = SMALL ? `RGL_BEAT_BITS : `RGL_PAY_BITS;
  localparam BEAT_LP_BYTE = `RGL_LP_BYTE - (`RGL_BEATS - 1) * `RGL_BEAT_BITS / 8;
  localparam integer LAST_BEAT_I = `RGL_BEATS - 1;
  localparam [`RGL_BEAT_W-1:0] LAST_BEAT = LAST_BEAT_I[`RGL_BEAT_W-1:0];

  // Framing in T3 comes from the replay unit. The packer's share index is the same one a
  // cycle earlier, and only the bound checker compares the two.
  // verilator lint_off UNUSEDSIGNAL
  wire [3:0] unused_share = pk_share;
  // verilator lint_on UNUSEDSIGNAL

  // PAYLOAD TERMS, T2
  generate
    if (!SMALL) begin : g_pay_terms
      rgl_crc64_bytes #(
          .BYTES(PAY_BYTES)
      ) u_pay_crc (
          .crc_in (`RGL_CRC_INIT),
          .data   (pk_flit_words),
          .crc_out(pay_crc)
      );

      rgl_rs_parity #(
          .FIRST(0),
          .BYTES(PAY_BYTES)
      ) u_pay_parity (
          .data  (pk_flit_words),
          .parity(pay_parity)
      );
    end else begin : g_no_terms
      assign pay_crc = 64'd0;
      assign pay_parity = 48'd0;
    end
  endgenerate

  // STAGE-3 COPY
  reg [WORDS_BITS-1:0] words_reg;
  reg [`RGL_COUNT_W-1:0] count_reg;
  reg [63:0] crc_reg;
  reg [47:0] parity_reg;
  reg last_reg;

  always @(posedge clk) begin
    if (pk_share_valid) begin
      words_reg  <= pk_flit_words;
      count_reg  <= pk_flit_count;
      crc_reg    <= pay_crc;
      parity_reg <= pay_parity;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) last_reg <= 1'b0;
    else last_reg <= pk_share_valid & pk_flit_done;
  end

  // SOURCE SELECT, T3
  wire [WORDS_BITS-1:0] words = rp_resend ? rp_words : words_reg;
  wire [`RGL_COUNT_W-1:0] count = rp_resend ? rp_count : count_reg;
  wire [63:0] crc_term = rp_resend ? rp_crc : crc_reg;
  wire [47:0] parity_term = rp_resend ? rp_parity : parity_reg;

  // LINK PAYLOAD SHARE
  // At one lane a beat holds 16 bytes, so the link payload starts in share 14 and ends in
  // share 15. It is then built in share 14, and the end of the flit is held for share 15.
  // Share 14 and 15 exist only at one lane, and the large build never runs at one lane.
  wire split_share;
  wire split_last;

  generate
    if (SPLIT_SHARE < LAST_SHARE) begin : g_split
      assign split_share = rp_share == SPLIT_INDEX;
      assign split_last  = rp_share == LAST_INDEX;
    end else begin : g_whole
      assign split_share = 1'b0;
      assign split_last  = 1'b0;
    end
  endgenerate

  wire lp_share = rp_valid & (split_share | (last_reg & ~split_last));

  // MESSAGE PRIORITY
  // A link-init message from flow control goes ahead of every other message in any state.
  wire active = link_state == `RGL_LINK_ACTIVE;
  wire fc_init = fc_msg_valid & (fc_msg[`RGL_MSG_KIND] == `RGL_KIND_CTRL) &
      (fc_msg[`RGL_MSG_SUB] == `RGL_SUB_INIT);
  wire others = active & ~fc_init;
  wire sq_pick = others & sq_msg_valid;
  wire wc_pick = others & ~sq_msg_valid & wc_msg_valid;
  wire fc_pick = fc_msg_valid & ~(others & (sq_msg_valid | wc_msg_valid));

  reg [`RGL_MSG_W-1:0] msg;
  always @(*) begin
    if (sq_pick) msg = sq_msg;
    else if (wc_pick) msg = wc_msg;
    else if (fc_pick) msg = fc_msg;
    else msg = {`RGL_MSG_W{1'b0}};
  end

  assign sq_msg_taken = lp_share & sq_pick;
  assign wc_msg_taken = lp_share & wc_pick;
  assign fc_msg_taken = lp_share & fc_pick;

  // LINK PAYLOAD
  wire sequenced = active & rp_payload;
  wire [`RGL_LP_W-1:0] lp;

  assign lp[`RGL_LP_COUNT] = !active ? `RGL_COUNT_INIT : rp_payload ? count : `RGL_COUNT_NOP;
  assign lp[`RGL_LP_SEQ]   = sequenced ? rp_seq : {`RGL_SEQ_W{1'b0}};
  assign lp[`RGL_LP_ACK]   = active ? ack_seq : {`RGL_SEQ_W{1'b0}};
  assign lp[`RGL_LP_MSG]   = msg;

  generate
    if (!SMALL) begin : g_flit
      // CRC AND PARITY COMPLETION
      // Both codes are linear, so the payload terms are advanced by small constant trees over
      // the link payload and the CRC bytes. The tail parity is one constant matrix over the
      // CRC term and the link payload, not the CRC tree then the parity tree: the replayed
      // CRC term arrives late.
      localparam COMP_W = 64 + `RGL_LP_W;

      wire [63:0] crc;
      wire [63:0] crc_field;  // most significant byte first
      wire [47:0] tail_parity;

      rgl_crc64_bytes #(
          .BYTES(LP_BYTES)
      ) u_lp_crc (
          .crc_in (crc_term),
          .data   (lp),
          .crc_out(crc)
      );

      genvar b;
      for (b = 0; b < 8; b = b + 1) begin : g_crc_byte
        assign crc_field[8*b+7:8*b] = crc[63-8*b:56-8*b];
      end

      wire [8*TAIL_BYTES-1:0] tail = {crc_field, lp};

      // column j: the tail parity of input bit j alone, constant after elaboration
      wire [47:0] comp_col[0:COMP_W-1];
      wire [COMP_W-1:0] comp_row[0:47];
      wire [COMP_W-1:0] comp_in = {lp, crc_term};

      genvar j;
      genvar o;
      for (j = 0; j < COMP_W; j = j + 1) begin : g_col
        localparam [COMP_W-1:0] UNIT = {{(COMP_W - 1) {1'b0}}, 1'b1} << j;
        wire [63:0] unit_crc;
        wire [63:0] unit_field;

        rgl_crc64_bytes #(
            .BYTES(LP_BYTES)
        ) u_crc (
            .crc_in (UNIT[63:0]),
            .data   (UNIT[COMP_W-1:64]),
            .crc_out(unit_crc)
        );

        for (b = 0; b < 8; b = b + 1) begin : g_byte
          assign unit_field[8*b+7:8*b] = unit_crc[63-8*b:56-8*b];
        end

        rgl_rs_parity #(
            .FIRST(`RGL_LP_BYTE),
            .BYTES(TAIL_BYTES)
        ) u_parity (
            .data  ({unit_field, UNIT[COMP_W-1:64]}),
            .parity(comp_col[j])
        );

        for (o = 0; o < 48; o = o + 1) begin : g_bit
          assign comp_row[o][j] = comp_col[j][o];
        end
      end

      for (o = 0; o < 48; o = o + 1) begin : g_tail
        assign tail_parity[o] = ^(comp_in & comp_row[o]);
      end

      // FLIT END HOLD
      wire [8*END_BYTES-1:0] flit_end = {parity_term ^ tail_parity, tail};
      wire [8*END_BYTES-1:0] sent_end;

      if (SPLIT_SHARE < LAST_SHARE) begin : g_hold
        reg [8*END_BYTES-1:0] end_hold_reg;

        always @(posedge clk) begin
          if (rp_valid & split_share) end_hold_reg <= flit_end;
        end

        assign sent_end = split_last ? end_hold_reg : flit_end;
      end else begin : g_direct
        assign sent_end = flit_end;
      end

      // FLIT, T3
      assign flit = {sent_end, words};
      assign protected_beat = {LANES * `RGL_LANE_BITS{1'b0}};

      // the beat framing of the small build
      // verilator lint_off UNUSEDSIGNAL
      wire unused_beat = ^{pk_beat, pk_beat_done, pk_beat_early};
      // verilator lint_on UNUSEDSIGNAL
    end else begin : g_beat
      // BEAT INTO THE PROTECT UNIT
      // At x4 and x2 a beat is taken in T3 of the share that completes it, from the
      // stage-3 copy or the replay unit. At x1 it is taken in T2 of that share, from the
      // packer's register or from the replay unit, which read it a share earlier. Beat 3
      // takes the link payload, which is assembled in T3 of the link-payload share: the
      // last share at x4 and x2, and share 14 at x1, whose T3 is the T2 of share 15.
      reg  [   `RGL_BEAT_W-1:0] beat_reg;
      reg                       beat_done_reg;
      reg                       beat_early_reg;
      wire                      early_valid = pk_share_valid & pk_beat_done & pk_beat_early;
      wire                      late_valid = rp_valid & beat_done_reg & ~beat_early_reg;
      wire [`RGL_BEAT_BITS-1:0] early_words = rp_resend ? rp_words : pk_flit_words;
      wire [   `RGL_BEAT_W-1:0] beat_index = early_valid ? pk_beat : beat_reg;
      reg  [`RGL_BEAT_BITS-1:0] beat_in;

      always @(posedge clk) begin
        beat_reg <= pk_beat;
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          beat_done_reg  <= 1'b0;
          beat_early_reg <= 1'b0;
        end else begin
          beat_done_reg  <= pk_share_valid & pk_beat_done;
          beat_early_reg <= pk_beat_early;
        end
      end

      always @(*) begin
        beat_in = early_valid ? early_words : words;
        if (beat_index == LAST_BEAT) beat_in[8*BEAT_LP_BYTE+:`RGL_LP_W] = lp;
      end

      // CRC AND PARITY, BEAT BY BEAT
      rgl_tx_beat_protect #(
          .LANES(LANES)
      ) u_beat_protect (
          .clk         (clk),
          .rst_n       (rst_n),
          .s_beat_data (beat_in),
          .s_beat_valid(early_valid | late_valid),
          .s_beat_index(beat_index),
          .m_beat_data (protected_beat),
          // the striper carries each share's framing itself
          // verilator lint_off PINCONNECTEMPTY
          .m_beat_valid(),
          .m_beat_index()
          // verilator lint_on PINCONNECTEMPTY
      );

      // Every share of the small build leaves from the protected beat.
      assign flit = {LANES * `RGL_LANE_BITS{1'b0}};

      // Terms of the large build, which rows of the small build do not keep, and the
      // split share, which the link payload of the small build does not wait for.
      // verilator lint_off UNUSEDSIGNAL
      wire unused_terms = ^{crc_term, parity_term, split_last};
      // verilator lint_on UNUSEDSIGNAL
    end
  endgenerate

  assign flit_valid = rp_valid;
  assign share = rp_share;

  // EVENTS
  assign ev_tx_flit = lp_share & sequenced;
  assign ev_tx_nop = lp_share & active & ~rp_payload;

endmodule
