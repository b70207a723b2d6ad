// GEOMETRY
// The build under test comes from TB_LANES (16 large, 4 small).
`ifndef TB_LANES
`define TB_LANES 16
`endif
localparam int TB_LANES = `TB_LANES;
localparam bit TB_SMALL = (TB_LANES != 16);
localparam int TB_SEGS = TB_LANES / 2;
localparam int TB_PHY_BITS = TB_LANES * 128;
localparam int TB_SEG_BITS = TB_SEGS * 256;
localparam int TB_PAY_WORDS = 59;
localparam int TB_TX_LATENCY = TB_SMALL ? `RGL_TX_LATENCY_S : `RGL_TX_LATENCY_L;
localparam int TB_SHARE_LAG = TB_TX_LATENCY - 1;  // share cycle to its beat on phy_tx
localparam int TB_RX_LATENCY = `RGL_RX_LATENCY;
localparam int TB_SEQ_MOD = 1024;
localparam int TB_ROWS = TB_SMALL ? 64 : 256;  // replay rows and hold slots
localparam int TB_FIDX_MOD = 1024;
localparam bit [31:0] TB_ID_VALUE = `RGL_ID_VALUE;
localparam int TB_NARROWEST = TB_SMALL ? 2 : 3;  // widest code in use

// beats per flit and lanes of a width code
function automatic int tb_lanes_of(int code);
  return TB_LANES >> code;
endfunction

function automatic int tb_beats_of(int code);
  return 16 / (TB_LANES >> code);
endfunction

typedef bit [TB_PHY_BITS-1:0] phy_vec_t;
typedef bit [2047:0] flit_t;
typedef bit [7:0] byte_t;

// one client beat, either direction
typedef struct {
  bit [TB_SEG_BITS-1:0] data;
  bit [TB_SEGS-1:0]     seg_valid;
  bit [TB_SEGS-1:0]     start;
  bit [TB_SEGS-1:0]     stop;
  bit [TB_SEGS*3-1:0]   offset;
  bit [TB_SEGS*3-1:0]   empty;
  bit [TB_SEGS*2-1:0]   cls;
  bit [TB_SEGS*8-1:0]   length;
  bit [TB_SEGS-1:0]     abort;
} rgl_beat_t;

// decoded link payload
typedef struct {
  bit [5:0]  count;
  bit [9:0]  seq;
  bit [9:0]  ack;
  bit [21:0] msg;
} rgl_lp_t;

// TRANSMIT LINK STATE AS SEEN ON THE PHY PORT
typedef enum int {
  TXS_RESET,
  TXS_INIT,
  TXS_ACTIVE
} rgl_tx_state_e;

// PACKET
class rgl_packet;
  static int next_id = 0;
  int id;
  int dir;  // 0 A to B, 1 B to A
  rand bit [1:0] cls;
  rand int unsigned len;  // body words
  rand bit [1:0] shape;
  int unsigned len_min = 1;
  int unsigned len_max = 256;
  int zero_pct = 3;  // share of all-zero body words
  bit [31:0] data[];
  longint t0 = -1;  // cycle the start was accepted
  longint t_end = -1;  // cycle the end was accepted or delivered
  bit droppable;
  bit aborted;
  int prev_id = -1;  // packet before it in the transmit stream
  longint word_cycle[];  // receive: cycle each body word left m_rx
  longint word_appear[];  // receive: first cycle its beat was on m_rx
  int word_pos[];  // receive: segment * 8 + word in its beat
  int epoch;  // sender's session when it started
  int pool = -1;  // credit pool charged at the sender (3 is the shared pool)
  int chk_off[$];  // Rx latency checks of flits starting in it
  longint chk_r0[$];
  int chk_seq[$];

  constraint c_cls {cls inside {[0 : 2]};}
  constraint c_len {
    len inside {[len_min : len_max]};
    shape dist {
      0 := 4,
      1 := 3,
      2 := 2,
      3 := 1
    };
    (shape == 0) -> len <= len_min + 7;
    (shape == 1) -> len <= len_min + 31;
  }

  function new();
    id = next_id;
    next_id++;
  endfunction

  function void post_randomize();
    fill(len);
  endfunction

  function void fill(int unsigned n);
    data = new[n];
    foreach (data[i]) begin
      if ($urandom_range(99) < zero_pct) data[i] = 32'h0;
      else data[i] = $urandom;
    end
  endfunction

  function bit [31:0] prefix();
    return {1'b1, cls, 1'b0, 20'h0, 8'(len - 1)};
  endfunction

  function string describe();
    return $sformatf("packet %0d (dir %0d, class %0d, %0d words, accepted %0d)", id, dir, cls, len,
                     t0);
  endfunction
endclass

