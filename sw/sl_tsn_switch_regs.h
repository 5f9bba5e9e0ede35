/* =============================================================================
 * sl_tsn_switch_regs.h: register map of sl_tsn_switch
 * ============================================================================= */

#ifndef SL_TSN_SWITCH_REGS_H
#define SL_TSN_SWITCH_REGS_H

/* Byte offsets from the base of the AXI4-Lite register port. Every register
 * is 32 bits wide and must be written whole. Sizes of a build are read from
 * BUILD0 and BUILD1. */

/* =============================================================================
 * Regions
 * ============================================================================= */

#define SL_GLOBAL_BASE              0x00000u
#define SL_PORT_BASE                0x10000u
#define SL_PORT_STRIDE              0x00400u
#define SL_STREAM_BASE              0x20000u
#define SL_STREAM_STRIDE            0x00040u
#define SL_GATE_BASE                0x40000u
#define SL_GATE_SIZE                0x10000u
#define SL_COUNTER_BASE             0x50000u
#define SL_COUNTER_PORT_STRIDE      0x00100u
#define SL_QUEUE_DROP_BASE          0x58000u
#define SL_STREAM_COUNTER_BASE      0x60000u
#define SL_STREAM_COUNTER_SIZE      0x10000u
#define SL_EVENT_LOG_BASE           0x70000u
#define SL_EVENT_LOG_SIZE           0x10000u

#define SL_NUM_QUEUES               8u
#define SL_NUM_PCP                  8u
#define SL_MAX_PORTS                8u
#define SL_MAX_STREAMS              256u

/* =============================================================================
 * Global registers
 * ============================================================================= */

#define SL_ID                       0x000u
#define SL_VERSION                  0x004u
#define SL_BUILD0                   0x008u
#define SL_BUILD1                   0x00Cu
#define SL_SCRATCH                  0x010u
#define SL_IRQ_STATUS               0x020u
#define SL_IRQ_ENABLE               0x024u
#define SL_MAX_FRAME_LEN            0x030u
#define SL_ESTOP_DA_LO              0x034u
#define SL_ESTOP_DA_HI              0x038u
#define SL_ESTOP_CTRL               0x03Cu
#define SL_ESTOP_MASK               0x040u
#define SL_FREE_CELLS               0x044u
#define SL_PORT_STATUS              0x048u
#define SL_ESTOP_DISCARDED          0x04Cu
#define SL_TIME_STEP_THRESH         0x050u
#define SL_REARM_THRESH             0x054u

/* Values */
#define SL_ID_VALUE                 0x534C5453u
#define SL_VERSION_VALUE            0x00010000u

/* BUILD0 */
#define SL_BUILD0_PORTS_SHIFT       0u
#define SL_BUILD0_PORTS_MASK        0x000000FFu
#define SL_BUILD0_STREAMS_SHIFT     8u
#define SL_BUILD0_STREAMS_MASK      0x00FFFF00u

/* BUILD1 */
#define SL_BUILD1_CELLS_SHIFT       0u
#define SL_BUILD1_CELLS_MASK        0x0000FFFFu
#define SL_BUILD1_DESC_SHIFT        16u
#define SL_BUILD1_DESC_MASK         0x00FF0000u

/* IRQ_STATUS and IRQ_ENABLE bits, IRQ_STATUS is write 1 to clear */
#define SL_IRQ_INSTALL_ERR          (1u << 0)
#define SL_IRQ_WD_MISSING           (1u << 1)
#define SL_IRQ_WD_ALARM             (1u << 2)
#define SL_IRQ_EVLOG_OVF            (1u << 3)
#define SL_IRQ_ESTOP                (1u << 4)
#define SL_IRQ_PORT_DOWN            (1u << 5)
#define SL_IRQ_UNDERRUN             (1u << 6)
#define SL_IRQ_ALL                  0x0000007Fu

/* MAX_FRAME_LEN, bytes on the wire with the FCS. A written value outside
 * 64..2040 is stored as the nearer limit. */
#define SL_MAX_FRAME_LEN_SHIFT      0u
#define SL_MAX_FRAME_LEN_MASK       0x00000FFFu
#define SL_MAX_FRAME_LEN_MIN        64u
#define SL_MAX_FRAME_LEN_MAX        2040u
#define SL_MAX_FRAME_LEN_RESET      1528u

/* ESTOP_DA_LO holds DA[31:0] and ESTOP_DA_HI holds DA[47:32]. DA[47:40] is
 * the first byte on the wire. */
#define SL_ESTOP_DA_HI_SHIFT        0u
#define SL_ESTOP_DA_HI_MASK         0x0000FFFFu

/* ESTOP_CTRL */
#define SL_ESTOP_CTRL_ENABLE        (1u << 0)

/* ESTOP_MASK and PORT_STATUS carry one bit per port */
#define SL_PORT_BIT(p)              (1u << (p))

/* Thresholds in ns */
#define SL_TIME_STEP_THRESH_RESET   8u
#define SL_REARM_THRESH_RESET       1024u

/* =============================================================================
 * Per-port registers
 * ============================================================================= */

#define SL_PORT(p)                  (SL_PORT_BASE + (p) * SL_PORT_STRIDE)

#define SL_PORT_DEFAULT_MASK(p)     (SL_PORT(p) + 0x000u)
#define SL_PORT_PCP_MAP(p)          (SL_PORT(p) + 0x004u)
#define SL_PORT_QUEUE_PREEMPT(p)    (SL_PORT(p) + 0x040u)
#define SL_PORT_LATENCY_COMP(p)     (SL_PORT(p) + 0x044u)
#define SL_PORT_HOLD_ADVANCE(p)     (SL_PORT(p) + 0x048u)
#define SL_PORT_QUEUE_LIMIT(p, q)   (SL_PORT(p) + 0x080u + 4u * (q))
#define SL_PORT_QUEUE_OCCUPANCY(p, q) (SL_PORT(p) + 0x0C0u + 4u * (q))
#define SL_PORT_QUEUE_DEPTH(p, q)   (SL_PORT(p) + 0x0E0u + 4u * (q))

