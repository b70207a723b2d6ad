// Shared widths, field positions, codes and register addresses of Redgum-LL.

`ifndef RGL_DEFS_VH
`define RGL_DEFS_VH

// FLIT GEOMETRY
`define RGL_FLIT_BYTES 256
`define RGL_FLIT_BITS 2048
`define RGL_FLIT_WORDS 64
`define RGL_PAY_WORDS 59                // payload region, words 0 to 58
`define RGL_PAY_BITS 1888
`define RGL_LP_BYTE 236                 // link payload, bytes 236 to 241
`define RGL_CRC_BYTE 242                // CRC-64, bytes 242 to 249
`define RGL_FEC_BYTE 250                // RS parity, bytes 250 to 255
`define RGL_CRC_MSG_BYTES 242
`define RGL_LANE_BITS 128               // PHY parallel width per lane
`define RGL_SEG_WORDS 8                 // client segment, 32 bytes
`define RGL_SEG_BITS 256

// SMALL BUILD BEATS, four 64-byte beats per flit
`define RGL_BEATS 4
`define RGL_BEAT_WORDS 16
`define RGL_BEAT_BITS 512
`define RGL_BEAT_W 2                    // beat index

// FEC
// GF(2^8) with x^8 + x^4 + x^3 + x^2 + 1, generator roots alpha^0 and alpha^1
`define RGL_GF_POLY 9'h11d
`define RGL_RS_INTERLEAVES 3

// CRC-64, MSB-first, no reflection, no final inversion
`define RGL_CRC_POLY 64'h42f0e1eba9ea3693
`define RGL_CRC_INIT 64'hffff_ffff_ffff_ffff

// SEQUENCE NUMBERS
`define RGL_SEQ_W 10
`define RGL_SEQ_HALF 512
`define RGL_FIDX_W 10                   // flit index for L0p switch points

// LINK PAYLOAD, 48 bits, bit 0 is bit 0 of flit byte 236
`define RGL_LP_W 48
`define RGL_LP_COUNT 5:0                // used words; 0 NOP, 1..59 payload, 63 init
`define RGL_LP_SEQ 15:6
`define RGL_LP_ACK 25:16                // next sequence number expected
`define RGL_LP_MSG 47:26
`define RGL_COUNT_W 6
`define RGL_COUNT_NOP 6'd0
`define RGL_COUNT_INIT 6'd63

// MESSAGES, 22 bits
`define RGL_MSG_W 22
`define RGL_MSG_KIND 21:20
`define RGL_KIND_CTRL 2'd0
`define RGL_KIND_CREDIT 2'd1
`define RGL_KIND_HELD 2'd2
`define RGL_KIND_RSVD 2'd3
// control messages
`define RGL_MSG_SUB 19:18
`define RGL_SUB_NONE 2'd0
`define RGL_SUB_NAK 2'd1
`define RGL_SUB_L0P 2'd2
`define RGL_SUB_INIT 2'd3
// nak
`define RGL_NAK_GBN 10                  // 0 selective, 1 go-back-N
`define RGL_NAK_SEQ 9:0
// held range
`define RGL_HELD_MISSING 19:10
`define RGL_HELD_HIGH 9:0
// credit update
`define RGL_CREDIT_SEL 18:16            // {pool, data}
`define RGL_CREDIT_LIMIT 15:0
// L0p
`define RGL_L0P_OP 17:15
`define RGL_L0P_WIDTH 14:13
`define RGL_L0P_PRIO 12
`define RGL_L0P_EPOCH 11
`define RGL_L0P_INDEX 9:0
`define RGL_L0P_OP_REQ 3'd1
`define RGL_L0P_OP_ACK 3'd2
`define RGL_L0P_OP_REJECT 3'd3
`define RGL_L0P_OP_ANNOUNCE 3'd4
`define RGL_L0P_OP_ECHO 3'd5
`define RGL_L0P_OP_WAKE 3'd6             // woken lanes ready on the sender's side
// init
`define RGL_INIT_HEARD 0                // sender has received a good init flit
`define RGL_INIT_EPOCH 1                // sender's epoch, toggled on each entry into init
`define RGL_INIT_ECHO 2                 // partner's epoch last received, with heard

// WIDTH CODES, lanes = LANES >> code
`define RGL_WIDTH_W 2
`define RGL_WIDTH_FULL 2'd0
`define RGL_WIDTH_HALF 2'd1
`define RGL_WIDTH_QUARTER 2'd2
`define RGL_WIDTH_EIGHTH 2'd3

// LINK PREFIX
`define RGL_PFX_MARK 31
`define RGL_PFX_CLASS 30:29
`define RGL_PFX_POOL 28                 // 0 dedicated, 1 shared
`define RGL_PFX_LEN 7:0                 // body words minus one
`define RGL_LEN_W 8