// FLIT CODEC
// CRC-64 and the three interleaved RS codes, written from the specification so
// that the model can check every transmitted flit and judge every received one.
class rgl_flit_codec;
  static bit [63:0] crc_table[256];
  static byte_t gf_exp[512];
  static int gf_log[256];
  static bit ready = 0;

  static function void setup();
    bit [63:0] c;
    int x;
    if (ready) return;
    for (int i = 0; i < 256; i++) begin
      c = 64'(i) << 56;
      for (int b = 0; b < 8; b++) c = c[63] ? ((c << 1) ^ `RGL_CRC_POLY) : (c << 1);
      crc_table[i] = c;
    end
    x = 1;
    for (int i = 0; i < 255; i++) begin
      gf_exp[i] = byte_t'(x);
      gf_exp[i+255] = byte_t'(x);
      gf_log[x] = i;
      x = x << 1;
      if (x & 256) x = x ^ 9'h11d;
    end
    gf_log[0] = -1;
    ready = 1;
  endfunction

  static function byte_t gmul(byte_t a, byte_t b);
    if (a == 0 || b == 0) return 0;
    return gf_exp[gf_log[a]+gf_log[b]];
  endfunction

  static function byte_t get_byte(const ref flit_t f, int i);
    return f[8*i+:8];
  endfunction

  static function bit [63:0] crc64(const ref flit_t f);
    bit [63:0] c;
    c = `RGL_CRC_INIT;
    for (int i = 0; i < `RGL_CRC_MSG_BYTES; i++) c = (c << 8) ^ crc_table[c[63:56]^f[8*i+:8]];
    return c;
  endfunction

  static function bit [63:0] crc64_bytes(byte_t m[$]);
    bit [63:0] c;
    c = `RGL_CRC_INIT;
    foreach (m[i]) c = (c << 8) ^ crc_table[c[63:56]^m[i]];
    return c;
  endfunction

  // parity bytes of interleave j: {first, second} in flit byte order
  static function bit [15:0] rs_parity(const ref flit_t f, int j);
    byte_t r1, r0, fb;
    int last;
    r1   = 0;
    r0   = 0;
    last = (j == 0) ? 249 : 246 + j;  // last data byte of the interleave
    for (int i = j; i <= last; i += 3) begin
      fb = f[8*i+:8] ^ r1;
      r1 = r0 ^ gmul(fb, 8'h03);
      r0 = gmul(fb, 8'h02);
    end
    return {r1, r0};
  endfunction

  // parity byte positions of interleave j
  static function int parity_pos(int j, int k);
    case (j)
      0: return k ? 255 : 252;
      1: return k ? 253 : 250;
      default: return k ? 254 : 251;
    endcase
  endfunction

  // complete a flit from its payload region and link payload
  static function flit_t protect(flit_t f);
    bit [63:0] c;
    bit [15:0] p;
    c = crc64(f);
    for (int i = 0; i < 8; i++) f[8*(242+i)+:8] = c[63-8*i-:8];
    for (int j = 0; j < 3; j++) begin
      p = rs_parity(f, j);
      f[8*parity_pos(j, 0)+:8] = p[15:8];
      f[8*parity_pos(j, 1)+:8] = p[7:0];
    end
    return f;
  endfunction

  // decode: returns 1 if good; f is corrected in place; ncorr counts bytes fixed
  static function bit decode(ref flit_t f, output int ncorr);
    byte_t s0, s1, b;
    int n, k, pos;
    bit [63:0] c;
    ncorr = 0;
    for (int j = 0; j < 3; j++) begin
      s0 = 0;
      s1 = 0;
      n  = 0;
      for (int i = j; i < 256; i += 3) begin
        b  = f[8*i+:8];
        s0 = s0 ^ b;
        s1 = gmul(s1, 8'h02) ^ b;
        n++;
      end
      if (s0 == 0 && s1 == 0) continue;
      if (s0 == 0 || s1 == 0) return 0;
      k = (gf_log[s1] - gf_log[s0] + 255) % 255;
      if (k >= n) return 0;
      pos = j + 3 * (n - 1 - k);
      f[8*pos+:8] = f[8*pos+:8] ^ s0;
      ncorr++;
    end
    c = crc64(f);
    for (int i = 0; i < 8; i++) if (f[8*(242+i)+:8] != c[63-8*i-:8]) return 0;
    return 1;
  endfunction

  static function rgl_lp_t lp(const ref flit_t f);
    rgl_lp_t l;
    bit [47:0] v;
    v = f[1888+:48];
    l.count = v[`RGL_LP_COUNT];
    l.seq = v[`RGL_LP_SEQ];
    l.ack = v[`RGL_LP_ACK];
    l.msg = v[`RGL_LP_MSG];
    return l;
  endfunction

  // PHY LANE MAPPING
  // Beat b at w lanes carries flit bytes 16wb to 16w(b+1)-1; beat byte j is
  // on lane j mod w at byte position j / w.
  static function void beat_to_flit(ref flit_t f, input phy_vec_t p, input int w, input int b);
    for (int j = 0; j < 16 * w; j++) f[8*(16*w*b+j)+:8] = p[128*(j%w)+8*(j/w)+:8];
  endfunction

  static function phy_vec_t flit_to_beat(const ref flit_t f, input int w, input int b);
    phy_vec_t p;
    p = '0;
    for (int j = 0; j < 16 * w; j++) p[128*(j%w)+8*(j/w)+:8] = f[8*(16*w*b+j)+:8];
    return p;
  endfunction

  // phy bit of flit byte i in beat b at w lanes, -1 if another beat holds it
  static function int byte_bit(int i, int w, int b);
    int j;
    j = i - 16 * w * b;
    if (j < 0 || j >= 16 * w) return -1;
    return 128 * (j % w) + 8 * (j / w);
  endfunction

  // PHY lane mapping at x16: flit byte j on lane j mod 16, byte j / 16
  static function flit_t destripe(const ref phy_vec_t p);
    flit_t f;
    for (int j = 0; j < 256; j++) f[8*j+:8] = p[128*(j%16)+8*(j/16)+:8];
    return f;
  endfunction

  static function phy_vec_t stripe(const ref flit_t f);
    phy_vec_t p;
    for (int j = 0; j < 256; j++) p[128*(j%16)+8*(j/16)+:8] = f[8*j+:8];
    return p;
  endfunction
endclass
