// Replay rows, slot scheduler, side store and replay timer.

`include "rgl_defs.vh"

module rgl_replay #(
    parameter LANES = 16
) (
    input wire clk,
    input wire rst_n,

    input wire [`RGL_LINK_W-1:0] link_state,
    input wire                   link_reset,
    input wire                   phy_ready,
    input wire [           15:0] replay_timer,
    input wire [            7:0] replay_limit,

    // FRAMING, T1
    input  wire       tx_run,
    input  wire       tx_slot_start,
    input  wire       tx_slot_end,
    input  wire [3:0] tx_share,
    output wire       slot_new,
    output wire       row_free,

    // PACKER, T2
    input wire [(LANES >= 16 ? `RGL_PAY_BITS : `RGL_BEAT_BITS)-1:0] pk_flit_words,
    input wire [                                  `RGL_COUNT_W-1:0] pk_flit_count,
    input wire                                                      pk_share_valid,
    input wire [                                               3:0] pk_share,
    input wire                                                      pk_flit_done,
    input wire [                                   `RGL_BEAT_W-1:0] pk_beat,
    input wire                                                      pk_beat_done,
    input wire                                                      pk_beat_early,
    input wire [                                              63:0] pay_crc,
    input wire [                                              47:0] pay_parity,

    // RECEIVED LINK PAYLOAD, R4
    input wire                 rx_lp_valid,
    input wire                 rx_good,
    input wire [`RGL_LP_W-1:0] rx_lp,

    // SLOT OUT, T3
    output wire                                                      out_valid,
    output wire                                                      out_resend,
    output wire                                                      out_payload,
    output wire [                                    `RGL_SEQ_W-1:0] out_seq,
    output wire [(LANES >= 16 ? `RGL_PAY_BITS : `RGL_BEAT_BITS)-1:0] out_words,
    output wire [                                  `RGL_COUNT_W-1:0] out_count,
    output wire [                                              63:0] out_crc,
    output wire [                                              47:0] out_parity,
    output wire [                                               3:0] out_share,

    output wire retrain_req,
    output wire ev_sel_resend,
    output wire ev_gbn_resend,
    output wire ev_nak_received,
    output wire ev_nak_ignored,
    output wire ev_timer_expiry,
    output wire ev_retrain
);

  localparam ROWS = (LANES >= 16) ? 256 : 64;
  localparam ROW_W = (LANES >= 16) ? 8 : 6;
  localparam SEQ_W = `RGL_SEQ_W;
  localparam ENTRY_W = `RGL_PAY_BITS + `RGL_COUNT_W + 64 + 48;
  localparam SIDE = 2;
  localparam QUEUE = 16;
  localparam QUEUE_W = 4;
  // The small build keeps a flit as four beats, in four rows and in the side store.
  localparam SMALL = (LANES >= 16) ? 0 : 1;
  localparam BEATS = `RGL_BEATS;
  localparam BEAT_ROW_W = ROW_W + `RGL_BEAT_W;
  // the go-back-N search takes a number as its page (the bits above the row index) and row
  localparam PAGE_W = SEQ_W - ROW_W;
  localparam PAGES = 1 << PAGE_W;
  localparam HALF_W = SEQ_W - 1;

  localparam [1:0] KIND_NOP = 2'd0;
  localparam [1:0] KIND_NEW = 2'd1;
  localparam [1:0] KIND_SEL = 2'd2;
  localparam [1:0] KIND_GBN = 2'd3;

  wire active = link_state == `RGL_LINK_ACTIVE;

  `include "rgl_seq.vh"

  // Lowest row set, one-hot, by a prefix OR of the rows below each row
  function [ROWS-1:0] lowest_row;
    input [ROWS-1:0] rows;
    reg [ROWS-1:0] below;
    integer step;
    integer position;
    begin
      below = {rows[ROWS-2:0], 1'b0};
      for (step = 1; step < ROWS; step = step * 2) begin
        for (position = ROWS - 1; position >= step; position = position - 1) begin
          below[position] = below[position] | below[position-step];
        end
      end
      lowest_row = rows & ~below;
    end
  endfunction

  // STATE
  reg [ROWS-1:0] row_valid_reg;
  reg [SEQ_W-1:0] row_seq_reg[0:ROWS-1];
  reg [SEQ_W-1:0] next_reg;  // next new sequence number
  reg [SEQ_W-1:0] base_reg;  // oldest unacknowledged

  reg [SIDE-1:0] side_valid_reg;
  reg [SEQ_W-1:0] side_seq_reg[0:SIDE-1];

  reg [SEQ_W-1:0] queue_reg[0:QUEUE-1];
  reg [QUEUE_W-1:0] queue_head_reg;
  reg [QUEUE_W:0] queue_count_reg;

  reg gbn_on_reg;
  reg [SEQ_W-1:0] gbn_ptr_reg;  // the go-back-N resends the first stored flit from here
  reg gbn_past_reg;  // or after here, once the flit at the pointer is resent
  reg gbn_fix_reg;  // a go-back-N nak came with the last resend
  reg [SEQ_W-1:0] gbn_fix_seq_reg;  // and named this number
  reg [ROWS-1:0] gbn_ahead_reg;  // the row's number lies at or after the position
  reg [SIDE-1:0] gbn_side_ahead_reg;

  reg [15:0] timer_reg;
  reg [4:0] slot_age_reg;  // cycles since the last slot decision or ack progress
  reg timer_loaded_reg;  // the timer was loaded, cleared or counted last
  reg timer_cleared_reg;
  reg due_load_reg;  // timer_reg + 1 reaches REPLAY_TIMER after a load
  reg due_count_reg;  // and after a count
  reg due_clear_reg;  // and after a clear
  reg timer_off_reg;  // REPLAY_TIMER is 0
  reg [7:0] expiries_reg;
  reg phy_ready_reg;
  reg row_free_reg;

  // T2 and T3 slot registers
  reg t2_valid_reg;
  reg t2_first_reg;
  reg [3:0] t2_share_reg;
  reg [1:0] t2_kind_reg;
  reg [SEQ_W-1:0] t2_seq_reg;
  reg t2_side_reg;  // source is the side store
  reg t2_side_index_reg;
  reg t2_copy_reg;  // row read lands in the side store
  reg t2_copy_index_reg;

  reg t3_valid_reg;
  reg t3_first_reg;
  reg [3:0] t3_share_reg;
  reg [1:0] t3_kind_reg;
  reg [SEQ_W-1:0] t3_seq_reg;
  reg t3_side_reg;
  reg t3_side_index_reg;
  reg t3_copy_reg;
  reg t3_copy_index_reg;
  reg t3_payload_reg;
  reg t3_last_reg;  // T2 held the slot's last share

  reg [1:0] slot_kind_reg;  // kind of the running slot, for later shares
  reg slot_stale_reg;  // running slot framed before a link reset
  reg t2_stale_reg;
  reg t3_stale_reg;

  // RECEIVED LINK PAYLOAD
  wire lp_use = rx_lp_valid & rx_good & active & (rx_lp[`RGL_LP_COUNT] != `RGL_COUNT_INIT);
  wire [SEQ_W-1:0] lp_ack = rx_lp[`RGL_LP_ACK];
  wire [`RGL_MSG_W-1:0] lp_msg = rx_lp[`RGL_LP_MSG];
  wire msg_ctrl = lp_msg[`RGL_MSG_KIND] == `RGL_KIND_CTRL;
  wire msg_nak = lp_use & msg_ctrl & (lp_msg[`RGL_MSG_SUB] == `RGL_SUB_NAK);
  wire msg_gbn = msg_nak & lp_msg[`RGL_NAK_GBN];
  wire msg_sel = msg_nak & ~lp_msg[`RGL_NAK_GBN];
  wire msg_held = lp_use & (lp_msg[`RGL_MSG_KIND] == `RGL_KIND_HELD);
  wire [SEQ_W-1:0] nak_seq = lp_msg[`RGL_NAK_SEQ];
  wire [SEQ_W-1:0] held_missing = lp_msg[`RGL_HELD_MISSING];
  wire [SEQ_W-1:0] held_high = lp_msg[`RGL_HELD_HIGH];

  // span_reg is next_reg - base_reg, kept as a register of its own so that the ack test
  // takes one subtract instead of two.
  reg [SEQ_W-1:0] span_reg;
  wire [SEQ_W-1:0] span = span_reg;
  wire [SEQ_W-1:0] ack_dist = seq_minus(lp_ack, base_reg);
  // The decisions test the ack without its distance from base_reg, which the free masks of
  // every row load. The span stays below half the sequence space, so an ack within it is
  // one that next_reg is no more than the span ahead of, and two numbers within it are
  // ordered by the sign of their difference.
  wire [SEQ_W-1:0] ack_ahead = seq_minus(next_reg, lp_ack);
  wire ack_ok = lp_use & ~seq_less(span, ack_ahead);
  wire ack_progress = ack_ok & (lp_ack != base_reg);
  // A nak counts only for a stored flit, since a held range may have freed the
  // number inside the span. The flit's own ack is applied first, so a nak below it is
  // ignored too.
  wire nak_in_row = row_valid_reg[nak_seq[ROW_W-1:0]] &
      (row_seq_reg[nak_seq[ROW_W-1:0]] == nak_seq);
  wire nak_in_side = (side_valid_reg[0] & (side_seq_reg[0] == nak_seq)) |
      (side_valid_reg[1] & (side_seq_reg[1] == nak_seq));
  wire nak_inside = (nak_in_row | nak_in_side) & ~(ack_ok & seq_before(nak_seq, lp_ack));
  wire [SEQ_W-1:0] held_low_dist = seq_minus(held_missing, base_reg);
  wire [SEQ_W-1:0] held_high_dist = seq_minus(held_high, base_reg);
  wire held_ok = msg_held & seq_less(held_high_dist, span) & seq_less(held_low_dist, held_high_dist);
  // the oldest unacknowledged flit once the ack of the same flit has been applied
  wire held_at_base = ack_ok ? (held_missing == lp_ack) : (held_low_dist == {SEQ_W{1'b0}});

  // FREE MASKS
  // Every row compares its own number with the ack and the held range, so a
  // whole range is freed in one cycle without walking the rows.
  reg [ROWS-1:0] free_mask;
  reg [SIDE-1:0] side_free_mask;
  reg [SEQ_W-1:0] row_dist;
  reg [SEQ_W-1:0] side_dist;
  integer r;

  always @(*) begin
    free_mask = {ROWS{1'b0}};
    for (r = 0; r < ROWS; r = r + 1) begin
      row_dist = row_seq_reg[r] - base_reg;
      free_mask[r] = row_valid_reg[r] & ((ack_ok & (row_dist < ack_dist)) |
          (held_ok & (row_dist > held_low_dist) & (row_dist <= held_high_dist)));
    end
    side_free_mask = {SIDE{1'b0}};
    for (r = 0; r < SIDE; r = r + 1) begin
      side_dist = side_seq_reg[r] - base_reg;
      side_free_mask[r] = side_valid_reg[r] & ((ack_ok & (side_dist < ack_dist)) |
          (held_ok & (side_dist > held_low_dist) & (side_dist <= held_high_dist)));
    end
  end

  wire [QUEUE_W-1:0] queue_tail = queue_head_reg + queue_count_reg[QUEUE_W-1:0];
  reg [SEQ_W-1:0] head_seq_reg;  // queue_reg at the head, kept to shorten the slot decision
  wire [SEQ_W-1:0] queue_head_seq = head_seq_reg;
  wire queue_any = queue_count_reg != {(QUEUE_W + 1) {1'b0}};
  wire head_in_side0 = side_valid_reg[0] & (side_seq_reg[0] == queue_head_seq);
  wire head_in_side1 = side_valid_reg[1] & (side_seq_reg[1] == queue_head_seq);
  wire head_in_row = row_valid_reg[queue_head_seq[ROW_W-1:0]] &
      (row_seq_reg[queue_head_seq[ROW_W-1:0]] == queue_head_seq);
  wire head_stored = head_in_row | head_in_side0 | head_in_side1;
  // A copy is made only from the head's row, which then holds queue_head_seq, so the row's
  // free test is made on that number directly.
  wire [SEQ_W-1:0] head_dist = seq_minus(queue_head_seq, base_reg);
  wire head_free = (ack_ok & seq_before(queue_head_seq, lp_ack)) |
      (held_ok & seq_less(held_low_dist, head_dist) & ~seq_less(held_high_dist, head_dist));
  // GO-BACK-N SEARCH
  // The flit that the go-back-N resends is the first stored one from its position,
  // found from the registered rows, so flits freed or written up to the last cycle
  // count. A row or side entry is a candidate while its go-back-N flag is set, and the
  // decision needs only the OR of the candidates. The candidates lie within half the
  // sequence space after the pointer, so the first is the lowest number in the
  // pointer's half, or the lowest in the other half if its own has none.
  // A row holds the numbers of its index, so the rows are searched page by page in
  // parallel, and the pointer's top bit only orders the pages and the side entries.
  // A go-back-N nak that names the flit resent in the same cycle moves the position
  // back onto it. The compare is made here, a cycle later, on registers.
  wire gbn_past = gbn_past_reg & ~(gbn_fix_reg & (gbn_fix_seq_reg == gbn_ptr_reg));
  wire gbn_half = gbn_ptr_reg[SEQ_W-1];
  wire [ROWS-1:0] row_cand = row_valid_reg & gbn_ahead_reg;
  wire [SIDE-1:0] side_cand = side_valid_reg & gbn_side_ahead_reg;
  reg [PAGES-1:0] row_page[0:ROWS-1];  // one-hot
  integer n;

  always @(*) begin
    for (n = 0; n < ROWS; n = n + 1) begin
      row_page[n] = {{(PAGES - 1) {1'b0}}, 1'b1} << row_seq_reg[n][SEQ_W-1:ROW_W];
    end
  end

  // first row of each page, and its index
  wire [PAGES*ROWS-1:0] page_first;
  wire [PAGES*ROW_W-1:0] page_first_row;
  wire [PAGES-1:0] page_any;
  genvar page;
  genvar row;

  generate
    for (page = 0; page < PAGES; page = page + 1) begin : g_page
      wire [ROWS-1:0] page_rows;
      wire [ROWS-1:0] first;
      reg [ROW_W-1:0] first_index;
      integer index;

      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        assign page_rows[row] = row_cand[row] & row_page[row][page];
      end
      assign page_any[page] = |page_rows;
      assign first = lowest_row(page_rows);

      always @(*) begin
        first_index = {ROW_W{1'b0}};
        for (index = 0; index < ROWS; index = index + 1) begin
          first_index = first_index | ({ROW_W{first[index]}} & index[ROW_W-1:0]);
        end
      end

      assign page_first[page*ROWS+:ROWS] = first;
      assign page_first_row[page*ROW_W+:ROW_W] = first_index;
    end
  endgenerate

  // Lowest page with a candidate, the pages of the pointer's half first
  localparam [PAGES-1:0] UPPER_PAGES = {PAGES{1'b1}} << (PAGES / 2);
  reg [PAGES-1:0] page_below;
  reg [PAGES-1:0] page_earlier;
  reg [PAGES-1:0] page_lowest;
  reg [ROWS-1:0] row_first;
  reg [ROW_W-1:0] first_row;
  reg [PAGE_W-1:0] first_page;
  integer p;

  always @(*) begin
    row_first  = {ROWS{1'b0}};
    first_row  = {ROW_W{1'b0}};
    first_page = {PAGE_W{1'b0}};
    for (p = 0; p < PAGES; p = p + 1) begin
      page_below = ~({PAGES{1'b1}} << p);
      if (!gbn_half) page_earlier = page_below;
      else if (p >= PAGES / 2) page_earlier = page_below & UPPER_PAGES;
      else page_earlier = page_below | UPPER_PAGES;
      page_lowest[p] = page_any[p] & ~|(page_any & page_earlier);
      row_first = row_first | ({ROWS{page_lowest[p]}} & page_first[p*ROWS+:ROWS]);
      first_row = first_row | ({ROW_W{page_lowest[p]}} & page_first_row[p*ROW_W+:ROW_W]);
      first_page = first_page | ({PAGE_W{page_lowest[p]}} & p[PAGE_W-1:0]);
    end
  end

  // Each side entry is ordered against every row beside the row search, by the pages
  // it comes before and the rows of its own page at or after it. A side entry on the
  // number of the first row wins over it, as both name one flit. A side entry is
  // first if no page before its own has a candidate and the first row of its own
  // page is not below it, so its test takes the page results and no row.
  wire [SIDE-1:0] side_in_half;
  reg [SEQ_W-1:0] side_order[0:SIDE-1];
  reg [PAGES-1:0] side_pages_after;
  reg [PAGES-1:0] side_pages_before;
  reg [PAGES-1:0] side_page_own;
  reg [PAGES-1:0] page_first_below;
  reg side_sooner;
  reg [SIDE*ROWS-1:0] side_before_row;
  reg [SIDE-1:0] rows_before_side;
  reg [ROWS-1:0] row_win;
  reg [SIDE-1:0] side_win;
  integer e;

  assign side_in_half[0] = side_seq_reg[0][SEQ_W-1] == gbn_half;
  assign side_in_half[1] = side_seq_reg[1][SEQ_W-1] == gbn_half;

  always @(*) begin
    for (e = 0; e < SIDE; e = e + 1) begin
      side_order[e] = {~side_in_half[e], side_seq_reg[e][SEQ_W-2:0]};
      for (p = 0; p < PAGES; p = p + 1) begin
        side_page_own[p] = side_seq_reg[e][SEQ_W-1:ROW_W] == p[PAGE_W-1:0];
        if (side_seq_reg[e][SEQ_W-1] != p[PAGE_W-1]) begin
          side_pages_after[p]  = side_in_half[e];
          side_pages_before[p] = ~side_in_half[e];
        end else begin
          side_pages_after[p]  = side_seq_reg[e][SEQ_W-1:ROW_W] < p[PAGE_W-1:0];
          side_pages_before[p] = p[PAGE_W-1:0] < side_seq_reg[e][SEQ_W-1:ROW_W];
        end
        page_first_below[p] = page_first_row[p*ROW_W+:ROW_W] < side_seq_reg[e][ROW_W-1:0];
      end
      for (n = 0; n < ROWS; n = n + 1) begin
        side_sooner = |(row_page[n] & (side_pages_after |
            (side_page_own & {PAGES{side_seq_reg[e][ROW_W-1:0] <= n[ROW_W-1:0]}})));
        side_before_row[e*ROWS+n] = side_cand[e] & side_sooner;
      end
      rows_before_side[e] = |(page_any & (side_pages_before | (side_page_own & page_first_below)));
    end
    row_win = row_first & ~side_before_row[0+:ROWS] & ~side_before_row[ROWS+:ROWS];
    side_win[0] = side_cand[0] & ~rows_before_side[0] &
        ~(side_cand[1] & (side_order[1] < side_order[0]));
    side_win[1] = side_cand[1] & ~rows_before_side[1] &
        ~(side_cand[0] & (side_order[0] < side_order[1]));
  end

  wire gbn_stored = (|row_cand) | (|side_cand);
  wire gbn_in_side0 = side_win[0];
  wire gbn_in_side1 = side_win[1];
  wire [SEQ_W-1:0] row_found = {first_page, first_row};
  // Every slot decision loads the number into t2_seq_reg, so with no candidate it is
  // held at a fixed value, the top of the lower half.
  wire [SEQ_W-1:0] gbn_eff = gbn_in_side0 ? side_seq_reg[0] : gbn_in_side1 ? side_seq_reg[1] :
      (|row_cand) ? row_found : {1'b0, {HALF_W{1'b1}}};

  // T2 WRITE
  wire t2_write = t2_valid_reg & (t2_kind_reg == KIND_NEW) & pk_share_valid & pk_flit_done &
      (pk_flit_count != {`RGL_COUNT_W{1'b0}}) & active & ~link_reset & ~t2_stale_reg;
  // A new flit's number and payload flag go to T3 with its link-payload share. At x1 on
  // the small build that is share 14, one before the last, and the count is final there.
  wire t2_lp_share = SMALL ? (pk_share == 4'd14) | (pk_flit_done & (pk_share != 4'd15)) :
      pk_flit_done;
  wire t2_lp_write = t2_valid_reg & (t2_kind_reg == KIND_NEW) & pk_share_valid & t2_lp_share &
      (pk_flit_count != {`RGL_COUNT_W{1'b0}}) & active & ~link_reset & ~t2_stale_reg;
  // the window for both outcomes of the late row write, selected by it
  wire [SEQ_W-1:0] next_one = next_reg + 1'b1;
  wire window_stay = ~row_valid_reg[next_reg[ROW_W-1:0]] & ~seq_before(next_reg, base_reg);
  wire window_step = ~row_valid_reg[next_one[ROW_W-1:0]] & ~seq_before(next_one, base_reg);
  wire window_open = t2_write ? window_step : window_stay;

  // T1 DECISION
  wire decide = tx_run & tx_slot_start;
  wire pick_sel = active & queue_any & head_stored;
  wire pick_gbn = active & ~pick_sel & gbn_on_reg & gbn_stored;
  wire pick_new = active & ~pick_sel & ~pick_gbn & window_open;
  wire [1:0] kind_now = pick_sel ? KIND_SEL : pick_gbn ? KIND_GBN : pick_new ? KIND_NEW : KIND_NOP;
  wire [1:0] slot_kind = tx_slot_start ? kind_now : slot_kind_reg;
  wire slot_stale = link_reset | (~tx_slot_start & slot_stale_reg);
  wire side_free0 = ~side_valid_reg[0];
  wire side_free1 = ~side_valid_reg[1];
  wire sel_from_side = head_in_side0 | head_in_side1;
  wire sel_copy = pick_sel & ~sel_from_side & (side_free0 | side_free1);
  wire sel_copy_index = ~side_free0;

  assign slot_new = tx_run & (slot_kind == KIND_NEW) & active & ~slot_stale;
  assign row_free = row_free_reg;

  // GO-BACK-N STEP
  // A decision that finds nothing left to resend ends the go-back-N and gives
  // the slot to new data.
  wire gbn_step = decide & pick_gbn;
  wire gbn_done = decide & active & ~pick_sel & gbn_on_reg & ~gbn_stored;

  // REPLAY TIMER
  // A new flit written while none is unacknowledged starts the timer at its
  // slot's first share cycle, which is slot_age_reg cycles back, or at the last ack
  // progress if that came later.
  wire timer_run = active & (span != {SEQ_W{1'b0}});
  wire timer_load = t2_write & (span == {SEQ_W{1'b0}});
  // The compares are made a cycle ahead, one for each way the timer can change, and
  // each is registered apart so that no late select comes before a compare. The off
  // test is registered with them, so the expiry in a cycle uses REPLAY_TIMER of the
  // cycle before throughout and never gates a flag with a newer value than its own.
  wire due_clear = replay_timer[15:1] == 15'd0;
  wire timer_due = timer_loaded_reg ? due_load_reg : timer_cleared_reg ? due_clear_reg :
      due_count_reg;
  wire timer_expire = timer_run & ~ack_progress & timer_due & ~timer_off_reg;
  wire timer_clear = ~timer_run | ack_progress | timer_expire;
  wire [16:0] timer_two = {1'b0, timer_reg} + 17'd2;
  wire [16:0] age_one = {12'd0, slot_age_reg} + 17'd1;
  wire due_load = age_one >= {1'b0, replay_timer};
  wire due_count = timer_two >= {1'b0, replay_timer};
  wire limit_hit = timer_expire & ((expiries_reg + 1'b1) >= replay_limit) & (replay_limit != 8'd0);
  wire retrain_resume = phy_ready & ~phy_ready_reg & active & (span != {SEQ_W{1'b0}});
  wire gbn_start_nak = msg_gbn & nak_inside;
  wire gbn_start = timer_expire | retrain_resume | gbn_start_nak;
  // A nak moves a running go-back-N back only to a number older than its position:
  // the pointer (one past it with gbn_past), or an ack that passed it, and the
  // number after the flit resent in this cycle. A nak counts only for a stored flit,
  // and none is stored between the pointer and the flit found, so a nak older than
  // the number after that flit is older than the position or is that flit. The
  // second case is left to gbn_fix_reg.
  wire gbn_behind = seq_before(gbn_ptr_reg, base_reg);
  wire gbn_nak_older = ~gbn_behind &
      (seq_before(nak_seq, gbn_ptr_reg) | (gbn_past & (nak_seq == gbn_ptr_reg)));
  wire gbn_restart = ~gbn_on_reg | gbn_nak_older | timer_expire | retrain_resume;
  wire restart_now = gbn_start & gbn_restart;

  // The pointer moves to a resent flit and past it. On a restart, or while it
  // waits, an ack that passes it takes it along, which keeps every stored number
  // within half the sequence space after it. A nak is never below its flit's ack.
  wire start_at_nak = gbn_start_nak & ~timer_expire & ~retrain_resume;
  wire [SEQ_W-1:0] ptr_start = start_at_nak ? nak_seq : ack_progress ? lp_ack : base_reg;
  wire ptr_acked = ack_ok & seq_before(gbn_ptr_reg, lp_ack);
  wire [SEQ_W-1:0] ptr_hold = ptr_acked ? lp_ack : gbn_ptr_reg;
  wire ptr_to_resent = gbn_step & ~restart_now;
  wire [SEQ_W-1:0] ptr_next = ptr_to_resent ? gbn_eff : restart_now ? ptr_start : ptr_hold;
  wire past_next = ptr_to_resent | (~restart_now & ~ptr_acked & gbn_past);
  wire fix_next = ptr_to_resent & gbn_start_nak;

  // GO-BACK-N FLAGS
  // A restart sets the flags from its start on and wins over a step, and an ack that
  // passes a waiting pointer sets them all. A step clears the flag of its flit unless
  // a go-back-N nak names that flit. The flag of a row written or copied in the cycle
  // is that of its number after the cycle.
  // Each flag's value for a restart at the nak, for a step and for a hold is formed
  // from early terms, and the late restart and nak terms only select among them.
  // The select terms are formed for both outcomes of the ack test, which comes last.
  wire expire_any = timer_run & timer_due & ~timer_off_reg;
  wire expire_if_ack = expire_any & (lp_ack == base_reg);
  wire nak_stored = nak_in_row | nak_in_side;
  wire gbn_nak_if_ack = msg_gbn & nak_stored & ~seq_before(nak_seq, lp_ack);
  wire gbn_nak_if_none = msg_gbn & nak_stored;
  wire nak_restarts = ~gbn_on_reg | gbn_nak_older;
  wire restart_if_ack = expire_if_ack | retrain_resume | (gbn_nak_if_ack & nak_restarts);
  wire restart_if_none = expire_any | retrain_resume | (gbn_nak_if_none & nak_restarts);
  wire set_if_ack = ((expire_if_ack | retrain_resume) & restart_if_ack) |
      (~restart_if_ack & ~gbn_step & seq_before(gbn_ptr_reg, lp_ack));
  wire set_if_none = expire_any | retrain_resume;
  wire fix_if_ack = ~restart_if_ack & gbn_nak_if_ack;
  wire fix_if_none = ~restart_if_none & gbn_nak_if_none;
  wire flags_restart = ack_ok ? restart_if_ack : restart_if_none;
  wire flags_set = ack_ok ? set_if_ack : set_if_none;
  wire step_fix = ack_ok ? fix_if_ack : fix_if_none;
  // a row written in a step is always ahead, so only the other outcome is formed
  wire write_ahead = restart_now | ptr_acked |
      (~seq_before(next_reg, gbn_ptr_reg) & ~(gbn_past & (next_reg == gbn_ptr_reg)));
  wire [SIDE-1:0] step_side = {SIDE{gbn_step}} & {gbn_in_side1, gbn_in_side0};
  wire head_ahead = gbn_ahead_reg[queue_head_seq[ROW_W-1:0]];
  wire head_from_nak = ~seq_before(queue_head_seq, nak_seq);
  reg [ROWS-1:0] ahead_next;
  reg [SIDE-1:0] side_ahead_next;
  reg row_from_nak;
  reg row_hit;
  reg row_written;
  reg ahead_hold;
  reg ahead_step;
  reg ahead_kept;
  reg ahead_taken;
  integer f;

  // The step selects last, because it fans out to every row, and the search result
  // selects just before it.
  always @(*) begin
    for (f = 0; f < ROWS; f = f + 1) begin
      row_from_nak = ~seq_before(row_seq_reg[f], nak_seq);
      row_written = t2_write & (next_reg[ROW_W-1:0] == f[ROW_W-1:0]);
      ahead_hold = flags_set | (flags_restart ? row_from_nak : gbn_ahead_reg[f]);
      ahead_step = flags_set | (flags_restart & row_from_nak) |
          (step_fix & gbn_ahead_reg[f] & row_from_nak);
      ahead_kept = row_written ? write_ahead : ahead_hold;
      ahead_taken = row_written | (row_win[f] ? ahead_step : ahead_hold);
      ahead_next[f] = gbn_step ? ahead_taken : ahead_kept;
    end
    for (f = 0; f < SIDE; f = f + 1) begin
      row_from_nak = ~seq_before(side_seq_reg[f], nak_seq);
      row_hit = step_side[f];
      side_ahead_next[f] = flags_set |
          (flags_restart ? row_from_nak : gbn_side_ahead_reg[f] & ~row_hit) |
          (step_fix & gbn_side_ahead_reg[f] & row_hit & row_from_nak);
    end
    // a copy is decided only with a selective resend, never with a step
    if (decide && sel_copy) begin
      side_ahead_next[sel_copy_index] = flags_set | (flags_restart ? head_from_nak : head_ahead);
    end
  end

  // SELECTIVE QUEUE PUSH AND POP
  wire queue_full = queue_count_reg[QUEUE_W];
  // A held range names the oldest unacknowledged flit as missing. If that
  // flit is neither queued nor copied to the side store by a selective
  // resend, its nak was lost, and the held range queues the resend instead.
  wire held_in_side = (side_valid_reg[0] & (side_seq_reg[0] == held_missing)) |
      (side_valid_reg[1] & (side_seq_reg[1] == held_missing));
  reg held_queued;
  reg [QUEUE_W-1:0] queue_offset;
  integer q;

  always @(*) begin
    held_queued = 1'b0;
    for (q = 0; q < QUEUE; q = q + 1) begin
      queue_offset = q[QUEUE_W-1:0] - queue_head_reg;
      if (({1'b0, queue_offset} < queue_count_reg) && (queue_reg[q] == held_missing)) begin
        held_queued = 1'b1;
      end
    end
  end

  wire held_resend = held_ok & held_at_base & ~held_in_side & ~held_queued;
  wire queue_push = ((msg_sel & nak_inside) | held_resend) & ~queue_full;
  wire queue_pop = decide & active & queue_any;
  wire [SEQ_W-1:0] queue_in = msg_sel ? nak_seq : held_missing;
  // the push lands at the head when it finds the queue empty after the pop
  wire push_at_head = queue_push & (queue_count_reg[QUEUE_W-1:0] == {{(QUEUE_W - 1) {1'b0}}, queue_pop});
  wire [QUEUE_W-1:0] queue_head_one = queue_head_reg + 1'b1;
  wire [QUEUE_W:0] queue_count_more = queue_count_reg + 1'b1;
  wire [QUEUE_W:0] queue_count_less = queue_count_reg - 1'b1;

  // all four outcomes of the span, selected late by the ack and the row write
  wire [SEQ_W-1:0] ack_ahead_one = ack_ahead + 1'b1;
  wire [SEQ_W-1:0] span_one = span_reg + 1'b1;
  wire [SEQ_W-1:0] span_next = ack_ok ? (t2_write ? ack_ahead_one : ack_ahead) :
      (t2_write ? span_one : span_reg);

  // CONTROL STATE
  integer i;

  always @(posedge clk) begin
    if (!rst_n || link_reset) begin
      row_valid_reg <= {ROWS{1'b0}};
      next_reg <= {SEQ_W{1'b0}};
      base_reg <= {SEQ_W{1'b0}};
      span_reg <= {SEQ_W{1'b0}};
      side_valid_reg <= {SIDE{1'b0}};
      queue_head_reg <= {QUEUE_W{1'b0}};
      queue_count_reg <= {(QUEUE_W + 1) {1'b0}};
      gbn_on_reg <= 1'b0;
      gbn_ptr_reg <= {SEQ_W{1'b0}};
      gbn_past_reg <= 1'b0;
      gbn_fix_reg <= 1'b0;
      gbn_ahead_reg <= {ROWS{1'b0}};
      gbn_side_ahead_reg <= {SIDE{1'b0}};
      timer_reg <= 16'd0;
      slot_age_reg <= 5'd0;
      timer_loaded_reg <= 1'b0;
      timer_cleared_reg <= 1'b1;
      due_load_reg <= 1'b0;
      due_count_reg <= 1'b0;
      expiries_reg <= 8'd0;
      row_free_reg <= 1'b0;
    end else begin
      // rows: write of a new flit, side reservation, acks
      for (i = 0; i < ROWS; i = i + 1) begin
        if (free_mask[i]) row_valid_reg[i] <= 1'b0;
      end
      if (decide && sel_copy) row_valid_reg[queue_head_seq[ROW_W-1:0]] <= 1'b0;
      if (t2_write) row_valid_reg[next_reg[ROW_W-1:0]] <= 1'b1;

      if (t2_write) next_reg <= next_reg + 1'b1;
      if (ack_ok) base_reg <= lp_ack;
      span_reg <= span_next;

      // side store
      for (i = 0; i < SIDE; i = i + 1) begin
        if (side_free_mask[i]) side_valid_reg[i] <= 1'b0;
      end
      // an ack that covers the flit in the same cycle drops the reservation,
      // or the entry would keep an acknowledged flit until the number wraps
      if (decide && sel_copy && !head_free) begin
        side_valid_reg[sel_copy_index] <= 1'b1;
      end

      // selective queue
      if (queue_pop) queue_head_reg <= queue_head_reg + 1'b1;
      // both counts are formed ahead, so the late push only selects
      if (queue_push && !queue_pop) queue_count_reg <= queue_count_more;
      else if (queue_pop && !queue_push) queue_count_reg <= queue_count_less;

      // go-back-N
      if (gbn_start) gbn_on_reg <= 1'b1;
      else if (gbn_done) gbn_on_reg <= 1'b0;
      gbn_ptr_reg <= ptr_next;
      gbn_past_reg <= past_next;
      gbn_fix_reg <= fix_next;
      gbn_ahead_reg <= ahead_next;
      gbn_side_ahead_reg <= side_ahead_next;

      // timer and expiry count
      if (decide || ack_progress) slot_age_reg <= 5'd1;
      else if (slot_age_reg != 5'd31) slot_age_reg <= slot_age_reg + 1'b1;
      // The count stops at its top while the timer is off, so a later write of
      // REPLAY_TIMER finds it past the new value instead of wrapped below it.
      if (timer_load) timer_reg <= {11'd0, slot_age_reg};
      else if (timer_clear) timer_reg <= 16'd0;
      else if (timer_reg != 16'hffff) timer_reg <= timer_reg + 1'b1;
      timer_loaded_reg <= timer_load;
      timer_cleared_reg <= ~timer_load & timer_clear;
      due_load_reg <= due_load;
      due_count_reg <= due_count;
      if (ack_progress || limit_hit) expiries_reg <= 8'd0;
      else if (timer_expire) expiries_reg <= expiries_reg + 1'b1;

      row_free_reg <= active & window_open;
    end
  end

  // A link reset leaves the kind of the slots in flight alone, so a flit that
  // has started on phy_tx ends with the source of its earlier beats. They are
  // marked stale instead, and a stale slot writes no row and is not sequenced.
  always @(posedge clk) begin
    if (!rst_n) begin
      slot_kind_reg  <= KIND_NOP;
      slot_stale_reg <= 1'b0;
      t2_stale_reg   <= 1'b0;
      t3_stale_reg   <= 1'b0;
    end else begin
      if (decide) slot_kind_reg <= kind_now;
      if (decide || link_reset) slot_stale_reg <= link_reset;
      t2_stale_reg <= slot_stale;
      t3_stale_reg <= t2_stale_reg | link_reset;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) phy_ready_reg <= 1'b0;
    else phy_ready_reg <= phy_ready;
  end

  // REPLAY_TIMER TESTS
  always @(posedge clk) begin
    if (!rst_n) begin
      due_clear_reg <= 1'b0;
      timer_off_reg <= 1'b1;
    end else begin
      due_clear_reg <= due_clear;
      timer_off_reg <= replay_timer == 16'd0;
    end
  end

  // ROW NUMBERS, SIDE NUMBERS AND QUEUE ENTRIES
  always @(posedge clk) begin
    gbn_fix_seq_reg <= nak_seq;
    if (t2_write) row_seq_reg[next_reg[ROW_W-1:0]] <= next_reg;
    if (decide && sel_copy) side_seq_reg[sel_copy_index] <= queue_head_seq;
    if (queue_push) queue_reg[queue_tail] <= queue_in;
    if (push_at_head) head_seq_reg <= queue_in;
    else if (queue_pop) head_seq_reg <= queue_reg[queue_head_one];
  end

  // T2 REGISTERS
  // A link reset turns the slots in flight into init flits but keeps them, so
  // the PHY sees no gap.
  always @(posedge clk) begin
    if (!rst_n) begin
      t2_valid_reg <= 1'b0;
      t2_first_reg <= 1'b0;
      t2_kind_reg  <= KIND_NOP;
      t2_copy_reg  <= 1'b0;
      t2_side_reg  <= 1'b0;
    end else begin
      t2_valid_reg <= tx_run;
      t2_first_reg <= tx_run & tx_slot_start;
      t2_kind_reg  <= slot_kind;
      if (decide) begin
        t2_copy_reg <= sel_copy;
        t2_side_reg <= (pick_sel & sel_from_side) | (pick_gbn & (gbn_in_side0 | gbn_in_side1));
      end
      if (link_reset) t2_copy_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    t2_share_reg <= tx_share;
    if (decide) begin
      t2_seq_reg <= pick_sel ? queue_head_seq : gbn_eff;
      t2_side_index_reg <= pick_sel ? head_in_side1 : gbn_in_side1;
      t2_copy_index_reg <= sel_copy_index;
    end
  end

  // ROW ACCESS, T2
  // The large build writes or reads a whole flit in one share. The small
  // build writes beat b in T2 of the share that completes it and reads it
  // there too, except at x1, where the beat is protected in T2 and is read in
  // the share before. Each cycle then does at most one access at every width.
  wire t2_resend = t2_kind_reg == KIND_SEL || t2_kind_reg == KIND_GBN;
  wire t2_read_share = pk_beat_early ? (pk_share[1:0] == 2'd2) : pk_beat_done;
  wire t2_read;
  wire t2_beat_write;

  assign t2_read = t2_valid_reg & t2_resend & ~t2_side_reg & (SMALL ? t2_read_share : t2_first_reg);
  assign t2_beat_write = t2_valid_reg & (t2_kind_reg == KIND_NEW) & pk_share_valid & pk_beat_done &
      active & ~link_reset & ~t2_stale_reg;

  // T3 REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      t3_valid_reg <= 1'b0;
      t3_first_reg <= 1'b0;
      t3_kind_reg <= KIND_NOP;
      t3_copy_reg <= 1'b0;
      t3_side_reg <= 1'b0;
      t3_payload_reg <= 1'b0;
      t3_last_reg <= 1'b0;
    end else begin
      t3_valid_reg <= t2_valid_reg;
      t3_last_reg  <= pk_share_valid & pk_flit_done;
      t3_first_reg <= t2_first_reg;
      t3_kind_reg  <= t2_kind_reg;
      t3_copy_reg  <= ~link_reset & t2_read & t2_copy_reg;
      t3_side_reg  <= t2_side_reg;
      if (link_reset) t3_payload_reg <= 1'b0;
      else if (t2_valid_reg && t2_first_reg)
        t3_payload_reg <= (t2_resend & active & ~t2_stale_reg) | t2_lp_write;
      else if (t2_lp_write) t3_payload_reg <= 1'b1;
      else if (t2_kind_reg == KIND_NEW) t3_payload_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    t3_share_reg <= t2_share_reg;
    t3_side_index_reg <= t2_side_index_reg;
    t3_copy_index_reg <= t2_copy_index_reg;
    if (t2_lp_write) t3_seq_reg <= next_reg;
    else if (t2_valid_reg && t2_first_reg) t3_seq_reg <= t2_seq_reg;
  end

  // A stale resend still takes its words from the rows or the side store, but is not sequenced.
  wire t3_resend_source = t3_kind_reg == KIND_SEL || t3_kind_reg == KIND_GBN;
  wire t3_resend = t3_resend_source & ~t3_stale_reg;

  generate
    if (!SMALL) begin : g_flit_rows
      // REPLAY ROWS, one flit with its payload terms each
      reg [ENTRY_W-1:0] side_data_reg[0:SIDE-1];
      wire [ENTRY_W-1:0] row_wdata = {pay_parity, pay_crc, pk_flit_count, pk_flit_words};
      wire [ENTRY_W-1:0] row_rdata;
      wire [ROW_W-1:0] row_addr = t2_write ? next_reg[ROW_W-1:0] : t2_seq_reg[ROW_W-1:0];

      rgl_ram_1rw #(
          .WIDTH(ENTRY_W),
          .DEPTH(ROWS)
      ) u_rows (
          .clk  (clk),
          .ce   (t2_write | t2_read),
          .we   (t2_write),
          .addr (row_addr),
          .wdata(row_wdata),
          .rdata(row_rdata)
      );

      // SIDE STORE DATA
      // The copy lands even when an ack freed the entry meanwhile, because a
      // resend already decided from that entry reads it.
      always @(posedge clk) begin
        if (t3_valid_reg && t3_first_reg && t3_copy_reg) begin
          side_data_reg[t3_copy_index_reg] <= row_rdata;
        end
      end

      // RESEND DATA
      wire [ENTRY_W-1:0] resend_data = t3_side_reg ? side_data_reg[t3_side_index_reg] : row_rdata;

      assign out_words  = resend_data[`RGL_PAY_BITS-1:0];
      assign out_count  = resend_data[`RGL_PAY_BITS+:`RGL_COUNT_W];
      assign out_crc    = resend_data[`RGL_PAY_BITS+`RGL_COUNT_W+:64];
      assign out_parity = resend_data[`RGL_PAY_BITS+`RGL_COUNT_W+64+:48];

      // the beat framing of the small build
      // verilator lint_off UNUSEDSIGNAL
      wire unused_beat = ^{pk_beat, pk_beat_done, pk_beat_early, t2_beat_write};
      // verilator lint_on UNUSEDSIGNAL
    end else begin : g_beat_rows
      // REPLAY ROWS, four beats per flit at row 4 x (seq mod 64) + beat
      reg [`RGL_COUNT_W-1:0] count_file_reg[0:ROWS-1];
      wire [`RGL_BEAT_BITS-1:0] row_rdata;
      wire [BEAT_ROW_W-1:0] row_addr = {
        t2_beat_write ? next_reg[ROW_W-1:0] : t2_seq_reg[ROW_W-1:0], pk_beat
      };

      rgl_ram_1rw #(
          .WIDTH(`RGL_BEAT_BITS),
          .DEPTH(ROWS * BEATS)
      ) u_rows (
          .clk  (clk),
          .ce   (t2_beat_write | t2_read),
          .we   (t2_beat_write),
          .addr (row_addr),
          .wdata(pk_flit_words),
          .rdata(row_rdata)
      );

      always @(posedge clk) begin
        if (t2_write) count_file_reg[next_reg[ROW_W-1:0]] <= pk_flit_count;
      end

      // SIDE STORE, four beats and the count per entry
      // A selective resend copies each beat as it leaves the rows. A later
      // slot that reads the entry reaches beat b after it was copied.
      reg [`RGL_BEAT_BITS-1:0] side_beat_reg[0:SIDE*BEATS-1];
      reg [  `RGL_COUNT_W-1:0] side_count_reg[0:SIDE-1];
      reg [   `RGL_BEAT_W-1:0] t3_beat_reg;
      reg [  `RGL_COUNT_W-1:0] resend_count_reg;

      always @(posedge clk) begin
        t3_beat_reg <= pk_beat;
        if (decide && sel_copy) begin
          side_count_reg[sel_copy_index] <= count_file_reg[queue_head_seq[ROW_W-1:0]];
        end
        if (t3_copy_reg) side_beat_reg[{t3_copy_index_reg, t3_beat_reg}] <= row_rdata;
        if (t2_valid_reg && t2_first_reg) begin
          resend_count_reg <= t2_side_reg ? side_count_reg[t2_side_index_reg] :
              count_file_reg[t2_seq_reg[ROW_W-1:0]];
        end
      end

      // RESEND DATA
      assign out_words = t3_side_reg ? side_beat_reg[{t3_side_index_reg, t3_beat_reg}] : row_rdata;
      assign out_count = resend_count_reg;
      assign out_crc = 64'd0;
      assign out_parity = 48'd0;

      // Rows keep no CRC or parity terms, because the beat protect unit recomputes both.
      // verilator lint_off UNUSEDSIGNAL
      wire unused_terms = ^{pay_crc, pay_parity, t3_first_reg};
      // verilator lint_on UNUSEDSIGNAL
    end
  endgenerate

  // OUTPUTS
  wire t3_new_payload = t3_kind_reg == KIND_NEW & t3_payload_reg;

  assign out_valid = t3_valid_reg;
  assign out_resend = t3_valid_reg & t3_resend_source;
  assign out_payload = t3_valid_reg & (t3_resend | t3_new_payload);
  assign out_seq = t3_seq_reg;
  assign out_share = t3_share_reg;

  // EVENTS
  // A resend is counted in T3 of its link-payload share, where the transmitter
  // counts the flit, so a slot that a link exit turns into an init flit is not
  // counted. The link payload is built in share 14 at one lane on the small build.
  wire t3_lp_share = t3_valid_reg & (SMALL ?
      (t3_share_reg == 4'd14) | (t3_last_reg & (t3_share_reg != 4'd15)) : t3_last_reg);
  wire t3_resend_sent = t3_lp_share & active & t3_resend;

  reg ev_nak_reg;
  reg ev_ignored_reg;
  reg ev_retrain_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ev_nak_reg <= 1'b0;
      ev_ignored_reg <= 1'b0;
      ev_retrain_reg <= 1'b0;
    end else begin
      ev_nak_reg <= msg_nak;
      ev_ignored_reg <= msg_nak & ~nak_inside;
      ev_retrain_reg <= limit_hit;
    end
  end

  assign retrain_req = ev_retrain_reg;
  assign ev_sel_resend = t3_resend_sent & (t3_kind_reg == KIND_SEL);
  assign ev_gbn_resend = t3_resend_sent & (t3_kind_reg == KIND_GBN);
  assign ev_nak_received = ev_nak_reg;
  assign ev_nak_ignored = ev_ignored_reg;
  // the expiry is counted in its own cycle, so the counter reads it from the next
  assign ev_timer_expiry = timer_expire;
  assign ev_retrain = ev_retrain_reg;

  // The sequence number of a received flit belongs to the sequencer, and the
  // packer's share index and the slot end only repeat the framing kept here.
  // verilator lint_off UNUSEDSIGNAL
  wire [3:0] unused_share = pk_share;
  wire unused_slot_end = tx_slot_end;
  wire [`RGL_SEQ_W-1:0] unused_seq = rx_lp[`RGL_LP_SEQ];
  // verilator lint_on UNUSEDSIGNAL

endmodule