// CLASSES AND POOLS
`define RGL_CLASS_W 2
`define RGL_CLASS_P 2'd0
`define RGL_CLASS_NP 2'd1
`define RGL_CLASS_CPL 2'd2
`define RGL_POOLS 4                     // P, NP, CPL, shared
`define RGL_POOL_SHARED 2'd3
`define RGL_CREDIT_W 16
// worst-case charge of one beat: every segment starts a packet, all but the
// last end inside the beat and the last is 256 words long
`define RGL_L_FLAG_HDR 8
`define RGL_L_FLAG_DATA 320
`define RGL_S_FLAG_HDR 2
`define RGL_S_FLAG_DATA 272

// pool sizes in words, large build (ring 32,768 words)
`define RGL_L_HDR_P 512
`define RGL_L_DATA_P 2048
`define RGL_L_HDR_NP 256
`define RGL_L_DATA_NP 2048
`define RGL_L_HDR_CPL 512
`define RGL_L_DATA_CPL 2048
`define RGL_L_HDR_SH 2560
`define RGL_L_DATA_SH 22784
`define RGL_L_RING_WORDS 32768
// pool sizes in words, small build (ring 8,192 words)
`define RGL_S_HDR_P 128
`define RGL_S_DATA_P 512
`define RGL_S_HDR_NP 64
`define RGL_S_DATA_NP 1152
`define RGL_S_HDR_CPL 128
`define RGL_S_DATA_CPL 512
`define RGL_S_HDR_SH 640
`define RGL_S_DATA_SH 5056
`define RGL_S_RING_WORDS 8192

// LINK STATES
`define RGL_LINK_W 2
`define RGL_LINK_DOWN 2'd0              // waiting for the PHY
`define RGL_LINK_INIT 2'd1              // sending init flits
`define RGL_LINK_ACTIVE 2'd2

// TIMING
`define RGL_TX_LATENCY_L 4
`define RGL_TX_LATENCY_S 7
`define RGL_RX_LATENCY 6                // after the flit's last beat

// REGISTER ADDRESSES, byte offsets on a 12-bit APB address
`define RGL_APB_AW 12
`define RGL_REG_ID 12'h000
`define RGL_REG_BUILD 12'h004
`define RGL_REG_CONTROL 12'h008
`define RGL_REG_STATUS 12'h00c
`define RGL_REG_INT_STATUS 12'h010
`define RGL_REG_INT_ENABLE 12'h014
`define RGL_REG_REPLAY_TIMER 12'h020
`define RGL_REG_REPLAY_LIMIT 12'h024
`define RGL_REG_NAK_RETRY 12'h028
`define RGL_REG_HOLD_ROOM 12'h02c
`define RGL_REG_L0P_ACK_LIMIT 12'h030
`define RGL_REG_L0P_ABANDON_LIMIT 12'h034
`define RGL_REG_INIT_TIMEOUT 12'h038
`define RGL_REG_HELD_REPEAT 12'h03c
`define RGL_REG_L0P_REQUEST 12'h040
`define RGL_REG_L0P_STATUS 12'h044
`define RGL_REG_BAD_LIMIT 12'h048
// event counters, 32 bits, a write clears
`define RGL_REG_CNT_BASE 12'h100
`define RGL_CNT_TX_FLITS 5'd0
`define RGL_CNT_TX_NOPS 5'd1
`define RGL_CNT_RX_FLITS 5'd2
`define RGL_CNT_CORRECTED 5'd3
`define RGL_CNT_BAD 5'd4
`define RGL_CNT_DUPLICATES 5'd5
`define RGL_CNT_HELD 5'd6
`define RGL_CNT_NAK_SENT 5'd7
`define RGL_CNT_NAK_RECEIVED 5'd8
`define RGL_CNT_NAK_IGNORED 5'd9
`define RGL_CNT_SEL_RESENDS 5'd10
`define RGL_CNT_GBN_RESENDS 5'd11
`define RGL_CNT_TIMER_EXPIRIES 5'd12
`define RGL_CNT_RETRAINS 5'd13
`define RGL_CNT_L0P_DONE 5'd14
`define RGL_CNT_L0P_REJECTED 5'd15
`define RGL_CNT_L0P_ABANDONED 5'd16
`define RGL_CNT_PROTOCOL_ERRORS 5'd17
`define RGL_CNT_LINK_DOWNS 5'd18
`define RGL_CNT_GBN_NAKS 5'd19
`define RGL_COUNTERS 20

// interrupt status bits
`define RGL_INT_LINK_UP 0
`define RGL_INT_LINK_DOWN 1
`define RGL_INT_BAD_FLIT 2
`define RGL_INT_REPLAY 3
`define RGL_INT_RETRAIN 4
`define RGL_INT_L0P_DONE 5
`define RGL_INT_L0P_FAIL 6
`define RGL_INT_PROTOCOL 7
`define RGL_INTS 8

// register reset values
`define RGL_ID_VALUE 32'h5247_4c01
`define RGL_DEF_REPLAY_TIMER 16'd512
`define RGL_DEF_REPLAY_LIMIT 8'd4
`define RGL_DEF_NAK_RETRY 16'd400
`define RGL_DEF_HOLD_ROOM 9'd8
`define RGL_DEF_L0P_ACK_LIMIT 16'd438
`define RGL_DEF_L0P_ABANDON_LIMIT 16'd875
`define RGL_DEF_INIT_TIMEOUT 16'd2048
`define RGL_DEF_HELD_REPEAT 8'd16
`define RGL_DEF_BAD_LIMIT 8'd32

`endif
