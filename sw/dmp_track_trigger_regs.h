/* =============================================================================
 * dmp_track_trigger_regs.h : track trigger register map for software
 * ============================================================================= */

#ifndef DMP_TRACK_TRIGGER_REGS_H
#define DMP_TRACK_TRIGGER_REGS_H

/* ---------------------------------------------------------------------------
 * Addresses
 * --------------------------------------------------------------------------- */
#define DMP_TT_ID                      0x00000u
#define DMP_TT_CTRL                    0x00004u
#define DMP_TT_COINC                   0x00008u
#define DMP_TT_TRIG_DELAY              0x0000Cu
#define DMP_TT_DEADTIME                0x00010u
#define DMP_TT_TRIG_FORCE              0x00014u
#define DMP_TT_BC_RST                  0x00018u
#define DMP_TT_STATUS                  0x0001Cu
#define DMP_TT_TRIG_COUNT_BASE         0x00040u
#define DMP_TT_TRIG_COUNT(f)           (DMP_TT_TRIG_COUNT_BASE + 0x4u * (f))
#define DMP_TT_PLANE_BASE              0x00100u
#define DMP_TT_PLANE_STRIDE            0x40u
#define DMP_TT_PLANE(p)                (DMP_TT_PLANE_BASE + DMP_TT_PLANE_STRIDE * (p))
#define DMP_TT_OFS_COL(p)              (DMP_TT_PLANE(p) + 0x00u)
#define DMP_TT_OFS_ROW(p)              (DMP_TT_PLANE(p) + 0x04u)
#define DMP_TT_OFS_BC(p)               (DMP_TT_PLANE(p) + 0x08u)
#define DMP_TT_PLANE_COUNT(p, f)       (DMP_TT_PLANE(p) + 0x10u + 0x4u * (f))
#define DMP_TT_PLANES_MAX              8u

/* ---------------------------------------------------------------------------
 * Reset values, six planes
 * --------------------------------------------------------------------------- */
#define DMP_TT_ID_VALUE                0x44545447u
#define DMP_TT_CTRL_RESET              0x00003F00u
#define DMP_TT_COINC_RESET             0x00021106u
#define DMP_TT_TRIG_DELAY_RESET        40u
#define DMP_TT_DEADTIME_RESET          1u

/* ---------------------------------------------------------------------------
 * CTRL
 * --------------------------------------------------------------------------- */
#define DMP_TT_CTRL_ENABLE             (1u << 0)
#define DMP_TT_CTRL_USE_ERROR          (1u << 1)
#define DMP_TT_CTRL_ID_CLEAR           (1u << 2)
#define DMP_TT_CTRL_PLANE_EN_SHIFT     8u
#define DMP_TT_CTRL_PLANE_EN_MASK      (0xFFu << DMP_TT_CTRL_PLANE_EN_SHIFT)

/* ---------------------------------------------------------------------------
 * COINC
 * --------------------------------------------------------------------------- */
#define DMP_TT_COINC_MIN_PLANES_SHIFT  0u
#define DMP_TT_COINC_MIN_PLANES_MASK   (0xFu << DMP_TT_COINC_MIN_PLANES_SHIFT)
#define DMP_TT_COINC_ROAD_X_SHIFT      8u
#define DMP_TT_COINC_ROAD_X_MASK       (0x3u << DMP_TT_COINC_ROAD_X_SHIFT)
#define DMP_TT_COINC_ROAD_Y_SHIFT      12u
#define DMP_TT_COINC_ROAD_Y_MASK       (0x3u << DMP_TT_COINC_ROAD_Y_SHIFT)
#define DMP_TT_COINC_WINDOW_SHIFT      16u
#define DMP_TT_COINC_WINDOW_MASK       (0x3u << DMP_TT_COINC_WINDOW_SHIFT)
#define DMP_TT_ROAD_MAX                2u
#define DMP_TT_WINDOW_MAX              2u

/* ---------------------------------------------------------------------------
 * TRIG_DELAY, DEADTIME and the plane offsets
 * --------------------------------------------------------------------------- */
