/* Register map of the Redgum-LL link layer, byte offsets on its APB4 slave. */

#ifndef RGL_REGS_H
#define RGL_REGS_H

#include <stdint.h>

/* OFFSETS */
#define RGL_ID                0x000u
#define RGL_BUILD             0x004u
#define RGL_CONTROL           0x008u
#define RGL_STATUS            0x00Cu
#define RGL_INT_STATUS        0x010u
#define RGL_INT_ENABLE        0x014u
#define RGL_REPLAY_TIMER      0x020u
#define RGL_REPLAY_LIMIT      0x024u
#define RGL_NAK_RETRY         0x028u
#define RGL_HOLD_ROOM         0x02Cu
#define RGL_L0P_ACK_LIMIT     0x030u
#define RGL_L0P_ABANDON_LIMIT 0x034u
#define RGL_INIT_TIMEOUT      0x038u
#define RGL_HELD_REPEAT       0x03Cu
#define RGL_L0P_REQUEST       0x040u
#define RGL_L0P_STATUS        0x044u
#define RGL_BAD_LIMIT         0x048u
#define RGL_COUNTER(index)    (0x100u + 4u * (uint32_t)(index))

/* RESET VALUES */
#define RGL_ID_VALUE                  0x52474C01u
#define RGL_BUILD_LARGE               0x01000810u
#define RGL_BUILD_SMALL               0x00400204u
#define RGL_REPLAY_TIMER_RESET        512u
#define RGL_REPLAY_LIMIT_RESET        4u
#define RGL_NAK_RETRY_RESET           400u
#define RGL_HOLD_ROOM_RESET           8u
#define RGL_L0P_ACK_LIMIT_RESET       438u
#define RGL_L0P_ABANDON_LIMIT_RESET   875u
#define RGL_INIT_TIMEOUT_RESET        2048u
#define RGL_HELD_REPEAT_RESET         16u
#define RGL_BAD_LIMIT_RESET           32u

/* BUILD */
#define RGL_BUILD_LANES(v)       ((v) & 0xFFu)
#define RGL_BUILD_SEGMENTS(v)    (((v) >> 8) & 0xFFu)
#define RGL_BUILD_REPLAY_ROWS(v) (((v) >> 16) & 0xFFFu)

/* CONTROL, write 1 to pulse, reads 0 */
#define RGL_CONTROL_RETRAIN 0x1u

/* STATUS */
#define RGL_STATUS_LINK(v)      ((v) & 0x3u)
#define RGL_STATUS_PHY_READY    0x4u
#define RGL_STATUS_WIDTH(v)     (((v) >> 3) & 0x3u)
#define RGL_STATUS_L0P_STATE(v) (((v) >> 5) & 0x7u)

#define RGL_LINK_DOWN   0u
#define RGL_LINK_INIT   1u
#define RGL_LINK_ACTIVE 2u

/* INT_STATUS and INT_ENABLE bits, INT_STATUS is write 1 to clear */
#define RGL_INT_LINK_UP   0x01u
#define RGL_INT_LINK_DOWN 0x02u
#define RGL_INT_BAD_FLIT  0x04u
#define RGL_INT_REPLAY    0x08u
#define RGL_INT_RETRAIN   0x10u
#define RGL_INT_L0P_DONE  0x20u
#define RGL_INT_L0P_FAIL  0x40u
#define RGL_INT_PROTOCOL  0x80u
#define RGL_INT_ALL       0xFFu

/* FIELD MASKS OF THE TIMER AND LIMIT REGISTERS */
#define RGL_REPLAY_TIMER_MASK      0xFFFFu
#define RGL_REPLAY_LIMIT_MASK      0xFFu
#define RGL_NAK_RETRY_MASK         0xFFFFu
#define RGL_HOLD_ROOM_MASK         0x1FFu
#define RGL_L0P_ACK_LIMIT_MASK     0xFFFFu
#define RGL_L0P_ABANDON_LIMIT_MASK 0xFFFFu
#define RGL_INIT_TIMEOUT_MASK      0xFFFFu
#define RGL_HELD_REPEAT_MASK       0xFFu
#define RGL_BAD_LIMIT_MASK         0xFFu

/* L0P_REQUEST, go is write 1 to request and reads 0 */
#define RGL_L0P_REQUEST_WIDTH(code) ((uint32_t)(code) & 0x3u)
#define RGL_L0P_REQUEST_PRIORITY    0x4u
#define RGL_L0P_REQUEST_GO          0x80000000u

/* width codes, lanes = build lanes >> code */
#define RGL_WIDTH_FULL    0u
#define RGL_WIDTH_HALF    1u
#define RGL_WIDTH_QUARTER 2u
#define RGL_WIDTH_EIGHTH  3u

/* L0P_STATUS */
#define RGL_L0P_STATUS_STATE(v)   ((v) & 0x7u)
#define RGL_L0P_STATUS_OUTCOME(v) (((v) >> 3) & 0x3u)
#define RGL_L0P_STATUS_WIDTH(v)   (((v) >> 5) & 0x3u)

#define RGL_L0P_OUTCOME_NONE      0u
#define RGL_L0P_OUTCOME_DONE      1u
#define RGL_L0P_OUTCOME_REJECTED  2u
#define RGL_L0P_OUTCOME_ABANDONED 3u

/* COUNTERS, 32-bit and wrapping, any write clears */
#define RGL_CNT_TX_FLITS        0u
#define RGL_CNT_TX_NOPS         1u
#define RGL_CNT_RX_FLITS        2u
#define RGL_CNT_CORRECTED       3u
#define RGL_CNT_BAD             4u
#define RGL_CNT_DUPLICATES      5u
#define RGL_CNT_HELD            6u
#define RGL_CNT_NAK_SENT        7u
#define RGL_CNT_NAK_RECEIVED    8u
#define RGL_CNT_NAK_IGNORED     9u
#define RGL_CNT_SEL_RESENDS     10u
#define RGL_CNT_GBN_RESENDS     11u
#define RGL_CNT_TIMER_EXPIRIES  12u
#define RGL_CNT_RETRAINS        13u
#define RGL_CNT_L0P_DONE        14u
#define RGL_CNT_L0P_REJECTED    15u
#define RGL_CNT_L0P_ABANDONED   16u
#define RGL_CNT_PROTOCOL_ERRORS 17u
#define RGL_CNT_LINK_DOWNS      18u
#define RGL_CNT_GBN_NAKS        19u
#define RGL_COUNTERS            20u

#endif