/* PCP_MAP, three bits of queue per PCP, identity at reset */
#define SL_PCP_MAP_SHIFT(pcp)       (3u * (pcp))
#define SL_PCP_MAP_MASK(pcp)        (0x7u << SL_PCP_MAP_SHIFT(pcp))
#define SL_PCP_MAP_RESET            0x00FAC688u

/* QUEUE_PREEMPT, one bit per queue */
#define SL_QUEUE_BIT(q)             (1u << (q))

/* =============================================================================
 * Stream table
 * ============================================================================= */

#define SL_STREAM(s)                (SL_STREAM_BASE + (s) * SL_STREAM_STRIDE)

#define SL_STREAM_KEY_DA_LO(s)      (SL_STREAM(s) + 0x00u)
#define SL_STREAM_KEY_DA_HI(s)      (SL_STREAM(s) + 0x04u)
#define SL_STREAM_KEY_CTRL(s)       (SL_STREAM(s) + 0x08u)
#define SL_STREAM_KEY_STATUS(s)     (SL_STREAM(s) + 0x0Cu)
#define SL_STREAM_FWD_MASK(s)       (SL_STREAM(s) + 0x10u)
#define SL_STREAM_FWD_CTRL(s)       (SL_STREAM(s) + 0x14u)

/* Watchdog and recovery registers of a stream, which answer with an error
 * until these functions are built */
#define SL_STREAM_WD(s)             (SL_STREAM(s) + 0x20u)
#define SL_STREAM_WD_SIZE           0x20u

/* KEY_DA_HI */
#define SL_KEY_DA_HI_DA_SHIFT       0u
#define SL_KEY_DA_HI_DA_MASK        0x0000FFFFu
#define SL_KEY_DA_HI_VID_SHIFT      16u
#define SL_KEY_DA_HI_VID_MASK       0x0FFF0000u

/* KEY_CTRL, a write installs (valid set) or removes (valid clear) the key */
#define SL_KEY_CTRL_VALID           (1u << 0)

/* KEY_STATUS */
#define SL_KEY_STATUS_INSTALLED     (1u << 0)
#define SL_KEY_STATUS_NO_ROOM       (1u << 1)
#define SL_KEY_STATUS_PLACE_SHIFT   2u
#define SL_KEY_STATUS_PLACE_MASK    0x0000000Cu
#define SL_KEY_PLACE_TABLE_A        0u
#define SL_KEY_PLACE_TABLE_B        1u
#define SL_KEY_PLACE_OVERFLOW       2u

/* FWD_CTRL, a write commits FWD_MASK and FWD_CTRL */
#define SL_FWD_CTRL_QUEUE_SHIFT     0u
#define SL_FWD_CTRL_QUEUE_MASK      0x00000007u
#define SL_FWD_CTRL_SEQ_GEN         (1u << 8)
#define SL_FWD_CTRL_RECOVERY        (1u << 9)
#define SL_FWD_CTRL_DROP_ON_VERDICT (1u << 10)
#define SL_FWD_CTRL_TAG_MASK_SHIFT  16u
#define SL_FWD_CTRL_TAG_MASK_MASK   0x00FF0000u
#define SL_FWD_CTRL_VALID           (1u << 31)

/* =============================================================================
 * Counters
 * ============================================================================= */

/* A 64-bit counter is read LO first, which latches HI for the next read */
#define SL_COUNTER_PORT(p)          (SL_COUNTER_BASE + (p) * SL_COUNTER_PORT_STRIDE)

#define SL_CNT_RX_FRAMES(p)         (SL_COUNTER_PORT(p) + 0x00u)
#define SL_CNT_RX_BYTES_LO(p)       (SL_COUNTER_PORT(p) + 0x04u)
#define SL_CNT_RX_BYTES_HI(p)       (SL_COUNTER_PORT(p) + 0x08u)
#define SL_CNT_DROP_FRAME_ERR(p)    (SL_COUNTER_PORT(p) + 0x10u)
#define SL_CNT_DROP_OVERFLOW(p)     (SL_COUNTER_PORT(p) + 0x14u)
#define SL_CNT_DROP_NO_DEST(p)      (SL_COUNTER_PORT(p) + 0x18u)
#define SL_CNT_TX_FRAMES(p)         (SL_COUNTER_PORT(p) + 0x20u)
#define SL_CNT_TX_BYTES_LO(p)       (SL_COUNTER_PORT(p) + 0x24u)
#define SL_CNT_TX_BYTES_HI(p)       (SL_COUNTER_PORT(p) + 0x28u)
#define SL_CNT_DROP_PORT_DOWN(p)    (SL_COUNTER_PORT(p) + 0x30u)

#define SL_CNT_DROP_QUEUE_FULL(p, q) \
  (SL_QUEUE_DROP_BASE + (p) * SL_COUNTER_PORT_STRIDE + 4u * (q))

/* Drop reasons counted above */
#define SL_DROP_FRAME_ERR           1u
#define SL_DROP_OVERFLOW            2u
#define SL_DROP_NO_DEST             3u
#define SL_DROP_WATCHDOG            4u
#define SL_DROP_RECOVERY            5u
#define SL_DROP_QUEUE_FULL          6u
#define SL_DROP_PORT_DOWN           7u

#endif /* SL_TSN_SWITCH_REGS_H */
