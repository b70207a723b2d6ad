// Receive slot scan: slot position of every formatter entry and which entries fit.

module rgl_rx_slot_scan #(
    parameter SEGMENTS = 8,
    parameter NSRC     = 72
) (
    input  wire [         NSRC-1:0] scan_add,     // takes a slot
    input  wire [         NSRC-1:0] scan_round,   // rounds up to a segment after the slot
    input  wire [         NSRC-1:0] ent_present,
    input  wire [         NSRC-1:0] ent_live,     // present and not skipped
    input  wire [         NSRC-1:0] ent_prefix,
    input  wire [         NSRC-1:0] ent_body,
    output reg  [       NSRC*8-1:0] ent_wrd,      // word within the segment, before the entry
    output reg  [NSRC*SEGMENTS-1:0] ent_seg,      // segments passed, before the entry
    output reg  [       NSRC*8-1:0] aft_wrd,      // after the entry
    output reg  [NSRC*SEGMENTS-1:0] aft_seg,
    output reg  [         NSRC-1:0] pos_in,       // inside the beat
    output reg  [         NSRC-1:0] apos_in,
    output reg  [         NSRC-1:0] fits,         // each entry on its own, not yet a run
    output reg                      rest          // a live entry is past the run
);

  localparam LEVELS = $clog2(NSRC);

  integer i;
  integer lvl;

  // POSITION SCAN
  // An entry takes its slot, then a round entry rounds the position up to a
  // segment. The word within the segment (one-hot) is a count mod 8 that round
  // entries clear, a segmented prefix sum. An entry moves on a segment when it
  // wraps that count or rounds up from a non-zero word, and the segment index
  // (thermometer, saturated at the beat) sums those moves. Both scans combine
  // small codes with a gate or two per level, where adds of positions would
  // need a carry chain per level.
  reg [NSRC-1:0] wrd_clear[0:LEVELS];
  reg [NSRC*8-1:0] wrd_hot[0:LEVELS];
  reg [NSRC-1:0] seg_move;
  reg [NSRC*SEGMENTS-1:0] seg_therm[0:LEVELS];
  reg [7:0] hot_left;
  reg [7:0] hot_right;
  reg [7:0] hot_sum;
  reg [SEGMENTS-1:0] therm_left;
  reg [SEGMENTS-1:0] therm_right;
  reg [SEGMENTS-1:0] therm_sum;
  integer m;
  integer n;

  always @* begin
    hot_left = 8'd0;
    hot_right = 8'd0;
    hot_sum = 8'd0;
    therm_left = {SEGMENTS{1'b0}};
    therm_right = {SEGMENTS{1'b0}};
    therm_sum = {SEGMENTS{1'b0}};
    for (i = 0; i < NSRC; i = i + 1) begin
      wrd_clear[0][i] = scan_round[i];
      wrd_hot[0][8*i+:8] = (!scan_round[i] && scan_add[i]) ? 8'b0000_0010 : 8'b0000_0001;
    end
    for (lvl = 0; lvl < LEVELS; lvl = lvl + 1) begin
      for (i = 0; i < NSRC; i = i + 1) begin
        if (i >= (1 << lvl) && !wrd_clear[lvl][i]) begin
          hot_left  = wrd_hot[lvl][8*(i-(1<<lvl))+:8];
          hot_right = wrd_hot[lvl][8*i+:8];
          for (m = 0; m < 8; m = m + 1) begin
            hot_sum[m] = 1'b0;
            for (n = 0; n < 8; n = n + 1) begin
              hot_sum[m] = hot_sum[m] | (hot_left[n] & hot_right[(m-n+8)%8]);
            end
          end
          wrd_clear[lvl+1][i] = wrd_clear[lvl][i-(1<<lvl)];
          wrd_hot[lvl+1][8*i+:8] = hot_sum;
        end else begin
          wrd_clear[lvl+1][i] = wrd_clear[lvl][i];
          wrd_hot[lvl+1][8*i+:8] = wrd_hot[lvl][8*i+:8];
        end
      end
    end
    for (i = 0; i < NSRC; i = i + 1) begin
      aft_wrd[8*i+:8] = wrd_hot[LEVELS][8*i+:8];
      ent_wrd[8*i+:8] = (i == 0) ? 8'b0000_0001 : wrd_hot[LEVELS][8*(i-1)+:8];
      if (scan_round[i]) begin
        seg_move[i] = scan_add[i] || !ent_wrd[8*i];
      end else begin
        seg_move[i] = scan_add[i] && ent_wrd[8*i+7];
      end
      seg_therm[0][SEGMENTS*i+:SEGMENTS] = {{(SEGMENTS - 1) {1'b0}}, seg_move[i]};
    end
    for (lvl = 0; lvl < LEVELS; lvl = lvl + 1) begin
      for (i = 0; i < NSRC; i = i + 1) begin
        if (i >= (1 << lvl)) begin
          therm_left  = seg_therm[lvl][SEGMENTS*(i-(1<<lvl))+:SEGMENTS];
          therm_right = seg_therm[lvl][SEGMENTS*i+:SEGMENTS];
          therm_sum   = therm_left | therm_right;
          for (m = 1; m < SEGMENTS; m = m + 1) begin
            for (n = 0; n < m; n = n + 1) begin
              therm_sum[m] = therm_sum[m] | (therm_left[n] & therm_right[m-1-n]);
            end
          end
          seg_therm[lvl+1][SEGMENTS*i+:SEGMENTS] = therm_sum;
        end else begin
          seg_therm[lvl+1][SEGMENTS*i+:SEGMENTS] = seg_therm[lvl][SEGMENTS*i+:SEGMENTS];
        end
      end
    end
    for (i = 0; i < NSRC; i = i + 1) begin
      aft_seg[SEGMENTS*i+:SEGMENTS] = seg_therm[LEVELS][SEGMENTS*i+:SEGMENTS];
      ent_seg[SEGMENTS*i+:SEGMENTS] = (i == 0) ? {SEGMENTS{1'b0}} :
          seg_therm[LEVELS][SEGMENTS*(i-1)+:SEGMENTS];
      pos_in[i] = !ent_seg[SEGMENTS*i+SEGMENTS-1];
      apos_in[i] = !aft_seg[SEGMENTS*i+SEGMENTS-1];
    end
  end

  // FIT RUN
  // The run itself is formed by the formatter from a register. A live entry
  // is left when some entry does not fit and a live one lies at or after it,
  // which is found beside the run and not after it.
  reg [NSRC-1:0] more_after;  // a word follows in the source

  always @* begin
    more_after[NSRC-1] = 1'b0;
    for (i = NSRC - 2; i >= 0; i = i - 1) begin
      more_after[i] = more_after[i+1] || ent_live[i+1];
    end
    rest = 1'b0;
    for (i = 0; i < NSRC; i = i + 1) begin
      // a last prefix is taken even in a full beat, its start waits for the next beat
      fits[i] = ent_present[i] && !(ent_body[i] && !pos_in[i]) &&
          !(ent_prefix[i] && !apos_in[i] && more_after[i]);
      rest = rest || (!fits[i] && (ent_live[i] || more_after[i]));
    end
  end

endmodule
