/* =============================================================================
 * dmp_eoc_regs.h : Dampier-EOC register map for software
 * ============================================================================= */

#ifndef DMP_EOC_REGS_H
#define DMP_EOC_REGS_H

/* ---------------------------------------------------------------------------
 * Builds
 * --------------------------------------------------------------------------- */
#define DMP_SECTORS_LARGE           4u
#define DMP_SECTORS_SMALL           1u
#define DMP_LINES                   24u
#define DMP_DATA_LINES              23u
#define DMP_ERR_FIELDS              6u
#define DMP_HIST_BINS               66u

/* ---------------------------------------------------------------------------
 * Addresses
 * --------------------------------------------------------------------------- */
#define DMP_ID                      0x00000u
#define DMP_BUILD                   0x00004u
#define DMP_MODE                    0x00008u
#define DMP_BC_RST                  0x0000Cu
#define DMP_TRG_CFG                 0x00010u
#define DMP_ASM_CFG                 0x00014u
#define DMP_EXT_CFG                 0x00018u
#define DMP_INJ_CFG                 0x0001Cu
#define DMP_INJ_CTRL                0x00020u
#define DMP_INJ_STAT                0x00024u
#define DMP_CAL_CTRL                0x00028u
#define DMP_CAL_STAT                0x0002Cu

/* sector-indexed arrays: base, then stride per index */
#define DMP_CAL_RANGE_BASE          0x00030u
#define DMP_STUCK_STAT_BASE         0x00040u
#define DMP_CAL_EMPTY_BASE          0x00050u
#define DMP_SECTOR_STAT_STRIDE      0x4u

#define DMP_ERR_CNT_BASE            0x00100u
#define DMP_ERR_CNT_SECTOR_STRIDE   0x20u
#define DMP_ERR_CNT_FIELD_STRIDE    0x4u

#define DMP_CAL_OFS_BASE            0x00400u
#define DMP_CAL_OFS_SECTOR_STRIDE   0x80u
#define DMP_CAL_OFS_LINE_STRIDE     0x4u

#define DMP_CAL_HIST_BASE           0x10000u
#define DMP_CAL_HIST_SECTOR_STRIDE  0x4000u
#define DMP_CAL_HIST_LINE_STRIDE    0x200u
#define DMP_CAL_HIST_BIN_STRIDE     0x4u

#define DMP_CAL_RANGE(s)            (DMP_CAL_RANGE_BASE + DMP_SECTOR_STAT_STRIDE * (s))
#define DMP_STUCK_STAT(s)           (DMP_STUCK_STAT_BASE + DMP_SECTOR_STAT_STRIDE * (s))
#define DMP_CAL_EMPTY(s)            (DMP_CAL_EMPTY_BASE + DMP_SECTOR_STAT_STRIDE * (s))
#define DMP_ERR_CNT(s, f)           (DMP_ERR_CNT_BASE + DMP_ERR_CNT_SECTOR_STRIDE * (s) + \
                                     DMP_ERR_CNT_FIELD_STRIDE * (f))
#define DMP_CAL_OFS(s, l)           (DMP_CAL_OFS_BASE + DMP_CAL_OFS_SECTOR_STRIDE * (s) + \
                                     DMP_CAL_OFS_LINE_STRIDE * (l))
#define DMP_CAL_HIST(s, l, b)       (DMP_CAL_HIST_BASE + DMP_CAL_HIST_SECTOR_STRIDE * (s) + \
                                     DMP_CAL_HIST_LINE_STRIDE * (l) + DMP_CAL_HIST_BIN_STRIDE * (b))

/* ---------------------------------------------------------------------------
 * Reset values
 * --------------------------------------------------------------------------- */
#define DMP_ID_VALUE                0x44454F43u
#define DMP_TRG_CFG_RESET           0x00010064u
#define DMP_ASM_CFG_RESET           0x0000204Cu
#define DMP_EXT_CFG_RESET           0x03C00004u
#define DMP_INJ_CFG_RESET           0x01E00008u
#define DMP_CAL_OFS_RESET           32u

/* ---------------------------------------------------------------------------
 * Fields: shift and mask of the field in place
 * --------------------------------------------------------------------------- */
#define DMP_BUILD_SMALL_SHIFT       0u
#define DMP_BUILD_SMALL_MASK        0x00000001u
#define DMP_BUILD_SECTORS_SHIFT     4u
#define DMP_BUILD_SECTORS_MASK      0x000000F0u
#define DMP_BUILD_OUT_WIDTH_SHIFT   8u
#define DMP_BUILD_OUT_WIDTH_MASK    0x0000FF00u
#define DMP_BUILD_RING_DEPTH_SHIFT  16u
#define DMP_BUILD_RING_DEPTH_MASK   0xFFFF0000u

#define DMP_MODE_MODE_SHIFT         0u
#define DMP_MODE_MODE_MASK          0x00000003u
#define DMP_MODE_PENDING_SHIFT      8u
#define DMP_MODE_PENDING_MASK       0x00000100u
#define DMP_MODE_OFF                0u
#define DMP_MODE_STREAM             1u
#define DMP_MODE_TRIGGERED          2u

