/* =============================================================================
 * dmp_concentrator_regs.h : concentrator register map and word formats
 * ============================================================================= */

#ifndef DMP_CONCENTRATOR_REGS_H
#define DMP_CONCENTRATOR_REGS_H

/* ---------------------------------------------------------------------------
 * Addresses
 * --------------------------------------------------------------------------- */
#define DMP_MC_ID                      0x00000u
#define DMP_MC_CTRL                    0x00004u
#define DMP_MC_WINDOW                  0x00008u
#define DMP_MC_IDLE_CLOSE              0x0000Cu
#define DMP_MC_EVENT_TIMEOUT           0x00010u
#define DMP_MC_FRAME_MAX               0x00014u
#define DMP_MC_FLUSH                   0x00018u
#define DMP_MC_LINK_WINDOW             0x0001Cu
#define DMP_MC_REPLAY_TIMEOUT          0x00020u
#define DMP_MC_REPLAY_LIMIT            0x00024u
#define DMP_MC_RESTART_QUIET           0x00028u
#define DMP_MC_STATUS                  0x0002Cu
#define DMP_MC_LINK_COUNT_BASE         0x00080u
#define DMP_MC_LINK_COUNT(f)           (DMP_MC_LINK_COUNT_BASE + 0x4u * (f))
#define DMP_MC_CHIP_COUNT_BASE         0x00100u
#define DMP_MC_CHIP_COUNT(c, f)        (DMP_MC_CHIP_COUNT_BASE + 0x40u * (c) + 0x4u * (f))

/* ---------------------------------------------------------------------------
 * Reset values
 * --------------------------------------------------------------------------- */
#define DMP_MC_ID_VALUE                0x444D4443u
#define DMP_MC_CTRL_RESET              0x0000FF00u
#define DMP_MC_WINDOW_RESET            3u
#define DMP_MC_IDLE_CLOSE_RESET        16u
#define DMP_MC_EVENT_TIMEOUT_RESET     9600u
#define DMP_MC_FRAME_MAX_RESET         30u
#define DMP_MC_FLUSH_RESET             16u
#define DMP_MC_LINK_WINDOW_RESET       32u
#define DMP_MC_REPLAY_TIMEOUT_RESET    2000u
#define DMP_MC_REPLAY_LIMIT_RESET      8u
#define DMP_MC_RESTART_QUIET_RESET     2048u

/* ---------------------------------------------------------------------------
 * Fields and limits
 * --------------------------------------------------------------------------- */
#define DMP_MC_CTRL_ENABLE             (1u << 0)
#define DMP_MC_CTRL_CHIP_EN_SHIFT      8u
#define DMP_MC_CTRL_CHIP_EN_MASK       (0xFFu << DMP_MC_CTRL_CHIP_EN_SHIFT)
#define DMP_MC_WINDOW_MAX              4u
#define DMP_MC_EVENT_TIMEOUT_MAX       32767u
#define DMP_MC_FRAME_MAX_MAX           30u
#define DMP_MC_LINK_WINDOW_MAX         63u

#define DMP_MC_STATUS_LINK_FAIL        (1u << 0)
#define DMP_MC_STATUS_LINK_UP          (1u << 1)
#define DMP_MC_STATUS_TRIG_LEVEL_SHIFT 8u
#define DMP_MC_STATUS_TRIG_LEVEL_MASK  (0x7Fu << DMP_MC_STATUS_TRIG_LEVEL_SHIFT)
#define DMP_MC_STATUS_UNACKED_SHIFT    16u
#define DMP_MC_STATUS_UNACKED_MASK     (0x3Fu << DMP_MC_STATUS_UNACKED_SHIFT)
#define DMP_MC_STATUS_LOCKED_SHIFT     24u
#define DMP_MC_STATUS_LOCKED_MASK      (0xFFu << DMP_MC_STATUS_LOCKED_SHIFT)

/* ---------------------------------------------------------------------------
 * Counters, index f
 * --------------------------------------------------------------------------- */
#define DMP_MC_LINK_FRAMES             0u
#define DMP_MC_LINK_REPLAYS            1u
#define DMP_MC_LINK_NAKS               2u
#define DMP_MC_LINK_TIMEOUTS           3u
#define DMP_MC_LINK_BAD_RETURNS        4u
#define DMP_MC_LINK_IGNORED            5u
#define DMP_MC_LINK_TRIG_LOST          6u
#define DMP_MC_LINK_COUNTERS           7u

