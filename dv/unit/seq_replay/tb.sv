// Unit test of the replay unit and the receive sequencer, back to back over
// lossy channels.

`timescale 1ns / 1ps

`ifndef SEQ_LANES
`define SEQ_LANES 16
`endif

module tb;
  import seq_replay_pkg::*;
  `include "rgl_defs.vh"

  localparam int LANES = `SEQ_LANES;
  localparam int ROUND = 24;  // channel delay each way
  localparam int NAK_RETRY = 120;
  // the small build moves a flit through the receiver as four beats
  localparam int BEATS = (LANES >= 16) ? 1 : `RGL_BEATS;
  localparam int WORDS_W = (LANES >= 16) ? `RGL_PAY_BITS : `RGL_BEAT_BITS;
  // The small build's replay unit takes and gives 16-word beats.
  localparam bit SMALL = LANES < 16;
  localparam int PK_BITS = SMALL ? `RGL_BEAT_BITS : `RGL_PAY_BITS;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic rst_n;
  logic [8:0] hold_room;
  logic [7:0] replay_limit;
  logic [15:0] replay_timer;
  logic [`RGL_LINK_W-1:0] link_state;
  logic link_reset;
  logic phy_ready;

  // FRAMING, share index at T1, T2 and T3
  logic [3:0] share;
  logic [3:0] last_share;
  logic [`RGL_WIDTH_W-1:0] tx_width;  // width code of the share count
  logic [3:0] share_t2;
  logic [3:0] share_t3;
  int unsigned shares;

  // SENDER SIDE
  logic slot_new;
  logic row_free;
  logic [PK_BITS-1:0] pk_words;
  logic [`RGL_COUNT_W-1:0] pk_count;
  logic pk_valid;
  logic [`RGL_BEAT_W-1:0] pk_beat;
  logic pk_beat_done;
  logic pk_beat_early;
  logic [63:0] pk_crc;
  logic [47:0] pk_parity;
  logic a_lp_valid;
  logic a_good;
  logic [`RGL_LP_W-1:0] a_lp;
  logic out_valid;
  logic out_resend;
  logic out_payload;
  logic [`RGL_SEQ_W-1:0] out_seq;
  logic [PK_BITS-1:0] out_words;
  logic [`RGL_COUNT_W-1:0] out_count;
  logic [63:0] out_crc;
  logic [47:0] out_parity;
  logic [3:0] out_share;
  logic retrain_req;
  logic [5:0] a_events;

  // RECEIVER SIDE
  logic [WORDS_W-1:0] fe_words;
  logic [`RGL_BEAT_W-1:0] fe_beat;
  logic [`RGL_COUNT_W-1:0] fe_count;
  logic fe_valid;
  logic fe_lp_valid;
  logic fe_good;
  logic [`RGL_LP_W-1:0] fe_lp;
  logic upk_valid;
  logic [WORDS_W-1:0] upk_words;
  logic [`RGL_BEAT_W-1:0] upk_beat;
  logic [`RGL_COUNT_W-1:0] upk_count;
  logic upk_lead_valid;
  logic [`RGL_BEAT_W-1:0] upk_lead_beat;
  logic [`RGL_BEAT_BITS-1:0] upk_lead_words;
  // A lead beat comes with every fifth arrival, to see that it passes with shown arrivals only.
  logic fe_lead_valid;
  logic [`RGL_BEAT_W-1:0] fe_lead_beat;
  logic [`RGL_BEAT_BITS-1:0] fe_lead_words;
  logic upk_deliver;
  logic [`RGL_SEQ_W-1:0] b_ack;
  logic b_msg_valid;
  logic [`RGL_MSG_W-1:0] b_msg;
  logic b_msg_taken;
  logic [4:0] b_events;

  rgl_replay #(
      .LANES(LANES)
  ) u_replay (
      .clk            (clk),
      .rst_n          (rst_n),
      .link_state     (link_state),
      .link_reset     (link_reset),
      .phy_ready      (phy_ready),
      .replay_timer   (replay_timer),
      .replay_limit   (replay_limit),
      .tx_run         (1'b1),
      .tx_slot_start  (share == 4'd0),
      .tx_slot_end    (share == last_share),
      .tx_share       (share),
      .slot_new       (slot_new),
      .row_free       (row_free),
      .pk_flit_words  (pk_words),
      .pk_flit_count  (pk_count),
      .pk_share_valid (pk_valid),
      .pk_share       (share_t2),
      .pk_flit_done   (pk_valid && share_t2 == last_share),
      .pk_beat        (pk_beat),
      .pk_beat_done   (pk_beat_done),
      .pk_beat_early  (pk_beat_early),
      .pay_crc        (pk_crc),
      .pay_parity     (pk_parity),
      .rx_lp_valid    (a_lp_valid),
      .rx_good        (a_good),
      .rx_lp          (a_lp),
      .out_valid      (out_valid),
      .out_resend     (out_resend),
      .out_payload    (out_payload),
      .out_seq        (out_seq),
      .out_words      (out_words),
      .out_count      (out_count),
      .out_crc        (out_crc),
      .out_parity     (out_parity),
      .out_share      (out_share),
      .retrain_req    (retrain_req),
      .ev_sel_resend  (a_events[0]),
      .ev_gbn_resend  (a_events[1]),
      .ev_nak_received(a_events[2]),
      .ev_nak_ignored (a_events[3]),
      .ev_timer_expiry(a_events[4]),
      .ev_retrain     (a_events[5])
  );

  rgl_rx_sequencer #(
      .LANES(LANES)
  ) u_sequencer (
      .clk          (clk),
      .rst_n        (rst_n),
      .link_state   (link_state),
      .link_reset   (link_reset),
      .hold_room    (hold_room),
      .nak_retry    (16'(NAK_RETRY)),
      .held_repeat  (8'd8),
      .tx_width     (tx_width),
      .fe_flit_words(fe_words),
      .fe_flit_beat (fe_beat),
      .fe_flit_count(fe_count),
      .fe_flit_valid(fe_valid),
      .fe_lp_valid  (fe_lp_valid),
      .fe_good      (fe_good),
      .fe_lp        (fe_lp),
      .fe_lead_valid(fe_lead_valid),
      .fe_lead_beat (fe_lead_beat),
      .fe_lead_words(fe_lead_words),
      .upk_valid    (upk_valid),
      .upk_words    (upk_words),
      .upk_beat     (upk_beat),
      .upk_count    (upk_count),
      .upk_deliver  (upk_deliver),
      .upk_lead_valid(upk_lead_valid),
      .upk_lead_beat(upk_lead_beat),
      .upk_lead_words(upk_lead_words),
      .ack_seq      (b_ack),
      .msg_valid    (b_msg_valid),
      .msg          (b_msg),
      .msg_taken    (b_msg_taken),
      .ev_duplicate (b_events[0]),
      .ev_held      (b_events[1]),
      .ev_nak_sent  (b_events[2]),
      .ev_gbn_nak   (b_events[3]),
      .ev_rx_flit   (b_events[4])
  );

  channel_c fwd;
  channel_c rev;
  scoreboard_c board;
  longint unsigned now;
  int unsigned phase_len;
  bit traffic;
  int unsigned counts[11];

  // FRAMING
  // A slot takes one share per cycle, as at a reduced width: +shares=2 is
  // the large build at x8. The replay unit must hand each share index on
  // from T1 to T3 unchanged.

  always_ff @(posedge clk) begin
    if (!rst_n) share <= 4'd0;
    else share <= (share == last_share) ? 4'd0 : share + 4'd1;
    share_t2 <= share;
    share_t3 <= share_t2;
  end

  always @(posedge clk) begin
    if (rst_n && out_valid && out_share !== share_t3)
      $error("share %0d at T3 while share %0d was at T1 two cycles earlier", out_share, share_t3);
  end

  // PACKER MODEL, T1 to T2
  logic new_t2;
  int unsigned flit_id;

  always_ff @(posedge clk) begin
    new_t2 <= rst_n && slot_new && !link_reset;
  end

  function automatic words_t flit_words(int unsigned id);
    words_t words;
    for (int w = 0; w < `RGL_PAY_WORDS; w++) words[32*w+:32] = id * 32'h9e37_79b9 + w;
    return words;
  endfunction

  // On the small build a slot has 4, 8 or 16 shares, one, two or four per
  // beat, and the beat goes to the replay unit with the share that completes it.
  int unsigned beat_shares;
  words_t padded_t2;

  always_comb begin
    pk_valid = rst_n;
    pk_words = '0;
    pk_count = '0;
    pk_crc = '0;
    pk_parity = '0;
    pk_beat = '0;
    pk_beat_done = 1'b0;
    pk_beat_early = SMALL && beat_shares == 4;
    padded_t2 = '0;
    if (SMALL) begin
      pk_beat = `RGL_BEAT_W'(share_t2 / beat_shares);
      pk_beat_done = pk_valid && (share_t2 % beat_shares) == beat_shares - 1;
      if (new_t2 && traffic) begin
        padded_t2 = flit_words(flit_id);
        pk_words = PK_BITS'({64'd0, padded_t2} >> (`RGL_BEAT_BITS * pk_beat));
        if (share_t2 >= lp_share) pk_count = 6'(1 + flit_id % 59);
      end
    end else if (new_t2 && traffic && share_t2 == last_share) begin
      pk_words = PK_BITS'(flit_words(flit_id));
      pk_count = 6'(1 + flit_id % 59);
      pk_crc = {32'hc0de_0000, flit_id};
      pk_parity = {16'h0a0a, flit_id};
    end
  end

  logic [PK_BITS-1:0] t3_words;
  logic [`RGL_COUNT_W-1:0] t3_count;
  logic [63:0] t3_crc;
  logic t3_beat_done;
  logic [`RGL_BEAT_W-1:0] t3_beat;
  logic [`RGL_BEATS*`RGL_BEAT_BITS-1:0] t3_assembly;  // beats of the flit at T3, small build
  // The payload flag, number and count are valid in the link-payload share, share 14 of 16
  // at x1 on the small build and the last share otherwise.
  logic [3:0] lp_share;
  logic lp_payload;
  logic [`RGL_SEQ_W-1:0] lp_seq;
  logic [`RGL_COUNT_W-1:0] lp_count;

  // PIPELINES OF THE RECEIVER INPUT
  // On the small build beat b of a flit comes in R2+b, cut from the flit
  // with its link payload at byte 236, and the count is shown with each beat.
  flit_c r2_flit;
  flit_c r3_flit;
  flit_c r4_flit;
  flit_c r5_flit;
  words_t upk_words_r3;
  words_t upk_words_r4;
  logic [`RGL_COUNT_W-1:0] upk_count_r3;
  logic [`RGL_COUNT_W-1:0] upk_count_r4;

  function automatic logic [`RGL_FLIT_BITS-1:0] flit_image(flit_c f);
    logic [`RGL_FLIT_BITS-1:0] image = '0;
    image[`RGL_PAY_BITS-1:0] = f.words;
    image[8*`RGL_LP_BYTE+:`RGL_LP_W] = f.lp;
    return image;
  endfunction

  always_comb begin
    flit_c beat_flit;
    int beat;
    beat_flit = r2_flit;
    beat = 0;
    if (BEATS > 1 && beat_flit == null) begin
      if (r3_flit != null) begin
        beat_flit = r3_flit;
        beat = 1;
      end else if (r4_flit != null) begin
        beat_flit = r4_flit;
        beat = 2;
      end else if (r5_flit != null) begin
        beat_flit = r5_flit;
        beat = 3;
      end
    end
    fe_valid = beat_flit != null;
    fe_beat = `RGL_BEAT_W'(beat);
    fe_words = '0;
    if (fe_valid) fe_words = WORDS_W'(flit_image(beat_flit) >> (WORDS_W * beat));
    fe_count = fe_valid ? beat_flit.count : '0;
    fe_lead_valid = BEATS > 1 && r2_flit != null && r2_flit.count % 5 == 3;
    fe_lead_beat = `RGL_BEAT_W'(1 + fe_count % 3);
    fe_lead_words = fe_lead_valid ? `RGL_BEAT_BITS'(flit_image(r2_flit) >> (`RGL_BEAT_BITS *
        fe_lead_beat)) : '0;
    fe_lp_valid = r4_flit != null;
    fe_good = fe_lp_valid ? r4_flit.good : 1'b0;
    fe_lp = fe_lp_valid ? r4_flit.lp : '0;
  end

  // BEATS TO THE UNPACKER, small build
  // Each flit comes as beats 0 to 3 in consecutive cycles with one count, and
  // its deliver decision comes with beat 2 (R4 of beat 0).
  words_t group_words;
  logic [`RGL_COUNT_W-1:0] group_count;
  int group_beat = -1;  // last beat of the open flit, -1 when none is open
  bit group_deliver;
  int unsigned beat_errors;
  int unsigned leads;

  function automatic void beat_error(string text);
    beat_errors++;
    $error("%s", text);
  endfunction

  function automatic void take_beat();
    if (upk_valid) begin
      if (upk_beat == 0) begin
        if (group_beat >= 0) beat_error($sformatf("flit cut after beat %0d", group_beat));
        group_words = '0;
        group_count = upk_count;
        group_deliver = 1'b0;
      end else if (int'(upk_beat) != group_beat + 1) begin
        beat_error($sformatf("beat %0d after beat %0d", upk_beat, group_beat));
      end
      if (upk_count !== group_count)
        beat_error($sformatf("count %0d with beat %0d of a flit of %0d", upk_count, upk_beat,
                             group_count));
      for (int w = 0; w < `RGL_BEAT_WORDS; w++) begin
        int word = `RGL_BEAT_WORDS * int'(upk_beat) + w;
        if (word < `RGL_PAY_WORDS) group_words[32*word+:32] = upk_words[32*w+:32];
      end
      group_beat = int'(upk_beat);
    end else if (group_beat >= 0) begin
      beat_error($sformatf("no beat after beat %0d of a flit", group_beat));
      group_beat = -1;
    end
    if (upk_deliver) begin
      if (!upk_valid || group_beat != 2) beat_error("deliver decision not with beat 2 of a flit");
      group_deliver = 1'b1;
    end
    if (upk_valid && upk_beat == 3) begin
      if (group_deliver) board.delivered_flit(group_words, group_count);
      group_beat = -1;
    end
  endfunction

  // REVERSE PATH INTO THE SENDER, R4 TIMING
  // In the directed cases the sender hears only the link payloads that the
  // cases drive, and the receiver's own are dropped.
  flit_c rev_now;
  bit directed;
  logic directed_valid;
  logic [`RGL_LP_W-1:0] directed_lp;

  always_comb begin
    if (directed) begin
      a_lp_valid = directed_valid;
      a_good = directed_valid;
      a_lp = directed_valid ? directed_lp : '0;
    end else begin
      a_lp_valid = rev_now != null;
      a_good = a_lp_valid ? rev_now.good : 1'b0;
      a_lp = a_lp_valid ? rev_now.lp : '0;
    end
  end

  assign b_msg_taken = b_msg_valid;

  always @(posedge clk) begin
    flit_c f;
    flit_c back;
    if (!rst_n || link_reset) begin
      r2_flit <= null;
      r3_flit <= null;
      r4_flit <= null;
      r5_flit <= null;
      rev_now <= null;
      group_beat = -1;
    end else begin
      now++;

      // sender side: written flits and flits on the wire
      if (new_t2 && traffic && share_t2 == last_share && pk_count != 0) begin
        board.written_flit(flit_words(flit_id), pk_count);
        flit_id <= flit_id + 1;
      end
      // stage-3 copy of the packer's flit, as the protect unit keeps one
      t3_words <= pk_words;
      t3_count <= pk_count;
      t3_crc   <= pk_crc;
      t3_beat_done <= pk_beat_done;
      t3_beat <= pk_beat;
      // At x1 a resent beat comes from the rows one share before the share that
      // completes it.
      if (SMALL && out_valid && out_resend &&
          (beat_shares == 4 ? share_t3 % 4 == 2 : t3_beat_done)) begin
        t3_assembly[`RGL_BEAT_BITS*t3_beat+:`RGL_BEAT_BITS] = `RGL_BEAT_BITS'(out_words);
      end
      if (SMALL && out_valid && !out_resend && t3_beat_done) begin
        t3_assembly[`RGL_BEAT_BITS*t3_beat+:`RGL_BEAT_BITS] = `RGL_BEAT_BITS'(t3_words);
      end
      if (out_valid && share_t3 == lp_share) begin
        lp_payload = out_payload;
        lp_seq = out_seq;
        lp_count = out_resend ? out_count : t3_count;
      end
      if (out_valid && share_t3 == last_share) begin
        f = new();
        if (SMALL) f.words = !lp_payload ? '0 : words_t'(t3_assembly);
        else f.words = !out_payload ? '0 : out_resend ? words_t'(out_words) : words_t'(t3_words);
        f.count = !lp_payload ? `RGL_COUNT_NOP : lp_count;
        // the row keeps the payload terms with the words
        if (!SMALL && out_payload && out_resend && (out_crc != {32'hc0de_0000, out_parity[31:0]} ||
            out_words[31:0] != out_parity[31:0] * 32'h9e37_79b9 || out_parity[47:32] != 16'h0a0a)) begin
          $error("resent flit %0d lost its payload terms", out_seq);
        end
        f.lp = '0;
        f.lp[`RGL_LP_COUNT] = f.count;
        f.lp[`RGL_LP_SEQ] = lp_payload ? lp_seq : '0;
        fwd.push(f, now);
      end

      // receiver side: one flit a cycle at most
      f = fwd.pop(now);
      if (f != null && !f.good) begin
        // a bad flit carries garbage in its link payload
        f.lp = {$urandom, $urandom};
      end
      r2_flit <= f;
      r3_flit <= r2_flit;
      r4_flit <= r3_flit;
      r5_flit <= r4_flit;

      // receiver's own transmitter: one link payload a cycle
      back = new();
      back.words = '0;
      back.count = '0;
      back.lp = '0;
      back.lp[`RGL_LP_COUNT] = `RGL_COUNT_NOP;
      back.lp[`RGL_LP_ACK] = b_ack;
      if (b_msg_valid) back.lp[`RGL_LP_MSG] = b_msg;
      rev.push(back, now);
      rev_now <= rev.pop(now);

      // deliveries, two cycles after the unpacker input
      if (BEATS == 1) begin
        upk_words_r3 <= words_t'(upk_words);
        upk_count_r3 <= upk_count;
        upk_words_r4 <= upk_words_r3;
        upk_count_r4 <= upk_count_r3;
        if (upk_deliver) board.delivered_flit(upk_words_r4, upk_count_r4);
      end else begin
        take_beat();
      end
      if (upk_lead_valid) begin
        leads++;
        if (!(upk_valid && upk_beat == 0 && fe_lead_valid && upk_lead_beat == fe_lead_beat &&
              upk_lead_words == fe_lead_words))
          beat_error("lead beat not with the first beat of a shown arrival");
      end

      for (int e = 0; e < 6; e++) counts[e] += a_events[e];
      for (int e = 0; e < 5; e++) counts[6+e] += b_events[e];
    end
  end

  // HOLD BUFFER, small build
  // Cycles in which a release read and a hold write run together (in opposite banks), and
  // releases that waited a cycle for their phase.
  int unsigned meets_read;
  int unsigned meets_land;

  if (BEATS > 1) begin : g_clashes
    always @(posedge clk) begin
      if (rst_n && !link_reset) begin
        meets_read += u_sequencer.g_beat.u_hold.rd_now && u_sequencer.g_beat.u_hold.wr_now;
        meets_land += u_sequencer.active && u_sequencer.rel_held && u_sequencer.rd_ready &&
            !u_sequencer.rel_phase;
      end
    end
  end

  // GO-BACK-N NAKS
  // A go-back-N nak stays outstanding until its number is held or delivered,
  // and only an expiry of the nak retry timer allows another before that.
  // Expiries are NAK_RETRY cycles apart or more, so three go-back-N naks
  // that name one number never fall within NAK_RETRY cycles.
  longint unsigned gbn_at[$];
  int gbn_last_seq;
  int unsigned gbn_naks;

  always @(posedge clk) begin
    if (!rst_n || link_reset) begin
      gbn_last_seq = -1;
      gbn_at.delete();
    end else if (b_msg_valid && b_msg_taken && b_msg[`RGL_MSG_KIND] == `RGL_KIND_CTRL &&
                 b_msg[`RGL_MSG_SUB] == `RGL_SUB_NAK && b_msg[`RGL_NAK_GBN]) begin
      gbn_naks++;
      if (int'(b_msg[`RGL_NAK_SEQ]) != gbn_last_seq) gbn_at.delete();
      gbn_last_seq = int'(b_msg[`RGL_NAK_SEQ]);
      gbn_at.push_back(now);
      if (gbn_at.size() > 3) void'(gbn_at.pop_front());
      if (gbn_at.size() == 3 && now - gbn_at[0] < NAK_RETRY)
        $error("third go-back-N nak for %0d within %0d cycles", gbn_last_seq, now - gbn_at[0]);
    end
  end

  // RETRAIN: the PHY drops ready for a few cycles and the channel empties
  initial begin
    phy_ready = 1'b1;
    forever begin
      @(posedge clk);
      if (retrain_req) begin
        phy_ready <= 1'b0;
        fwd.flush();
        rev.flush();
        repeat (6) @(posedge clk);
        phy_ready <= 1'b1;
      end
    end
  end

  // TEST SEQUENCE
  int seed_loss;
  int failures = 0;

  // DIRECTED GO-BACK-N CASES
  // Each case writes five flits that the receiver takes while the sender hears
  // no acknowledgement, then drives naks and acknowledgements in chosen cycles.
  // A model of the interface specification's resend rules gives every resend
  // that must follow, with its kind and the first share cycle (T1) of its slot.
  // A nak or acknowledgement driven in a cycle counts for slots decided after
  // that cycle, so the model takes each T1 decision before the cycle's link payload.
  typedef struct {
    logic [`RGL_SEQ_W-1:0] seq;
    bit selective;
    longint unsigned t1;
  } resend_t;

  longint unsigned cycle_no;  // current cycle, counted from reset
  logic [`RGL_SEQ_W-1:0] new_next;  // number after the last new flit seen at T3
  logic [`RGL_SEQ_W-1:0] sender_ack;  // last acknowledgement the sender took
  bit model_on;
  resend_t seen[$];
  resend_t expected[$];
  int unsigned seen_ignored;
  int unsigned seen_expiries;

  // model state
  logic [`RGL_SEQ_W-1:0] model_base;
  logic [`RGL_SEQ_W-1:0] model_next;
  logic [`RGL_SEQ_W-1:0] model_position;
  bit model_gbn;
  logic [`RGL_SEQ_W-1:0] model_queue[$];
  int unsigned model_ignored;

  function automatic bit seq_before(logic [`RGL_SEQ_W-1:0] a, logic [`RGL_SEQ_W-1:0] b);
    logic [`RGL_SEQ_W-1:0] distance = a - b;
    return distance[`RGL_SEQ_W-1];
  endfunction

  function automatic bit model_stored(logic [`RGL_SEQ_W-1:0] number);
    return `RGL_SEQ_W'(number - model_base) < `RGL_SEQ_W'(model_next - model_base);
  endfunction

  // selective resend, then go-back-N, from the state before the cycle's link payload
  function automatic void model_decide();
    logic [`RGL_SEQ_W-1:0] head;
    if (model_queue.size() != 0) begin
      head = model_queue.pop_front();
      if (model_stored(head)) begin
        expected.push_back('{head, 1'b1, cycle_no});
        return;
      end
    end
    if (model_gbn) begin
      if (model_stored(model_position)) begin
        expected.push_back('{model_position, 1'b0, cycle_no});
        model_position = model_position + 1'b1;
      end else begin
        model_gbn = 1'b0;
      end
    end
  endfunction

  // the acknowledgement first, then the nak
  function automatic void model_link_payload(logic [`RGL_LP_W-1:0] lp);
    logic [`RGL_SEQ_W-1:0] ack = lp[`RGL_LP_ACK];
    logic [`RGL_MSG_W-1:0] msg = lp[`RGL_LP_MSG];
    logic [`RGL_SEQ_W-1:0] number = msg[`RGL_NAK_SEQ];
    if (`RGL_SEQ_W'(ack - model_base) <= `RGL_SEQ_W'(model_next - model_base)) begin
      model_base = ack;
      if (model_gbn && seq_before(model_position, model_base)) model_position = model_base;
    end
    if (msg[`RGL_MSG_KIND] == `RGL_KIND_CTRL && msg[`RGL_MSG_SUB] == `RGL_SUB_NAK) begin
      if (!model_stored(number)) begin
        model_ignored++;
      end else if (msg[`RGL_NAK_GBN]) begin
        if (!model_gbn || seq_before(number, model_position)) begin
          model_gbn = 1'b1;
          model_position = number;
        end
      end else if (model_queue.size() < 16) begin
        model_queue.push_back(number);
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) cycle_no <= 0;
    else cycle_no <= cycle_no + 1;
    if (!rst_n || link_reset) new_next <= '0;
    else if (out_valid && share_t3 == lp_share && out_payload && !out_resend) new_next <= out_seq + 1'b1;
    if (!rst_n || link_reset) sender_ack <= '0;
    else if (a_lp_valid && a_good && a_lp[`RGL_LP_COUNT] != `RGL_COUNT_INIT) sender_ack <= a_lp[`RGL_LP_ACK];
    if (model_on) begin
      if (out_valid && share_t3 == lp_share && out_payload && out_resend)
        seen.push_back('{out_seq, a_events[0], cycle_no - 2 - longint'(lp_share)});
      seen_ignored += a_events[3];
      seen_expiries += a_events[4];
      if (share == 4'd0) model_decide();
      if (directed_valid) model_link_payload(directed_lp);
    end
  end

  // DIRECTED DRIVE
  // to the next cycle, or the next T1 cycle, with no link payload in it
  task automatic advance(input bit t1);
    @(negedge clk);
    directed_valid = 1'b0;
    while (t1 && share != 4'd0) @(negedge clk);
  endtask

  // a link payload in the current cycle
  task automatic drive(input logic [`RGL_SEQ_W-1:0] ack, input bit nak, input bit gbn,
                       input logic [`RGL_SEQ_W-1:0] number);
    logic [`RGL_MSG_W-1:0] msg = '0;
    if (nak) begin
      msg[`RGL_MSG_KIND] = `RGL_KIND_CTRL;
      msg[`RGL_MSG_SUB] = `RGL_SUB_NAK;
      msg[`RGL_NAK_GBN] = gbn;
      msg[`RGL_NAK_SEQ] = number;
    end
    directed_lp = '0;
    directed_lp[`RGL_LP_COUNT] = `RGL_COUNT_NOP;
    directed_lp[`RGL_LP_ACK] = ack;
    directed_lp[`RGL_LP_MSG] = msg;
    directed_valid = 1'b1;
  endtask

  // until the sender holds no unacknowledged flit, then a few slots more so
  // that a go-back-N left running finds nothing and ends
  task automatic settle();
    int unsigned waited = 0;
    while (sender_ack != new_next) begin
      @(negedge clk);
      if (++waited == 4000) begin
        failures++;
        $error("directed cases: the sender still holds flits up to %0d, acknowledged to %0d", new_next,
               sender_ack);
        return;
      end
    end
    repeat (20 * shares) @(negedge clk);
  endtask

  // exactly count new flits, traffic switched in the first T2 share of a slot
  task automatic write_flits(input int unsigned count);
    int unsigned left = count;
    while (left != 0) begin
      @(negedge clk);
      if (share_t2 == 4'd0) begin
        traffic = new_t2;
        if (new_t2) left--;
      end
    end
    do @(negedge clk); while (share_t2 != 4'd0);
    traffic = 1'b0;
  endtask

  typedef enum {
    P5_COUNTED,
    P5_OWN_ACK,
    P5_NEXT_ACK,
    P2_NEXT_CYCLE,
    P2_AT_END,
    P7_COPY_ACK,
    P5_WRAP
  } gbn_case_t;

  int unsigned case_floors;

  // One case. n is the oldest of the five flits, t0 the T1 cycle of the nak
  // that starts the go-back-N, so the slot of t0 + k slots resends n + k - 1.
  task automatic gbn_case(input gbn_case_t which);
    logic [`RGL_SEQ_W-1:0] n;
    longint unsigned mark;
    bit floor;
    int unsigned waited = 0;

    write_flits(5);
    repeat (4 * shares + 4) @(negedge clk);
    while (b_ack != new_next) begin
      @(negedge clk);
      if (++waited == 1000) begin
        failures++;
        $error("directed %s: the receiver never acknowledged up to %0d", which.name(), new_next);
        return;
      end
    end
    n = sender_ack;
    if (`RGL_SEQ_W'(new_next - n) != 5) begin
      failures++;
      $error("directed %s: %0d flits unacknowledged instead of 5", which.name(), new_next - n);
      return;
    end
    model_base = n;
    model_next = new_next;
    model_gbn = 1'b0;
    model_queue.delete();
    model_ignored = 0;
    seen.delete();
    expected.delete();
    seen_ignored = 0;
    seen_expiries = 0;
    model_on = 1'b1;

    advance(1);
    if (which == P7_COPY_ACK) begin
      // selective nak of n + 1, resent and acknowledged in its own slot's T1,
      // then a go-back-N from n + 2
      drive(n, 1'b1, 1'b0, n + 1);
      advance(1);
      mark = cycle_no;
      drive(n + 2, 1'b0, 1'b0, '0);
      advance(0);
      drive(n + 2, 1'b1, 1'b1, n + 2);
    end else begin
      drive(n, 1'b1, 1'b1, n);
      repeat (3) advance(1);
      mark = cycle_no;
      case (which)
        P5_COUNTED: drive(n, 1'b1, 1'b1, n + 2);
        P5_OWN_ACK: drive(n + 3, 1'b1, 1'b1, n + 2);
        P5_NEXT_ACK: begin
          drive(n, 1'b1, 1'b1, n + 2);
          advance(0);
          drive(n + 3, 1'b0, 1'b0, '0);
        end
        P2_NEXT_CYCLE: begin
          advance(0);
          mark = cycle_no;
          drive(n, 1'b1, 1'b1, n + 2);
        end
        P2_AT_END: begin
          repeat (3) advance(1);
          mark = cycle_no;
          drive(n, 1'b1, 1'b1, n + 4);
        end
        P5_WRAP: begin
          // the step resends the all-ones number with a nak of a later flit,
          // then a nak names the step's flit in the next cycle
          drive(n, 1'b1, 1'b1, n + 4);
          advance(0);
          drive(n, 1'b1, 1'b1, n + 2);
        end
        default: ;
      endcase
    end
    repeat (12) advance(1);
    repeat (4) @(negedge clk);

    // outcome: every resend as the model has it, in order and in its slot
    if (seen.size() != expected.size()) begin
      failures++;
      $error("directed %s: %0d resends seen, %0d expected", which.name(), seen.size(),
             expected.size());
    end
    for (int i = 0; i < seen.size() && i < expected.size(); i++) begin
      if (seen[i].seq != expected[i].seq || seen[i].selective != expected[i].selective ||
          seen[i].t1 != expected[i].t1) begin
        failures++;
        $error("directed %s: resend %0d is %0d (selective %b) decided in cycle %0d, expected %0d (selective %b) in cycle %0d",
               which.name(), i, seen[i].seq, seen[i].selective, seen[i].t1, expected[i].seq,
               expected[i].selective, expected[i].t1);
      end
    end
    if (seen_ignored != model_ignored || seen_expiries != 0) begin
      failures++;
      $error("directed %s: %0d naks ignored (expected %0d), %0d timer expiries", which.name(),
             seen_ignored, model_ignored, seen_expiries);
    end

    // floor: the nak or acknowledgement met the slot that the case is about
    floor = 1'b0;
    foreach (seen[i]) begin
      case (which)
        P5_COUNTED, P5_NEXT_ACK: floor |= seen[i].t1 == mark && seen[i].seq == n + 2 && model_ignored == 0;
        P5_OWN_ACK: floor |= seen[i].t1 == mark && seen[i].seq == n + 2 && model_ignored == 1;
        P2_NEXT_CYCLE: floor |= seen[i].t1 == mark - 1 && seen[i].seq == n + 2;
        P2_AT_END: floor |= seen[i].t1 < mark && seen[i].seq == n + 4 && (i + 1 == seen.size() ||
            seen[i+1].t1 > mark);
        P7_COPY_ACK: floor |= seen[i].t1 == mark && seen[i].selective && seen[i].seq == n + 1;
        P5_WRAP: floor |= seen[i].t1 == mark && seen[i].seq == '1 && model_ignored == 0;
        default: ;
      endcase
    end
    if (floor) begin
      case_floors++;
    end else begin
      failures++;
      $error("directed %s did not reach its case", which.name());
    end
    $display("directed %s: flits %0d to %0d, %0d resends, %0d expected, floor %0s", which.name(), n,
             `RGL_SEQ_W'(n + 4), seen.size(), expected.size(), floor ? "met" : "missed");

    // acknowledge the five
    advance(1);
    drive(model_next, 1'b0, 1'b0, '0);
    advance(0);
    model_on = 1'b0;
    settle();
  endtask

  // The cases run after the drain. The timer is set long while nothing is
  // unacknowledged, so no expiry restarts a case's go-back-N.
  task automatic directed_cases();
    settle();
    replay_timer = 16'd4000;
    directed = 1'b1;
    case_floors = 0;
    for (int c = P5_COUNTED; c <= P7_COPY_ACK; c++) gbn_case(gbn_case_t'(c));

    // new flits with the receiver heard, until the next number is 1021
    directed = 1'b0;
    write_flits(`RGL_SEQ_W'(10'd1021 - new_next));
    settle();
    directed = 1'b1;
    gbn_case(P5_WRAP);

    directed = 1'b0;
    settle();
    replay_timer = 16'd160;
    if (case_floors != 7) begin
      failures++;
      $error("%0d of 7 directed cases reached", case_floors);
    end
  endtask


  initial begin
    fwd = new(ROUND);
    rev = new(ROUND);
    board = new();
    now = 0;
    flit_id = 1;
    traffic = 1'b0;
    if (!$value$plusargs("phase_len=%d", phase_len)) phase_len = 4000;
    if (!$value$plusargs("shares=%d", shares)) shares = 1;
    if (SMALL && shares < 4) shares = 4;
    last_share = 4'(shares - 1);
    lp_share = (SMALL && shares == 16) ? 4'd14 : last_share;
    beat_shares = shares / 4;
    tx_width = `RGL_WIDTH_W'($clog2(SMALL ? shares / 4 : shares));
    hold_room = 9'd8;
    replay_limit = 8'd4;
    replay_timer = 16'd160;
    directed = 1'b0;
    directed_valid = 1'b0;
    rst_n = 1'b0;
    link_reset = 1'b0;
    link_state = `RGL_LINK_ACTIVE;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n   = 1'b1;

    // clean traffic
    traffic = 1'b1;
    repeat (phase_len) @(posedge clk);

    // link down in mid-traffic: both ends drop their link state and every
    // flit in flight, and numbering starts again from zero
    @(negedge clk);
    link_reset = 1'b1;
    fwd.flush();
    rev.flush();
    board.restart();
    @(negedge clk);
    link_reset = 1'b0;
    repeat (phase_len / 2) @(posedge clk);

    // one flit lost with no hold room: the flits after it are dropped, and
    // one go-back-N nak stands for all of them until its number arrives
    hold_room = 9'd256;
    gbn_naks = 0;
    fwd.drop_next = 1;
    repeat (phase_len / 4) @(posedge clk);
    if (gbn_naks == 0) begin
      failures++;
      $error("no go-back-N nak after a lost flit with no hold room");
    end
    hold_room = 9'd8;
    repeat (phase_len / 4) @(posedge clk);

    // loss and corruption both ways
    fwd.loss_pct = 2;
    fwd.bad_pct  = 2;
    rev.loss_pct = 3;
    rev.bad_pct  = 1;
    repeat (phase_len) @(posedge clk);

    // heavy loss, small hold room, so go-back-N runs
    fwd.loss_pct = 10;
    fwd.bad_pct = 5;
    rev.loss_pct = 10;
    hold_room = 9'd250;
    replay_limit = 8'd2;
    repeat (phase_len) @(posedge clk);

    // blackout: nothing arrives, so the timer expires until the limit asks
    // for a retrain
    fwd.loss_pct = 100;
    rev.loss_pct = 0;
    rev.bad_pct  = 0;
    repeat (1000) @(posedge clk);

    // drain
    hold_room = 9'd8;
    fwd.loss_pct = 0;
    fwd.bad_pct = 0;
    rev.loss_pct = 0;
    rev.bad_pct = 0;
    traffic = 1'b0;
    repeat (20 * phase_len) begin
      @(posedge clk);
      if (board.outstanding() == 0) break;
    end

    // directed go-back-N cases, the receiver's messages unheard
    directed_cases();

    failures += board.errors + beat_errors;
    if (board.outstanding() != 0) begin
      failures++;
      $error("%0d flits never delivered", board.outstanding());
    end
    // a slot of the small build takes one cycle per share
    if (board.written < (SMALL ? phase_len / shares : phase_len * 2 / shares)) begin
      failures++;
      $error("only %0d flits written", board.written);
    end
    $display("written %0d delivered %0d, forward sent %0d lost %0d bad %0d, reverse lost %0d",
             board.written, board.delivered, fwd.sent, fwd.lost, fwd.bad, rev.lost);
    $display("selective %0d go-back-N %0d naks in %0d ignored %0d expiries %0d retrains %0d",
             counts[0], counts[1], counts[2], counts[3], counts[4], counts[5]);
    $display("duplicates %0d held %0d naks out %0d go-back-N naks %0d good flits %0d", counts[6],
             counts[7], counts[8], counts[9], counts[10]);
    if (counts[0] == 0 || counts[1] == 0 || counts[5] == 0 || counts[7] == 0 || counts[9] == 0) begin
      failures++;
      $error("a recovery path was not exercised");
    end
    if (BEATS > 1) begin
      $display("release reads beside hold writes %0d, releases waiting for their phase %0d, lead beats %0d",
               meets_read, meets_land, leads);
      if (leads == 0) begin
        failures++;
        $error("no lead beat passed to the unpacker");
      end
      if (meets_read == 0) begin
        failures++;
        $error("no release beside a hold write");
      end
    end
    if (failures == 0) begin
      $display("PASS");
      $display("seq_replay: 1 passed, 0 failed");
      $finish;
    end else begin
      $display("FAIL");
      $display("seq_replay: 0 passed, 1 failed");
      $fatal(1, "seq_replay unit test failed");
    end
  end

  // CYCLE WATCHDOG
  initial begin
    int limit;
    if (!$value$plusargs("phase_len=%d", limit)) limit = 4000;
    repeat (30 * limit + 10000) @(posedge clk);
    $display("FAIL");
    $display("seq_replay: 0 passed, 1 failed");
    $fatal(1, "cycle watchdog");
  end

endmodule
