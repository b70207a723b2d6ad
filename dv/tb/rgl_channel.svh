// SERDES CHANNEL, ONE DIRECTION
// Each lane's 128 bits per cycle are 64 PAM4 symbols, bit pairs (odd bit high)
// in time order from bit 0. Pairs are Gray-mapped to levels and precoded as
// T(n) = L(n) + T(n-1) mod 4; the receiver undoes both. All 16 lanes are
// processed at once on 2-bit fields, so the prefix sum is six shift-add steps.
// Line errors are level slips of precoded symbols, so after decoding one slip
// corrupts two adjacent symbols of its lane, as a real DFE error does.
// Error draws come from the channel's own generator, so that enabling errors
// leaves the traffic of a seed unchanged.
class rgl_channel;
  string name;
  int    delay = 8;  // cycles from phy_tx to phy_rx, 1 to 120
  int    next_delay = -1;  // delay taken at the next flush (retraining)

  localparam int DEPTH = 128;
  localparam int SYMS = TB_PHY_BITS / 2;
  phy_vec_t line[DEPTH];
  bit line_valid[DEPTH];
  longint line_cycle[DEPTH];
  int line_w[DEPTH];  // lanes in force for the beat
  int line_b[DEPTH];  // beat index within its flit
  bit [1:0] tx_prev[TB_LANES];
  bit [1:0] rx_prev[TB_LANES];

  static phy_vec_t even_mask;
  static phy_vec_t odd_mask;
  static phy_vec_t step_mask[6];
  static bit masks_ready = 0;

  // GENERATOR
  bit [63:0] rng;

  // RANDOM ERROR RATES (0 disables)
  real symbol_error_rate = 0.0;  // level slips per symbol
  longint symbols_to_error = -1;
  real dfe_rate = 0.0;  // DFE bursts per lane and beat
  int dfe_len_min = 2;
  int dfe_len_max = 16;
  real xlane_rate = 0.0;  // cross-lane bursts per beat
  int xlane_lanes_max = 4;
  int xlane_len_max = 8;
  real uncorr_rate = 0.0;  // uncorrectable flits per beat
  bit correctable_only;  // bursts limited to one byte per interleave
  real correctable_rate = 0.0;  // correctable error events per beat
  bit correctable_in_flit;  // the flit being pushed already has its event

  // ONE-SHOT INJECTION STATE
  int dfe_lane = -1;
  int dfe_len;
  int burst_first_lane = -1;
  int burst_lanes;
  int burst_len;
  int uncorrectable_pending;
  int drop_lane = -1;
  longint drop_until;

  // TARGETED CORRUPTION
  // A beat that matches the target is made uncorrectable. The modes look at
  // the link payload of the flit as sent (x16: one beat is one flit).
  typedef enum int {
    TGT_NONE,
    TGT_SEQ,    // payload flit with sequence tgt_seq
    TGT_NAK,    // flit whose message is a nak
    TGT_HELD,   // flit whose message is a held range
    TGT_ACK,    // flit whose ack differs from the previous flit's
    TGT_MID,    // new payload flit without a prefix (tx_mid set by the env)
    // correctable: one byte of the first prefix word of a new flit, one
    // byte of the link payload, or three consecutive bytes anywhere
    TGT_PFX,
    TGT_LP,
    TGT_BURST3,
    TGT_L0P,    // flit whose message is an L0p message with op tgt_seq
    TGT_SEQS,   // payload flits whose sequence numbers are in tgt_list
    TGT_NAK_OF  // flit whose message is a selective nak of tgt_seq
  } tgt_e;
  tgt_e tgt_mode = TGT_NONE;
  int tgt_seq;
  int tgt_list[$];
  int tgt_left;
  bit tx_mid;  // set by the env for the beat being pushed
  int tx_pfx = -1;  // set by the env: word of the first prefix in a new flit
  bit tx_new;  // set by the env: the beat is a new payload flit
  // framing of the beat being pushed, set by the env from the transmit
  // model: lanes, beat index, last beat of its flit and the whole flit then
  int tx_w = TB_LANES;
  int tx_b;
  bit tx_last = 1;
  flit_t tx_flit;
  // framing of the beat returned by the last pull
  int rx_w = TB_LANES;
  int rx_b;
  longint pulled_upto = -1;  // last cycle pulled; older beats have left the line
  bit [9:0] last_ack;
  int tgt_hits;
  int tgt_hit_seq = -1;  // sequence number of the last payload flit hit
  longint tgt_hit_cycle = -1;  // cycle of the last beat of the last flit hit
  bit tgt_no_l0p;  // a hit on a flit that carries an L0p message is an error

  // BEATS OF THE FLIT BEING PUSHED
  // A target is decided at the last beat of a flit. A byte it corrupts in an
  // earlier beat that the receiver has not pulled yet is changed in the kept
  // data, and the beats from there on are encoded again with their own
  // channel errors.
  phy_vec_t flit_raw[16];
  phy_vec_t flit_err[16];
  bit [1:0] flit_prev[16][TB_LANES];
  int flit_slot[16];
  bit flit_kept;  // the beats before tx_b are kept
  int flit_rewind;  // first kept beat changed, -1 if none
  longint push_cycle;

  // STATISTICS
  int injected;  // error events applied
  int beats;
  int slips;
  int dfe_bursts;
  int xlane_bursts;
  int uncorr_flits;
  int dropped_beats;

  function new(string name);
    this.name = name;
    setup_masks();
    rng = {$urandom, $urandom} | 64'h1;
    flush();
  endfunction

  function void seed(bit [63:0] s);
    rng = s ^ 64'h9e37_79b9_7f4a_7c15;
    if (rng == 0) rng = 1;
  endfunction

  // xorshift64*
  function bit [31:0] rand32();
    rng ^= rng >> 12;
    rng ^= rng << 25;
    rng ^= rng >> 27;
    return 32'((rng * 64'h2545_f491_4f6c_dd1d) >> 32);
  endfunction

  function int range(int lo, int hi);
    return lo + int'(rand32() % (hi - lo + 1));
  endfunction

  function real uniform();
    return (real'(rand32()) + 1.0) / 4294967297.0;
  endfunction

  function bit chance(real p);
    if (p <= 0.0) return 0;
    return uniform() < p;
  endfunction

  static function void setup_masks();
    if (masks_ready) return;
    for (int i = 0; i < TB_PHY_BITS / 2; i++) begin
      even_mask[2*i]  = 1'b1;
      odd_mask[2*i+1] = 1'b1;
    end
    for (int k = 0; k < 6; k++)
    for (int l = 0; l < TB_LANES; l++)
    for (int n = (1 << k); n < 64; n++) step_mask[k][128*l+2*n+:2] = 2'b11;
    masks_ready = 1;
  endfunction

  static function phy_vec_t add4(phy_vec_t a, phy_vec_t b);
    phy_vec_t x, c;
    x = a ^ b;
    c = (a & b & even_mask) << 1;
    return (x & even_mask) | ((x ^ c) & odd_mask);
  endfunction

  static function phy_vec_t neg4(phy_vec_t a);
    return add4(~a, even_mask);
  endfunction

  // Gray pair to level and back (the map is its own inverse on 2 bits)
  static function phy_vec_t gray_map(phy_vec_t v);
    return v ^ ((v & odd_mask) >> 1);
  endfunction

  function phy_vec_t spread(const ref bit [1:0] v[TB_LANES], input bit all_fields);
    phy_vec_t r;
    for (int l = 0; l < TB_LANES; l++)
    if (all_fields) r[128*l+:128] = {64{v[l]}};
    else r[128*l+:2] = v[l];
    return r;
  endfunction

  function phy_vec_t encode(phy_vec_t data);
    phy_vec_t s;
    s = gray_map(data);
    for (int k = 0; k < 6; k++) s = add4(s, (s << (2 << k)) & step_mask[k]);
    s = add4(s, spread(tx_prev, 1));
    for (int l = 0; l < TB_LANES; l++) tx_prev[l] = s[128*l+126+:2];
    return s;
  endfunction

  function phy_vec_t decode(phy_vec_t sym);
    phy_vec_t prev;
    prev = ((sym << 2) & step_mask[0]) | spread(rx_prev, 0);
    for (int l = 0; l < TB_LANES; l++) rx_prev[l] = sym[128*l+126+:2];
    return gray_map(add4(sym, neg4(prev)));
  endfunction

  // beats in the line that have not reached the receiver yet
  function int in_flight();
    int n;
    n = 0;
    for (int i = 0; i < DEPTH; i++)
    if (line_valid[i] && line_cycle[i] + delay > pulled_upto) n++;
    return n;
  endfunction

  // everything in the line is lost (retraining); a pending delay change applies
  function void flush();
    for (int i = 0; i < DEPTH; i++) begin
      if (line_valid[i]) dropped_beats++;
      line_valid[i] = 0;
    end
    for (int l = 0; l < TB_LANES; l++) begin
      tx_prev[l] = 0;
      rx_prev[l] = 0;
    end
    correctable_in_flit = 0;
    flit_kept = 0;
    if (next_delay > 0) begin
      set_delay(next_delay);
      next_delay = -1;
    end
  endfunction

  function void set_delay(int d);
    if (d < 1) d = 1;
    if (d > DEPTH - 8) d = DEPTH - 8;
    delay = d;
  endfunction

  // ERROR INJECTION HOOKS
  // random level slips at a bit error rate (two bits per symbol)
  function void set_bit_error_rate(real ber);
    symbol_error_rate = 2.0 * ber;
    symbols_to_error  = -1;
  endfunction

  // the error mix of the requirements: BER near 1E-6 with DFE and cross-lane
  // bursts, long enough bursts being uncorrectable
  function void set_default_errors(real ber = 1.0e-6, real dfe = 2.0e-5, real xlane = 2.0e-4);
    set_bit_error_rate(ber);
    dfe_rate   = dfe;
    xlane_rate = xlane;
  endfunction

  function void clear_errors();
    set_bit_error_rate(0.0);
    dfe_rate = 0.0;
    xlane_rate = 0.0;
    uncorr_rate = 0.0;
    correctable_rate = 0.0;
    correctable_only = 0;
    correctable_in_flit = 0;
    tgt_mode = TGT_NONE;
  endfunction

  // a DFE burst of len symbols within one lane of the next beat
  function void dfe_burst(int lane, int len);
    dfe_lane = lane;
    dfe_len  = len;
  endfunction

  // a burst of len symbols at the same time on several adjacent lanes
  function void cross_lane_burst(int first_lane, int lanes, int len);
    burst_first_lane = first_lane;
    burst_lanes = lanes;
    burst_len = len;
  endfunction

  // the next n beats carry a pattern the FEC cannot correct
  function void uncorrectable_flits(int n);
    uncorrectable_pending += n;
  endfunction

  // corrupt the next n flits that match the target
  function void target(tgt_e mode, int n, int seq = 0);
    tgt_mode = mode;
    tgt_left = n;
    tgt_seq  = seq;
    tgt_no_l0p = 0;
  endfunction

  // one lane carries noise until the given cycle
  function void lane_drop(int lane, longint until_cycle);
    drop_lane  = lane;
    drop_until = until_cycle;
  endfunction

  function void slip(ref phy_vec_t sym, input int lane, input int n);
    sym[128*lane+2*n+:2] = sym[128*lane+2*n+:2] + 2'(range(1, 3));
    slips++;
  endfunction

  // Two different bytes of one interleave get non-zero errors. The decoder
  // then sees a two-symbol error: either a syndrome pattern it refuses or a
  // miscorrection that the CRC catches.
  function void make_uncorrectable(ref phy_vec_t data);
    int j, a, b, n;
    if (tx_w != 16) begin
      beat_uncorrectable(data);
      return;
    end
    j = range(0, 2);
    n = (j == 0) ? 86 : 85;
    a = range(0, n - 1);
    b = range(0, n - 2);
    if (b >= a) b++;
    a = j + 3 * a;
    b = j + 3 * b;
    data[128*(a%16)+8*(a/16)+:8] ^= 8'(range(1, 255));
    data[128*(b%16)+8*(b/16)+:8] ^= 8'(range(1, 255));
    uncorr_flits++;
    injected++;
  endfunction

  // As above within the beat being pushed when a flit takes several beats:
  // two bytes of one interleave among the beat's own bytes.
  function void beat_uncorrectable(ref phy_vec_t data);
    int j, lo, n, a, b, pa, pb;
    lo = 16 * tx_w * tx_b;
    j  = range(0, 2);
    // bytes lo + first, lo + first + 3, ... of the beat are in interleave j
    a  = (j - lo % 3 + 3) % 3;
    n  = (16 * tx_w - a + 2) / 3;
    pa = range(0, n - 1);
    pb = range(0, n - 2);
    if (pb >= pa) pb++;
    data[rgl_flit_codec::byte_bit(lo+a+3*pa, tx_w, tx_b)+:8] ^= 8'(range(1, 255));
    data[rgl_flit_codec::byte_bit(lo+a+3*pb, tx_w, tx_b)+:8] ^= 8'(range(1, 255));
    uncorr_flits++;
    injected++;
  endfunction

  // flit byte b of the beat being pushed or of an earlier beat still in the
  // channel; a byte of a later beat is left
  function void flip_byte(ref phy_vec_t data, input int b);
    int pos, k;
    pos = (tx_w == 16) ? 128 * (b % 16) + 8 * (b / 16) : rgl_flit_codec::byte_bit(b, tx_w, tx_b);
    if (pos >= 0) begin
      data[pos+:8] ^= 8'(range(1, 255));
      injected++;
      return;
    end
    k = b / (16 * tx_w);
    if (!flit_kept || k >= tx_b || line_cycle[flit_slot[k]] + delay <= push_cycle) return;
    flit_raw[k][rgl_flit_codec::byte_bit(b, tx_w, k)+:8] ^= 8'(range(1, 255));
    if (flit_rewind < 0 || k < flit_rewind) flit_rewind = k;
    injected++;
  endfunction

  // One error event of at most one byte per interleave. A slip at symbol n
  // corrupts symbols n and n+1 after decoding, so a run of k slips spans k+1
  // symbols; symbol 63 is never slipped, so the next beat stays clean.
  // Lane bytes p, p+1, p+2 of one lane are flit bytes 16p+l, +16, +32, which
  // lie in three different interleaves; adjacent lanes at one byte position
  // are consecutive flit bytes.
  function void correctable_event(ref phy_vec_t sym);
    int kind, lane, start, len, lanes, pos;
    kind = range(0, 2);
    case (kind)
      0: begin  // single slip
        lane = range(0, TB_LANES - 1);
        slip(sym, lane, range(0, 62));
      end
      1: begin  // DFE burst within 3 lane bytes: k slips span k+1 <= 9 symbols
        lane  = range(0, TB_LANES - 1);
        len   = range(2, 8);
        start = range(0, 63 - len);
        for (int n = start; n < start + len; n++) slip(sym, lane, n);
        dfe_bursts++;
      end
      default: begin  // cross-lane burst inside one lane byte on up to 3 lanes
        lanes = range(2, 3);
        lane  = range(0, TB_LANES - lanes);
        pos   = range(0, 15);
        len   = range(1, 3);
        start = 4 * pos + range(0, 3 - len);
        for (int l = lane; l < lane + lanes; l++)
        for (int n = start; n < start + len; n++) slip(sym, l, n);
        xlane_bursts++;
      end
    endcase
    injected++;
  endfunction

  function void apply_errors(ref phy_vec_t sym, input longint cyc);
    int start, lane, len, lanes;
    if (dfe_lane >= 0) begin
      start = range(0, 63);
      for (int n = start; n < start + dfe_len && n < 64; n++) slip(sym, dfe_lane, n);
      dfe_lane = -1;
      injected++;
      dfe_bursts++;
    end
    if (burst_first_lane >= 0) begin
      start = range(0, 63);
      for (int l = burst_first_lane; l < burst_first_lane + burst_lanes && l < TB_LANES; l++)
      for (int n = start; n < start + burst_len && n < 64; n++) slip(sym, l, n);
      burst_first_lane = -1;
      injected++;
      xlane_bursts++;
    end
    if (drop_lane >= 0) begin
      if (cyc < drop_until) begin
        for (int w = 0; w < 4; w++) sym[128*drop_lane+32*w+:32] = rand32();
      end else drop_lane = -1;
    end
    // Two events in different beats of one flit can hit one interleave, so a
    // flit of several beats takes at most one event.
    if (correctable_only) begin
      if (!correctable_in_flit && chance(correctable_rate)) begin
        correctable_event(sym);
        correctable_in_flit = 1;
      end
      if (tx_last) correctable_in_flit = 0;
      return;
    end
    // random DFE bursts, each in one lane
    if (dfe_rate > 0.0 && chance(dfe_rate * TB_LANES)) begin
      lane  = range(0, TB_LANES - 1);
      len   = range(dfe_len_min, dfe_len_max);
      start = range(0, 63);
      for (int n = start; n < start + len && n < 64; n++) slip(sym, lane, n);
      injected++;
      dfe_bursts++;
    end
    // random cross-lane bursts
    if (xlane_rate > 0.0 && chance(xlane_rate)) begin
      lanes = range(2, xlane_lanes_max);
      lane  = range(0, TB_LANES - lanes);
      len   = range(1, xlane_len_max);
      start = range(0, 63);
      for (int l = lane; l < lane + lanes; l++)
      for (int n = start; n < start + len && n < 64; n++) slip(sym, l, n);
      injected++;
      xlane_bursts++;
    end
    if (symbol_error_rate > 0.0) begin
      if (symbols_to_error < 0) symbols_to_error = next_gap();
      while (symbols_to_error < SYMS) begin
        lane = int'(symbols_to_error) / 64;
        slip(sym, lane, int'(symbols_to_error) % 64);
        injected++;
        symbols_to_error += 1 + next_gap();
      end
      symbols_to_error -= SYMS;
    end
  endfunction

  function longint next_gap();
    return longint'($ln(uniform()) / $ln(1.0 - symbol_error_rate));
  endfunction

  function bit target_hit(const ref phy_vec_t data);
    flit_t f;
    f = rgl_flit_codec::destripe(data);
    return target_hit_flit(f);
  endfunction

  // the flit whose last beat is being pushed
  function bit target_hit_flit(const ref flit_t f);
    rgl_lp_t lp;
    bit hit;
    if (tgt_mode == TGT_NONE || tgt_left <= 0) return 0;
    lp  = rgl_flit_codec::lp(f);
    hit = 0;
    if (lp.count != `RGL_COUNT_INIT) begin
      case (tgt_mode)
        TGT_SEQ: hit = lp.count != 0 && lp.count <= TB_PAY_WORDS && lp.seq == tgt_seq;
        TGT_NAK:
        hit = lp.msg[`RGL_MSG_KIND] == `RGL_KIND_CTRL && lp.msg[`RGL_MSG_SUB] == `RGL_SUB_NAK;
        TGT_HELD: hit = lp.msg[`RGL_MSG_KIND] == `RGL_KIND_HELD;
        TGT_ACK: hit = lp.ack != last_ack;
        TGT_MID: hit = tx_mid && tx_new;
        TGT_PFX: hit = tx_new && tx_pfx >= 0;
        TGT_LP, TGT_BURST3: hit = 1;
        TGT_L0P:
        hit = lp.msg[`RGL_MSG_KIND] == `RGL_KIND_CTRL && lp.msg[`RGL_MSG_SUB] == `RGL_SUB_L0P &&
            lp.msg[`RGL_L0P_OP] == 3'(tgt_seq);
        TGT_SEQS:
        if (lp.count != 0 && lp.count <= TB_PAY_WORDS)
          foreach (tgt_list[k])
          if (tgt_list[k] == lp.seq) begin
            hit = 1;
            tgt_list.delete(k);
            break;
          end
        TGT_NAK_OF:
        hit = lp.msg[`RGL_MSG_KIND] == `RGL_KIND_CTRL && lp.msg[`RGL_MSG_SUB] == `RGL_SUB_NAK &&
            !lp.msg[`RGL_NAK_GBN] && lp.msg[`RGL_NAK_SEQ] == 10'(tgt_seq);
        default: hit = 0;
      endcase
      last_ack = lp.ack;
    end
    if (hit) begin
      tgt_left--;
      tgt_hits++;
      tgt_hit_cycle = push_cycle;
      if (lp.count != 0 && lp.count <= TB_PAY_WORDS) tgt_hit_seq = lp.seq;
      rgl_report::info($sformatf(
                       "%s: targeted corruption of a flit (count %0d seq %0d ack %0d message %h)",
                       name,
                       lp.count,
                       lp.seq,
                       lp.ack,
                       lp.msg
                       ));
      if (tgt_no_l0p && lp.msg[`RGL_MSG_KIND] == `RGL_KIND_CTRL &&
          lp.msg[`RGL_MSG_SUB] == `RGL_SUB_L0P)
        rgl_report::error($sformatf(
                          "%s: the flit made bad in cycle %0d carries the L0p message %h, which is lost with it",
                          name,
                          push_cycle,
                          lp.msg
                          ));
    end
    return hit;
  endfunction

  // beat leaving the transmitter in cycle cyc
  function void push(longint cyc, phy_vec_t data, bit valid);
    int slot;
    phy_vec_t sym, pre;
    slot = int'(cyc % DEPTH);
    line_valid[slot] = valid;
    line_cycle[slot] = cyc;
    line_w[slot] = tx_w;
    line_b[slot] = tx_b;
    if (!valid) return;
    beats++;
    push_cycle = cyc;
    flit_rewind = -1;
    if (tx_b == 0) flit_kept = 1;
    if (uncorrectable_pending > 0) begin
      make_uncorrectable(data);
      uncorrectable_pending--;
    end else if (tx_last && target_hit_flit(tx_flit)) begin
      case (tgt_mode)
        TGT_PFX: flip_byte(data, 4 * tx_pfx + (range(0, 3) == 0 ? range(1, 3) : 0));
        TGT_LP:  flip_byte(data, `RGL_LP_BYTE + range(0, 5));
        TGT_BURST3: begin
          int b;
          b = range(0, 253);
          for (int k = 0; k < 3; k++) flip_byte(data, b + k);
        end
        default: make_uncorrectable(data);
      endcase
    end else if (chance(uncorr_rate)) make_uncorrectable(data);
    if (flit_rewind >= 0) begin
      tx_prev = flit_prev[flit_rewind];
      for (int k = flit_rewind; k < tx_b; k++) begin
        flit_prev[k] = tx_prev;
        line[flit_slot[k]] = add4(encode(flit_raw[k]), flit_err[k]);
      end
    end
    if (tx_b < 16) begin
      flit_raw[tx_b]  = data;
      flit_prev[tx_b] = tx_prev;
      flit_slot[tx_b] = slot;
    end
    sym = encode(data);
    pre = sym;
    apply_errors(sym, cyc);
    if (tx_b < 16) flit_err[tx_b] = add4(sym, neg4(pre));
    line[slot] = sym;
  endfunction

  // beat reaching the receiver in cycle cyc
  function void pull(longint cyc, output phy_vec_t data, output bit valid);
    int slot;
    slot  = int'((cyc - delay) % DEPTH);
    valid = 0;
    data  = '0;
    pulled_upto = cyc;
    if (cyc - delay < 0) return;
    if (!line_valid[slot] || line_cycle[slot] != cyc - delay) return;
    valid = 1;
    rx_w  = line_w[slot];
    rx_b  = line_b[slot];
    data  = decode(line[slot]);
  endfunction
endclass