#define DMP_MC_CHIP_FRAGMENTS          0u
#define DMP_MC_CHIP_STALE              1u
#define DMP_MC_CHIP_MISSING            2u
#define DMP_MC_CHIP_LATE               3u
#define DMP_MC_CHIP_TRUNCATED          4u
#define DMP_MC_CHIP_FORMAT             5u
#define DMP_MC_CHIP_DECODE             6u
#define DMP_MC_CHIP_RATE               7u
#define DMP_MC_CHIP_RESYNC             8u
#define DMP_MC_CHIP_PROTOCOL           9u
#define DMP_MC_CHIP_COUNTERS           10u

/* ---------------------------------------------------------------------------
 * Payload words
 * --------------------------------------------------------------------------- */
#define DMP_MC_EVENT_MARKER            0xEu
#define DMP_MC_CHIP_MARKER             0xCu
#define DMP_MC_MARKER_SHIFT            28u

#define DMP_MC_EVENT_TRIG_ID_SHIFT     20u
#define DMP_MC_EVENT_TRIG_ID_MASK      (0xFFu << DMP_MC_EVENT_TRIG_ID_SHIFT)
#define DMP_MC_EVENT_TRIG_LOST         (1u << 19)
#define DMP_MC_EVENT_EMPTY_SHIFT       11u
#define DMP_MC_EVENT_EMPTY_MASK        (0xFFu << DMP_MC_EVENT_EMPTY_SHIFT)
#define DMP_MC_EVENT_BLOCKS_MASK       0xFu

#define DMP_MC_CHIP_INDEX_SHIFT        25u
#define DMP_MC_CHIP_INDEX_MASK         (0x7u << DMP_MC_CHIP_INDEX_SHIFT)
#define DMP_MC_CHIP_FLAGS_SHIFT        16u
#define DMP_MC_CHIP_FLAGS_MASK         (0x1FFu << DMP_MC_CHIP_FLAGS_SHIFT)
#define DMP_MC_CHIP_BCID_SHIFT         4u
#define DMP_MC_CHIP_BCID_MASK          (0xFFFu << DMP_MC_CHIP_BCID_SHIFT)
#define DMP_MC_CHIP_CROSSINGS_SHIFT    1u
#define DMP_MC_CHIP_CROSSINGS_MASK     (0x7u << DMP_MC_CHIP_CROSSINGS_SHIFT)

#define DMP_MC_FLAG_STALE              (1u << 0)
#define DMP_MC_FLAG_MISSING            (1u << 1)
#define DMP_MC_FLAG_LATE               (1u << 2)
#define DMP_MC_FLAG_LINK               (1u << 3)
#define DMP_MC_FLAG_TRUNCATED          (1u << 4)
#define DMP_MC_FLAG_BCID               (1u << 5)
#define DMP_MC_FLAG_FORMAT             (1u << 6)
#define DMP_MC_FLAG_CORRUPT            (1u << 7)
#define DMP_MC_FLAG_CHIP_TIMEOUT       (1u << 8)

/* ---------------------------------------------------------------------------
 * Frames and return words
 * --------------------------------------------------------------------------- */
#define DMP_MC_FRAME_MARKER            0xAu
#define DMP_MC_FRAME_RESTART           (1u << 27)
#define DMP_MC_FRAME_LENGTH_SHIFT      8u
#define DMP_MC_FRAME_LENGTH_MASK       (0x1Fu << DMP_MC_FRAME_LENGTH_SHIFT)
#define DMP_MC_FRAME_SEQ_MASK          0xFFu
#define DMP_MC_CRC32_POLY              0x04C11DB7u
#define DMP_MC_CRC32_INIT              0xFFFFFFFFu

#define DMP_MC_RET_TYPE_SHIFT          30u
#define DMP_MC_RET_ACK                 0u
#define DMP_MC_RET_NAK                 1u
#define DMP_MC_RET_RESTART_ACK         2u
#define DMP_MC_RET_SEQ_SHIFT           8u
#define DMP_MC_RET_SEQ_MASK            (0xFFu << DMP_MC_RET_SEQ_SHIFT)
#define DMP_MC_RET_CRC_MASK            0xFFu
#define DMP_MC_CRC8_POLY               0x07u

#endif