#define DMP_TT_TRIG_DELAY_MIN          2u
#define DMP_TT_TRIG_DELAY_MAX          96u
#define DMP_TT_DEADTIME_MASK           0xFFu
#define DMP_TT_OFS_COL_MASK            0x3FFu
#define DMP_TT_OFS_ROW_MASK            0x1FFu
#define DMP_TT_OFS_BC_MASK             0x3Fu

/* ---------------------------------------------------------------------------
 * STATUS
 * --------------------------------------------------------------------------- */
#define DMP_TT_STATUS_LOCKED_SHIFT     0u
#define DMP_TT_STATUS_LOCKED_MASK      (0xFFu << DMP_TT_STATUS_LOCKED_SHIFT)
#define DMP_TT_STATUS_HOLD             (1u << 8)
#define DMP_TT_STATUS_FIFO_SHIFT       16u
#define DMP_TT_STATUS_FIFO_MASK        (0x1Fu << DMP_TT_STATUS_FIFO_SHIFT)

/* ---------------------------------------------------------------------------
 * Trigger counters, index f of DMP_TT_TRIG_COUNT(f)
 * --------------------------------------------------------------------------- */
#define DMP_TT_TRIG_POSITIVE           0u
#define DMP_TT_TRIG_ISSUED             1u
#define DMP_TT_TRIG_FORCED             2u
#define DMP_TT_TRIG_VETOED             3u
#define DMP_TT_TRIG_SUPPRESSED         4u
#define DMP_TT_TRIG_RECORDS_LOST       5u
#define DMP_TT_TRIG_COUNTERS           6u

/* ---------------------------------------------------------------------------
 * Plane counters, index f of DMP_TT_PLANE_COUNT(p, f)
 * --------------------------------------------------------------------------- */
#define DMP_TT_PLANE_HEADERS           0u
#define DMP_TT_PLANE_RECORDS           1u
#define DMP_TT_PLANE_LATE_RECORDS      2u
#define DMP_TT_PLANE_LATE_MAPS         3u
#define DMP_TT_PLANE_SPAN_MAPS         4u
#define DMP_TT_PLANE_PROTOCOL          5u
#define DMP_TT_PLANE_DECODE            6u
#define DMP_TT_PLANE_RATE              7u
#define DMP_TT_PLANE_RESYNC            8u
#define DMP_TT_PLANE_FLAGGED           9u
#define DMP_TT_PLANE_COUNTERS          10u

/* ---------------------------------------------------------------------------
 * Trigger record
 * --------------------------------------------------------------------------- */
#define DMP_TT_REC_FIRST               (1u << 31)
#define DMP_TT_REC_FORCED              (1u << 30)
#define DMP_TT_REC_LOST                (1u << 29)
#define DMP_TT_REC_TRIG_ID_SHIFT       20u
#define DMP_TT_REC_TRIG_ID_MASK        (0xFFu << DMP_TT_REC_TRIG_ID_SHIFT)
#define DMP_TT_REC_BCID_SHIFT          8u
#define DMP_TT_REC_BCID_MASK           (0xFFFu << DMP_TT_REC_BCID_SHIFT)
#define DMP_TT_REC_MASK_SHIFT          23u
#define DMP_TT_REC_MASK_MASK           (0xFFu << DMP_TT_REC_MASK_SHIFT)
#define DMP_TT_REC_COUNT_SHIFT         15u
#define DMP_TT_REC_COUNT_MASK          (0xFFu << DMP_TT_REC_COUNT_SHIFT)
#define DMP_TT_REC_BIN_ROW_SHIFT       5u
#define DMP_TT_REC_BIN_ROW_MASK        (0xFu << DMP_TT_REC_BIN_ROW_SHIFT)
#define DMP_TT_REC_BIN_COL_SHIFT       0u
#define DMP_TT_REC_BIN_COL_MASK        (0x1Fu << DMP_TT_REC_BIN_COL_SHIFT)

#endif
