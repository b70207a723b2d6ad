// SERDES CHANNEL, ONE DIRECTION
// Each lane's 128 bits per cycle are 64 PAM4 symbols, bit pairs (odd bit high)
// in time order from bit 0. Pairs are Gray-mapped to levels and precoded as
// T(n) = L(n) + T(n-1) mod 4; the receiver undoes both. All 16 lanes are
// processed at once on 2-bit fields, so the prefix sum is six shift-add steps.
class rgl_channel;
  string name;
  int    delay = 8;  // cycles from phy_tx to phy_rx, 1 to 120

  localparam int DEPTH = 128;
  phy_vec_t line[DEPTH];
  bit line_valid[DEPTH];
  longint line_cycle[DEPTH];
  bit [1:0] tx_prev[TB_LANES];
  bit [1:0] rx_prev[TB_LANES];

  static phy_vec_t even_mask;
  static phy_vec_t odd_mask;
  static phy_vec_t step_mask[6];
  static bit masks_ready = 0;

  // ERROR INJECTION STATE
  real symbol_error_rate = 0.0;  // level slips per symbol
  longint symbols_to_error = -1;
  int dfe_lane = -1;
  int dfe_len;
  int burst_first_lane = -1;
  int burst_lanes;
  int burst_len;
  int uncorrectable_pending;
  int drop_lane = -1;
  longint drop_until;
  int injected;  // error events applied
  int beats;

  function new(string name);
    this.name = name;
    setup_masks();
    flush();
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

  function void flush();
    for (int i = 0; i < DEPTH; i++) line_valid[i] = 0;
    for (int l = 0; l < TB_LANES; l++) begin
      tx_prev[l] = 0;
      rx_prev[l] = 0;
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

  // one lane carries noise until the given cycle
  function void lane_drop(int lane, longint until_cycle);
    drop_lane  = lane;
    drop_until = until_cycle;
  endfunction

  function void slip(ref phy_vec_t sym, input int lane, input int n);
    sym[128*lane+2*n+:2] = sym[128*lane+2*n+:2] + 2'($urandom_range(1, 3));
  endfunction

  function void apply_errors(ref phy_vec_t sym, input longint cyc);
    int start, lane;
    if (dfe_lane >= 0) begin
      start = $urandom_range(0, 63);
      for (int n = start; n < start + dfe_len && n < 64; n++) slip(sym, dfe_lane, n);
      dfe_lane = -1;
      injected++;
    end
    if (burst_first_lane >= 0) begin
      start = $urandom_range(0, 63);
      for (int l = burst_first_lane; l < burst_first_lane + burst_lanes && l < TB_LANES; l++)
      for (int n = start; n < start + burst_len && n < 64; n++) slip(sym, l, n);
      burst_first_lane = -1;
      injected++;
    end
    if (drop_lane >= 0) begin
      if (cyc < drop_until) begin
        for (int w = 0; w < 4; w++) sym[128*drop_lane+32*w+:32] = $urandom;
      end else drop_lane = -1;
    end
    if (symbol_error_rate > 0.0) begin
      if (symbols_to_error < 0) symbols_to_error = next_gap();
      while (symbols_to_error < TB_PHY_BITS / 2) begin
        lane = int'(symbols_to_error) / 64;
        slip(sym, lane, int'(symbols_to_error) % 64);
        injected++;
        symbols_to_error += 1 + next_gap();
      end
      symbols_to_error -= TB_PHY_BITS / 2;
    end
  endfunction

  function longint next_gap();
    real u;
    u = (real'($urandom) + 1.0) / 4294967297.0;
    return longint'($ln(u) / $ln(1.0 - symbol_error_rate));
  endfunction

  // beat leaving the transmitter in cycle cyc
  function void push(longint cyc, phy_vec_t data, bit valid);
    int slot;
    phy_vec_t sym;
    slot = int'(cyc % DEPTH);
    line_valid[slot] = valid;
    line_cycle[slot] = cyc;
    if (!valid) return;
    beats++;
    if (uncorrectable_pending > 0) begin
      // flit bytes 0 and 3, both in interleave 0, at x16 lane mapping
      data[0+:8]   = data[0+:8] ^ 8'h5a;
      data[384+:8] = data[384+:8] ^ 8'hc3;
      uncorrectable_pending--;
      injected++;
    end
    sym = encode(data);
    apply_errors(sym, cyc);
    line[slot] = sym;
  endfunction

  // beat reaching the receiver in cycle cyc
  function void pull(longint cyc, output phy_vec_t data, output bit valid);
    int slot;
    slot  = int'((cyc - delay) % DEPTH);
    valid = 0;
    data  = '0;
    if (cyc - delay < 0) return;
    if (!line_valid[slot] || line_cycle[slot] != cyc - delay) return;
    valid = 1;
    data  = decode(line[slot]);
  endfunction
endclass
