/* =============================================================================
 * dmp_cluster_finder_regs.h : cluster finder register map for software
 * ============================================================================= */

#ifndef DMP_CLUSTER_FINDER_REGS_H
#define DMP_CLUSTER_FINDER_REGS_H

/* ---------------------------------------------------------------------------
 * Addresses
 * --------------------------------------------------------------------------- */
#define DMP_CF_ID                   0x00000u
#define DMP_CF_CTRL                 0x00004u
#define DMP_CF_STATUS               0x00008u
#define DMP_CF_COUNT_BASE           0x00010u
#define DMP_CF_COUNT_STRIDE         0x4u
#define DMP_CF_COUNT(f)             (DMP_CF_COUNT_BASE + DMP_CF_COUNT_STRIDE * (f))

/* ---------------------------------------------------------------------------
 * Reset values
 * --------------------------------------------------------------------------- */
#define DMP_CF_ID_VALUE             0x44434C46u
#define DMP_CF_CTRL_RESET           0x0000BF01u

/* ---------------------------------------------------------------------------
 * CTRL
 * --------------------------------------------------------------------------- */
#define DMP_CF_CTRL_ENABLE          (1u << 0)
#define DMP_CF_CTRL_TIME_WIN_SHIFT  8u
#define DMP_CF_CTRL_TIME_WIN_MASK   (0xFFu << DMP_CF_CTRL_TIME_WIN_SHIFT)
#define DMP_CF_TIME_WIN_MAX         191u

/* ---------------------------------------------------------------------------
 * STATUS
 * --------------------------------------------------------------------------- */
#define DMP_CF_STATUS_LOAD_OPEN     (1u << 0)
#define DMP_CF_STATUS_BANKS_SHIFT   4u
#define DMP_CF_STATUS_BANKS_MASK    (0x3u << DMP_CF_STATUS_BANKS_SHIFT)
#define DMP_CF_STATUS_ENCODE_BUSY   (1u << 8)
#define DMP_CF_STATUS_HDR_SHIFT     16u
#define DMP_CF_STATUS_HDR_MASK      (0x1Fu << DMP_CF_STATUS_HDR_SHIFT)

/* ---------------------------------------------------------------------------
 * Counters, index f of DMP_CF_COUNT(f)
 * --------------------------------------------------------------------------- */
#define DMP_CF_COUNT_RECORDS        0u
#define DMP_CF_COUNT_HEADERS        1u
#define DMP_CF_COUNT_CLUSTERS       2u
#define DMP_CF_COUNT_RAW_ERROR      3u
#define DMP_CF_COUNT_RAW_DISABLED   4u
#define DMP_CF_COUNT_RAW_FALLBACK   5u
#define DMP_CF_COUNT_PIECES         6u
#define DMP_CF_COUNT_LOADS_CUT      7u
#define DMP_CF_COUNT_STALLS         8u
#define DMP_CF_COUNTS               9u

/* ---------------------------------------------------------------------------
 * Output kinds and cluster word
 * --------------------------------------------------------------------------- */
#define DMP_CF_KIND_RECORD          0u
#define DMP_CF_KIND_CONTROL         1u
#define DMP_CF_KIND_CLUSTER         2u

#define DMP_CF_WORD_COLUMN_SHIFT    23u
#define DMP_CF_WORD_COLUMN_MASK     (0x1FFu << DMP_CF_WORD_COLUMN_SHIFT)
#define DMP_CF_WORD_ROW_SHIFT       15u
#define DMP_CF_WORD_ROW_MASK        (0xFFu << DMP_CF_WORD_ROW_SHIFT)
#define DMP_CF_WORD_FINE_SHIFT      7u
#define DMP_CF_WORD_FINE_MASK       (0xFFu << DMP_CF_WORD_FINE_SHIFT)
#define DMP_CF_WORD_MAP_MASK        0x7Fu

#endif