#define DMP_TRG_CFG_LATENCY_SHIFT   0u
#define DMP_TRG_CFG_LATENCY_MASK    0x000003FFu
#define DMP_TRG_CFG_WINDOW_SHIFT    16u
#define DMP_TRG_CFG_WINDOW_MASK     0x00070000u

#define DMP_ASM_CFG_WINDOW_SHIFT    0u
#define DMP_ASM_CFG_WINDOW_MASK     0x0000000Fu
#define DMP_ASM_CFG_SPREAD_SHIFT    4u
#define DMP_ASM_CFG_SPREAD_MASK     0x000000F0u
#define DMP_ASM_CFG_MERGE_DIST_SHIFT 8u
#define DMP_ASM_CFG_MERGE_DIST_MASK 0x00003F00u

#define DMP_EXT_CFG_MIN_WIDTH_SHIFT 0u
#define DMP_EXT_CFG_MIN_WIDTH_MASK  0x0000000Fu
#define DMP_EXT_CFG_STUCK_LIMIT_SHIFT 16u
#define DMP_EXT_CFG_STUCK_LIMIT_MASK 0xFFFF0000u

#define DMP_INJ_CFG_WIDTH_SHIFT     0u
#define DMP_INJ_CFG_WIDTH_MASK      0x0000FFFFu
#define DMP_INJ_CFG_PERIOD_SHIFT    16u
#define DMP_INJ_CFG_PERIOD_MASK     0xFFFF0000u

#define DMP_INJ_CTRL_START_SHIFT    0u
#define DMP_INJ_CTRL_START_MASK     0x00000001u
#define DMP_INJ_CTRL_STOP_SHIFT     1u
#define DMP_INJ_CTRL_STOP_MASK      0x00000002u
#define DMP_INJ_CTRL_COUNT_SHIFT    16u
#define DMP_INJ_CTRL_COUNT_MASK     0xFFFF0000u

#define DMP_INJ_STAT_BUSY_SHIFT     0u
#define DMP_INJ_STAT_BUSY_MASK      0x00000001u
#define DMP_INJ_STAT_DONE_SHIFT     1u
#define DMP_INJ_STAT_DONE_MASK      0x00000002u
#define DMP_INJ_STAT_SENT_SHIFT     16u
#define DMP_INJ_STAT_SENT_MASK      0xFFFF0000u

#define DMP_CAL_CTRL_START_SHIFT    0u
#define DMP_CAL_CTRL_START_MASK     0x00000001u
#define DMP_CAL_CTRL_MANUAL_SHIFT   1u
#define DMP_CAL_CTRL_MANUAL_MASK    0x00000002u
#define DMP_CAL_CTRL_PULSES_SHIFT   8u
#define DMP_CAL_CTRL_PULSES_MASK    0x0000FF00u

#define DMP_CAL_STAT_BUSY_SHIFT     0u
#define DMP_CAL_STAT_BUSY_MASK      0x00000001u
#define DMP_CAL_STAT_DONE_SHIFT     1u
#define DMP_CAL_STAT_DONE_MASK      0x00000002u
#define DMP_CAL_STAT_REFUSED_SHIFT  2u
#define DMP_CAL_STAT_REFUSED_MASK   0x00000004u
#define DMP_CAL_STAT_RANGE_SHIFT    3u
#define DMP_CAL_STAT_RANGE_MASK     0x00000008u
#define DMP_CAL_STAT_EMPTY_SHIFT    4u
#define DMP_CAL_STAT_EMPTY_MASK     0x00000010u
#define DMP_CAL_STAT_SKIPS_SHIFT    16u
#define DMP_CAL_STAT_SKIPS_MASK     0xFFFF0000u

#define DMP_CAL_RANGE_LINES_SHIFT   1u
#define DMP_CAL_RANGE_LINES_MASK    0x00FFFFFEu
#define DMP_STUCK_STAT_LINES_SHIFT  0u
#define DMP_STUCK_STAT_LINES_MASK   0x00FFFFFFu
#define DMP_CAL_EMPTY_LINES_SHIFT   1u
#define DMP_CAL_EMPTY_LINES_MASK    0x00FFFFFEu

#define DMP_CAL_OFS_OFFSET_SHIFT    0u
#define DMP_CAL_OFS_OFFSET_MASK     0x0000003Fu
#define DMP_CAL_HIST_COUNT_SHIFT    0u
#define DMP_CAL_HIST_COUNT_MASK     0x000000FFu

/* ERR_CNT field index f */
#define DMP_ERR_MERGED              0u
#define DMP_ERR_PARITY              1u
#define DMP_ERR_OVERFLOW            2u
#define DMP_ERR_STUCK               3u
#define DMP_ERR_LATE                4u
#define DMP_ERR_LOST                5u

/* CAL_HIST bin index b */
#define DMP_HIST_CENTER             31u
#define DMP_HIST_EARLY              64u
#define DMP_HIST_LATE               65u

#endif /* DMP_EOC_REGS_H */
