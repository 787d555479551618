/* =============================================================================
 * regs_check.c : compile-time checks of the register header
 * ============================================================================= */

#include "dmp_eoc_regs.h"

_Static_assert(DMP_CAL_STAT == 0x0002Cu, "CAL_STAT address");
_Static_assert(DMP_CAL_EMPTY(3) == 0x0005Cu, "CAL_EMPTY stride");
_Static_assert(DMP_ERR_CNT(3, DMP_ERR_LOST) == 0x00174u, "ERR_CNT strides");
_Static_assert(DMP_CAL_OFS(3, 23) == 0x005DCu, "CAL_OFS strides");
_Static_assert(DMP_CAL_HIST(3, 23, DMP_HIST_LATE) == 0x1EF04u, "CAL_HIST strides");
_Static_assert(DMP_CAL_HIST(0, 1, 0) == 0x10200u, "first CAL_HIST word");
_Static_assert((DMP_INJ_CFG_RESET & DMP_INJ_CFG_PERIOD_MASK) >> DMP_INJ_CFG_PERIOD_SHIFT == 480u,
               "INJ_CFG period reset");
_Static_assert((DMP_CAL_CTRL_PULSES_MASK >> DMP_CAL_CTRL_PULSES_SHIFT) == 255u, "PULSES width");

#include "dmp_cluster_finder_regs.h"

_Static_assert(DMP_CF_COUNT(DMP_CF_COUNT_STALLS) == 0x00030u, "cluster finder COUNT stride");
_Static_assert((DMP_CF_CTRL_RESET & DMP_CF_CTRL_TIME_WIN_MASK) >> DMP_CF_CTRL_TIME_WIN_SHIFT ==
                   DMP_CF_TIME_WIN_MAX,
               "cluster finder TIME_WIN reset");
_Static_assert((0x0A0A1904u & DMP_CF_WORD_COLUMN_MASK) >> DMP_CF_WORD_COLUMN_SHIFT == 20u,
               "cluster word COLUMN");

#include "dmp_concentrator_regs.h"

_Static_assert(DMP_MC_CHIP_COUNT(7, DMP_MC_CHIP_PROTOCOL) == 0x002E4u,
               "concentrator CHIP_COUNT strides");
_Static_assert(DMP_MC_LINK_COUNT(DMP_MC_LINK_TRIG_LOST) == 0x00098u, "concentrator LINK_COUNT stride");
_Static_assert((DMP_MC_CTRL_RESET & DMP_MC_CTRL_CHIP_EN_MASK) >> DMP_MC_CTRL_CHIP_EN_SHIFT == 0xFFu,
               "concentrator CHIP_EN reset");
_Static_assert(DMP_MC_CHIP_COUNT(0, DMP_MC_CHIP_COUNTERS) <= DMP_MC_CHIP_COUNT(1, 0),
               "concentrator chip counters fit their stride");

#include "dmp_track_trigger_regs.h"

_Static_assert(DMP_TT_PLANE_COUNT(7, DMP_TT_PLANE_FLAGGED) == 0x002F4u, "track trigger PLANE_COUNT strides");
_Static_assert(DMP_TT_TRIG_COUNT(DMP_TT_TRIG_RECORDS_LOST) == 0x00054u, "track trigger TRIG_COUNT stride");
_Static_assert(DMP_TT_PLANE_COUNT(0, DMP_TT_PLANE_COUNTERS) <= DMP_TT_PLANE(1),
               "track trigger plane counters fit their stride");
_Static_assert((DMP_TT_COINC_RESET & DMP_TT_COINC_WINDOW_MASK) >> DMP_TT_COINC_WINDOW_SHIFT == 2u,
               "track trigger WINDOW reset");
_Static_assert((DMP_TT_COINC_RESET & DMP_TT_COINC_MIN_PLANES_MASK) == 6u, "track trigger MIN_PLANES reset");
