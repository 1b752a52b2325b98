/* ==========================================================================
 * mvp_pcu_regs.h : Murnavo-PCU register offsets and fields
 * ========================================================================== */
#ifndef MVP_PCU_REGS_H
#define MVP_PCU_REGS_H

#include <stdint.h>

/*
 * Offsets are bytes from the block base. Every access is a full 32-bit word,
 * because a partial write fails with PSLVERR. Reads take one wait state.
 *
 * Access types: RO read-only, RW, W1C write one to clear, W1S write one to
 * set (reads the pending state), WO write-only pulse (reads zero).
 *
 * PSLVERR is returned, and nothing changes, for an unmapped offset, a write
 * to an RO register, a partial write, a write blocked by CTRL.LOCK and a
 * write to the shadow of a group whose commit is pending. Registers of a
 * feature left out of the build (see ID) read zero and ignore writes.
 */

/* --------------------------------------------------------------------------
 * Field helpers
 * -------------------------------------------------------------------------- */
#define MVP_FIELD_GET(reg, name) (((reg) & name##_MASK) >> name##_SHIFT)
#define MVP_FIELD_PUT(name, value) (((uint32_t)(value) << name##_SHIFT) & name##_MASK)

/* --------------------------------------------------------------------------
 * Global registers
 * -------------------------------------------------------------------------- */
#define MVP_ID                0x000u /* RO  */
#define MVP_CTRL              0x004u /* RW, LOCK is set only */
#define MVP_COMMIT            0x008u /* W1S */
#define MVP_PERIOD            0x00Cu /* RW  */
#define MVP_STATUS            0x010u /* W1C */
#define MVP_IRQ_EN            0x014u /* RW  */
#define MVP_COUNTER_CLEAR     0x018u /* WO  */
#define MVP_TIME              0x01Cu /* RO  */
#define MVP_DVFS_TIMEOUT      0x020u /* RW  */
#define MVP_RAIL_STATUS       0x024u /* RO  */
#define MVP_THROTTLE_CFG      0x028u /* RW  */
#define MVP_TELEM_CFG         0x02Cu /* RW  */
#define MVP_THERMAL_CFG       0x030u /* RW  */
#define MVP_LEAK_L0           0x034u /* RW  */
#define MVP_LEAK_COEF         0x038u /* RW  */
#define MVP_LEAK_REF          0x03Cu /* RW  */
#define MVP_WINDOW_CFG        0x040u /* RW  */
#define MVP_VREG_TIMEOUT      0x044u /* RW, CORE_RAIL_EN only */
#define MVP_VREG_FAULT        0x048u /* W1C, CORE_RAIL_EN only, writable under LOCK */

#define MVP_PKG_POWER         0x080u /* RO  */
#define MVP_PKG_CURRENT       0x084u /* RO, CURRENT_LIMIT_EN or CORE_RAIL_EN */
#define MVP_SHORT_AVG         0x088u /* RO  */
#define MVP_LONG_AVG          0x08Cu /* RO  */
#define MVP_ENERGY_LO         0x090u /* RO, captures the high half */
#define MVP_ENERGY_HI         0x094u /* RO, high half of the last ENERGY_LO read */
#define MVP_BUDGET            0x098u /* RO  */
#define MVP_GRANTED_SUM       0x09Cu /* RO  */
#define MVP_MIN_FEASIBLE      0x0A0u /* RO  */
#define MVP_CAP_STATUS        0x0A4u /* RO  */
#define MVP_MAX_TEMP          0x0A8u /* RO  */
#define MVP_INTERVAL_STATUS   0x0ACu /* RO  */

/* Shadow groups: write the shadow, then set the group's COMMIT bit */
#define MVP_LIMIT_SHADOW(i)   (0x100u + 4u * (uint32_t)(i)) /* RW, i < 12 */
#define MVP_LIMIT_ACTIVE(i)   (0x140u + 4u * (uint32_t)(i)) /* RO, i < 12 */
#define MVP_VF_SHADOW(i)      (0x200u + 4u * (uint32_t)(i)) /* RW, i < 16 */
#define MVP_VF_CFG_SHADOW     0x240u                        /* RW  */
#define MVP_VF_ACTIVE(i)      (0x280u + 4u * (uint32_t)(i)) /* RO, i < 16 */
#define MVP_VF_CFG_ACTIVE     0x2C0u                        /* RO  */
#define MVP_WEIGHT_SHADOW(e)  (0x300u + 4u * (uint32_t)(e)) /* RW, e < 24 */
#define MVP_WEIGHT_ACTIVE(e)  (0x380u + 4u * (uint32_t)(e)) /* RO, e < 24 */

#define MVP_LIMIT_WORDS       12u
#define MVP_VF_WORDS          16u
#define MVP_NUM_RATIOS        64u
#define MVP_NUM_EVENTS        24u

/* Limit group word indices */
#define MVP_LIM_SHORT_LIMIT     0u
#define MVP_LIM_LONG_LIMIT      1u
#define MVP_LIM_THERMAL_LIMIT   2u
#define MVP_LIM_PEAK_CURRENT    3u /* CURRENT_LIMIT_EN only */
#define MVP_LIM_CURRENT_HYST    4u /* CURRENT_LIMIT_EN only */
#define MVP_LIM_BUDGET_MAX      5u
#define MVP_LIM_SHORT_GAIN      6u
#define MVP_LIM_LONG_GAIN       7u
#define MVP_LIM_THERMAL_GAIN    8u
#define MVP_LIM_SHORT_MARGIN    9u
#define MVP_LIM_LONG_MARGIN    10u
#define MVP_LIM_THERMAL_MARGIN 11u

/* --------------------------------------------------------------------------
 * Per-core registers, for cores below ID.NUM_CORES
 * -------------------------------------------------------------------------- */
#define MVP_CORE_BASE         0x800u
#define MVP_CORE_STRIDE       0x080u
#define MVP_CORE_REG(c, off)  (MVP_CORE_BASE + MVP_CORE_STRIDE * (uint32_t)(c) + (off))

#define MVP_DROOP_CFG         0x00u /* RW  */
#define MVP_DROOP_CAL         0x04u /* RW  */
#define MVP_CORE_REQ          0x08u /* RW  */
#define MVP_SENSOR_STATUS     0x10u /* RO  */
#define MVP_SENSOR_FLAGS      0x14u /* W1C */
#define MVP_DVFS_STATUS       0x18u /* RO  */
#define MVP_THROTTLE_STATUS   0x1Cu /* RO  */
#define MVP_DROOP_COUNT1      0x20u /* RO  */
#define MVP_DROOP_COUNT2      0x24u /* RO  */
#define MVP_RES_DROOP         0x28u /* RO, RESIDENCY_EN only */
#define MVP_RES_CURRENT       0x2Cu /* RO, RESIDENCY_EN and CURRENT_LIMIT_EN */
#define MVP_RES_THERMAL       0x30u /* RO, RESIDENCY_EN only */
#define MVP_RES_CAP           0x34u /* RO, RESIDENCY_EN only */
#define MVP_TEMP_STATUS       0x38u /* RO  */
#define MVP_SNAP_STATUS       0x3Cu /* RO  */
#define MVP_ACT_SUM_LO        0x40u /* RO  */
#define MVP_ACT_SUM_HI        0x44u /* RO  */
#define MVP_DYN_POWER         0x48u /* RO  */
#define MVP_LEAK_POWER        0x4Cu /* RO  */
#define MVP_ALLOC_STATUS      0x50u /* RO  */
#define MVP_VREG_STATUS       0x54u /* RO, CORE_RAIL_EN only */
#define MVP_CURRENT           0x58u /* RO, CORE_RAIL_EN only */

/* --------------------------------------------------------------------------
 * Global fields
 * -------------------------------------------------------------------------- */
/* ID */
#define MVP_ID_MAGIC_MASK                0xFFFF0000u
#define MVP_ID_MAGIC_SHIFT               16
#define MVP_ID_MAGIC_VALUE               0x4D56u
#define MVP_ID_VERSION_MASK              0x0000F000u
#define MVP_ID_VERSION_SHIFT             12
#define MVP_ID_VERSION_VALUE             0x2u
#define MVP_ID_CORE_RAIL_EN_MASK         0x00000400u
#define MVP_ID_CORE_RAIL_EN_SHIFT        10
#define MVP_ID_RESIDENCY_EN_MASK         0x00000200u
#define MVP_ID_RESIDENCY_EN_SHIFT        9
#define MVP_ID_CURRENT_LIMIT_EN_MASK     0x00000100u
#define MVP_ID_CURRENT_LIMIT_EN_SHIFT    8
#define MVP_ID_NUM_CORES_MASK            0x0000001Fu
#define MVP_ID_NUM_CORES_SHIFT           0

/* CTRL; LOCK holds until reset and then blocks writes to CTRL, COMMIT and
 * every RW register, while W1C registers and COUNTER_CLEAR stay writable */
#define MVP_CTRL_LOCK_MASK               0x00000001u
#define MVP_CTRL_LOCK_SHIFT              0
#define MVP_CTRL_AUTO_MODE_MASK          0x00000002u
#define MVP_CTRL_AUTO_MODE_SHIFT         1
#define MVP_CTRL_RESET                   0x00000000u

/* COMMIT; a bit reads one until its group is adopted. A V/F commit that
 * fails the table check reads zero and sets STATUS.VF_TABLE_ERR. The check
 * also compares ratio 0 of the shadow and the active table, so a table that
 * passes on its own can still be refused against the active one. */
#define MVP_COMMIT_VF_MASK               0x00000001u
#define MVP_COMMIT_VF_SHIFT              0
#define MVP_COMMIT_WEIGHTS_MASK          0x00000002u
#define MVP_COMMIT_WEIGHTS_SHIFT         1
#define MVP_COMMIT_LIMITS_MASK           0x00000004u
#define MVP_COMMIT_LIMITS_SHIFT          2
#define MVP_COMMIT_RESET                 0x00000000u

/* PERIOD */
#define MVP_PERIOD_PERIOD_M1_MASK        0x000000FFu
#define MVP_PERIOD_PERIOD_M1_SHIFT       0
#define MVP_PERIOD_RESET                 0x00000007u

/* STATUS and IRQ_EN, one bit each */
#define MVP_ST_VF_TABLE_ERR              (1u << 0)
#define MVP_ST_REG_FAULT                 (1u << 1)
#define MVP_ST_CLK_FAULT                 (1u << 2)
#define MVP_ST_DROOP                     (1u << 3)
#define MVP_ST_SENSOR                    (1u << 4)
#define MVP_ST_HOT                       (1u << 5)
#define MVP_ST_CRITICAL                  (1u << 6)
#define MVP_ST_STALE                     (1u << 7)
#define MVP_ST_FLOOR_CONFLICT            (1u << 8)
#define MVP_ST_CURRENT                   (1u << 9) /* CURRENT_LIMIT_EN only */
#define MVP_ST_CAP                       (1u << 10)
#define MVP_ST_CORE_FAULT                (1u << 11) /* CORE_RAIL_EN only */
#define MVP_ST_ALL_MASK                  0x000007FFu /* without CORE_RAIL_EN */
#define MVP_ST_ALL_MASK_CORE_RAIL        0x00000FFFu /* with CORE_RAIL_EN */
#define MVP_STATUS_RESET                 0x00000000u
#define MVP_IRQ_EN_RESET                 0x00000000u

/* COUNTER_CLEAR */
#define MVP_COUNTER_CLEAR_DROOP_COUNTS   (1u << 0)
#define MVP_COUNTER_CLEAR_RESIDENCY      (1u << 1)

/* TIME */
#define MVP_TIME_PERIOD_INDEX_MASK       0x000000FFu
#define MVP_TIME_PERIOD_INDEX_SHIFT      0
#define MVP_TIME_INTERVAL_COUNT_MASK     0xFFFF0000u
#define MVP_TIME_INTERVAL_COUNT_SHIFT    16
#define MVP_TIME_RESET                   0x00000000u

/* DVFS_TIMEOUT, cycles, zero disables */
#define MVP_DVFS_TIMEOUT_REG_MASK        0x0000FFFFu
#define MVP_DVFS_TIMEOUT_REG_SHIFT       0
#define MVP_DVFS_TIMEOUT_CLK_MASK        0xFFFF0000u
#define MVP_DVFS_TIMEOUT_CLK_SHIFT       16
#define MVP_DVFS_TIMEOUT_RESET           0x04002000u

/* RAIL_STATUS */
#define MVP_RAIL_STATUS_ACK_CODE_MASK    0x000000FFu
#define MVP_RAIL_STATUS_ACK_CODE_SHIFT   0
#define MVP_RAIL_STATUS_REQ_CODE_MASK    0x0000FF00u
#define MVP_RAIL_STATUS_REQ_CODE_SHIFT   8
#define MVP_RAIL_STATUS_TARGET_CODE_MASK 0x00FF0000u
#define MVP_RAIL_STATUS_TARGET_CODE_SHIFT 16
#define MVP_RAIL_STATUS_PENDING_MASK     0x01000000u
#define MVP_RAIL_STATUS_PENDING_SHIFT    24
#define MVP_RAIL_STATUS_BOOT_DONE_MASK   0x02000000u
#define MVP_RAIL_STATUS_BOOT_DONE_SHIFT  25
#define MVP_RAIL_STATUS_ADOPTING_MASK    0x04000000u
#define MVP_RAIL_STATUS_ADOPTING_SHIFT   26
#define MVP_RAIL_STATUS_RESET            0x00787878u /* without CORE_RAIL_EN */
#define MVP_RAIL_STATUS_RESET_CORE_RAIL  0x00808080u /* with CORE_RAIL_EN */

/* THROTTLE_CFG; CURRENT_LEVEL reads zero and ignores writes without
 * CURRENT_LIMIT_EN, and the register then resets to 0x00000010 */
#define MVP_THROTTLE_CFG_DWELL_MASK          0x000000FFu
#define MVP_THROTTLE_CFG_DWELL_SHIFT         0
#define MVP_THROTTLE_CFG_CURRENT_LEVEL_MASK  0x00000700u
#define MVP_THROTTLE_CFG_CURRENT_LEVEL_SHIFT 8
#define MVP_THROTTLE_CFG_RESET               0x00000410u

/* TELEM_CFG */
#define MVP_TELEM_CFG_FIRST_BEAT_TIMEOUT_MASK  0x0000003Fu
#define MVP_TELEM_CFG_FIRST_BEAT_TIMEOUT_SHIFT 0
#define MVP_TELEM_CFG_STALL_LIMIT_MASK         0x00003F00u
#define MVP_TELEM_CFG_STALL_LIMIT_SHIFT        8
#define MVP_TELEM_CFG_TEMP_FILTER_SHIFT_MASK   0x00070000u
#define MVP_TELEM_CFG_TEMP_FILTER_SHIFT_SHIFT  16
#define MVP_TELEM_CFG_RESET                    0x00020830u

/* THERMAL_CFG */
#define MVP_THERMAL_CFG_HOT_MASK           0x000000FFu
#define MVP_THERMAL_CFG_HOT_SHIFT          0
#define MVP_THERMAL_CFG_CRITICAL_MASK      0x0000FF00u
#define MVP_THERMAL_CFG_CRITICAL_SHIFT     8
#define MVP_THERMAL_CFG_HOT_THROTTLE_MASK  0x00070000u
#define MVP_THERMAL_CFG_HOT_THROTTLE_SHIFT 16
#define MVP_THERMAL_CFG_HOT_HYST_MASK      0x0F000000u
#define MVP_THERMAL_CFG_HOT_HYST_SHIFT     24
#define MVP_THERMAL_CFG_RESET              0x02049B8Cu

/* LEAK_L0, LEAK_COEF, LEAK_REF */
#define MVP_LEAK_L0_L0_MASK              0x000FFFFFu
#define MVP_LEAK_L0_L0_SHIFT             0
#define MVP_LEAK_COEF_COEF_T_MASK        0x0000FFFFu
#define MVP_LEAK_COEF_COEF_T_SHIFT       0
#define MVP_LEAK_COEF_COEF_V_MASK        0xFFFF0000u
#define MVP_LEAK_COEF_COEF_V_SHIFT       16
#define MVP_LEAK_REF_T0_MASK             0x000000FFu
#define MVP_LEAK_REF_T0_SHIFT            0
#define MVP_LEAK_REF_V0_MASK             0x0000FF00u
#define MVP_LEAK_REF_V0_SHIFT            8
#define MVP_LEAK_L0_RESET                0x00000200u
#define MVP_LEAK_COEF_RESET              0x00000000u
#define MVP_LEAK_REF_RESET               0x0000B441u

/* WINDOW_CFG */
#define MVP_WINDOW_CFG_SHORT_SHIFT_MASK  0x0000001Fu
#define MVP_WINDOW_CFG_SHORT_SHIFT_SHIFT 0
#define MVP_WINDOW_CFG_LONG_SHIFT_MASK   0x00001F00u
#define MVP_WINDOW_CFG_LONG_SHIFT_SHIFT  8
#define MVP_WINDOW_CFG_POWER_SCALE_MASK  0xFFFF0000u
#define MVP_WINDOW_CFG_POWER_SCALE_SHIFT 16
#define MVP_WINDOW_CFG_RESET             0x01000E08u

/* VREG_TIMEOUT, cycles, zero disables */
#define MVP_VREG_TIMEOUT_TIMEOUT_MASK    0x0000FFFFu
#define MVP_VREG_TIMEOUT_TIMEOUT_SHIFT   0
#define MVP_VREG_TIMEOUT_RESET           0x00002000u

/* VREG_FAULT, bit c for core c below ID.NUM_CORES; a set bit holds core c
 * at its core code until software clears it */
#define MVP_VREG_FAULT_CORE(c)           (1u << (uint32_t)(c))
#define MVP_VREG_FAULT_RESET             0x00000000u

/* Power and current results, 20 bits with 8 fraction bits: PKG_POWER,
 * PKG_CURRENT, SHORT_AVG, LONG_AVG, BUDGET, GRANTED_SUM, MIN_FEASIBLE,
 * DYN_POWER and LEAK_POWER. All reset to zero. */
#define MVP_POWER_MASK                   0x000FFFFFu
#define MVP_POWER_SHIFT                  0

/* ENERGY_LO and ENERGY_HI, the low and high half of a 64-bit count */
#define MVP_ENERGY_MASK                  0xFFFFFFFFu
#define MVP_ENERGY_SHIFT                 0

/* CAP_STATUS */
#define MVP_CAP_STATUS_CAP_LEVEL_MASK         0x00000007u
#define MVP_CAP_STATUS_CAP_LEVEL_SHIFT        0
#define MVP_CAP_STATUS_LIMITING_LOOP_MASK     0x00000030u
#define MVP_CAP_STATUS_LIMITING_LOOP_SHIFT    4
#define MVP_CAP_STATUS_CURRENT_THROTTLE_MASK  0x00000100u
#define MVP_CAP_STATUS_CURRENT_THROTTLE_SHIFT 8
#define MVP_CAP_STATUS_RESET                  0x00000000u

/* MAX_TEMP, 8.4 */
#define MVP_MAX_TEMP_TEMP_MASK           0x00000FFFu
#define MVP_MAX_TEMP_TEMP_SHIFT          0
#define MVP_MAX_TEMP_RESET               0x00000000u

/* INTERVAL_STATUS; BUSY_END is the interval cycle at which package power
 * and current were final in the last interval */
#define MVP_INTERVAL_STATUS_BUSY_END_MASK  0x000003FFu
#define MVP_INTERVAL_STATUS_BUSY_END_SHIFT 0
#define MVP_INTERVAL_STATUS_RESET          0x00000000u

/* VF_SHADOW and VF_ACTIVE hold CODE[4i + k] in bits 8k + 7 to 8k */
#define MVP_VF_CODE_SHIFT(k)             (8u * (uint32_t)(k))
#define MVP_VF_CODE_MASK(k)              (0xFFu << MVP_VF_CODE_SHIFT(k))
#define MVP_VF_CODE_RESET(r)             (100u + 2u * (uint32_t)(r))
#define MVP_VF_RESET(i)                                                  \
  (MVP_VF_CODE_RESET(4u * (uint32_t)(i)) |                               \
   (MVP_VF_CODE_RESET(4u * (uint32_t)(i) + 1u) << 8) |                   \
   (MVP_VF_CODE_RESET(4u * (uint32_t)(i) + 2u) << 16) |                  \
   (MVP_VF_CODE_RESET(4u * (uint32_t)(i) + 3u) << 24))

/* VF_CFG_SHADOW and VF_CFG_ACTIVE; HEADROOM reads zero and ignores writes
 * without CORE_RAIL_EN */
#define MVP_VF_CFG_GUARD_MASK            0x000000FFu
#define MVP_VF_CFG_GUARD_SHIFT           0
#define MVP_VF_CFG_VMAX_MASK             0x0000FF00u
#define MVP_VF_CFG_VMAX_SHIFT            8
#define MVP_VF_CFG_RATIO_MIN_MASK        0x003F0000u
#define MVP_VF_CFG_RATIO_MIN_SHIFT       16
#define MVP_VF_CFG_HEADROOM_MASK         0xFF000000u
#define MVP_VF_CFG_HEADROOM_SHIFT        24
#define MVP_VF_CFG_RESET                 0x0008F004u /* without CORE_RAIL_EN */
#define MVP_VF_CFG_RESET_CORE_RAIL       0x0808F004u /* with CORE_RAIL_EN */

/* WEIGHT_SHADOW and WEIGHT_ACTIVE */
#define MVP_WEIGHT_WEIGHT_MASK           0x00000FFFu
#define MVP_WEIGHT_WEIGHT_SHIFT          0
#define MVP_WEIGHT_RESET                 0x00000001u

/* Limit group words; gains hold KP 8.8 in 31:16 and KI 0.16 in 15:0 */
#define MVP_LIM_POWER_MASK               0x000FFFFFu
#define MVP_LIM_TEMP_MASK                0x000000FFu
#define MVP_LIM_GAIN_KP_MASK             0xFFFF0000u
#define MVP_LIM_GAIN_KP_SHIFT            16
#define MVP_LIM_GAIN_KI_MASK             0x0000FFFFu
#define MVP_LIM_GAIN_KI_SHIFT            0

/* Limit group word resets; PEAK_CURRENT and CURRENT_HYST read zero without
 * CURRENT_LIMIT_EN */
#define MVP_LIM_SHORT_LIMIT_RESET        0x0000C800u
#define MVP_LIM_LONG_LIMIT_RESET         0x0000AF00u
#define MVP_LIM_THERMAL_LIMIT_RESET      0x00000087u
#define MVP_LIM_PEAK_CURRENT_RESET       0x00019000u
#define MVP_LIM_CURRENT_HYST_RESET       0x00000A00u
#define MVP_LIM_BUDGET_MAX_RESET         0x00019000u
#define MVP_LIM_SHORT_GAIN_RESET         0x1F000000u
#define MVP_LIM_LONG_GAIN_RESET          0x1F000000u
#define MVP_LIM_THERMAL_GAIN_RESET       0x40008000u
#define MVP_LIM_SHORT_MARGIN_RESET       0x00000100u
#define MVP_LIM_LONG_MARGIN_RESET        0x00000100u
#define MVP_LIM_THERMAL_MARGIN_RESET     0x00000002u

/* --------------------------------------------------------------------------
 * Per-core fields
 * -------------------------------------------------------------------------- */
/* DROOP_CFG */
#define MVP_DROOP_CFG_LEVEL1_MASK        0x0000003Fu
#define MVP_DROOP_CFG_LEVEL1_SHIFT       0
#define MVP_DROOP_CFG_LEVEL2_MASK        0x00003F00u
#define MVP_DROOP_CFG_LEVEL2_SHIFT       8
#define MVP_DROOP_CFG_HYST_MASK          0x003F0000u
#define MVP_DROOP_CFG_HYST_SHIFT         16
#define MVP_DROOP_CFG_THROTTLE_MASK      0x07000000u
#define MVP_DROOP_CFG_THROTTLE_SHIFT     24
#define MVP_DROOP_CFG_L1_EN_MASK         0x40000000u
#define MVP_DROOP_CFG_L1_EN_SHIFT        30
#define MVP_DROOP_CFG_L2_EN_MASK         0x80000000u
#define MVP_DROOP_CFG_L2_EN_SHIFT        31
#define MVP_DROOP_CFG_RESET              0x00000000u

/* DROOP_CAL; OFFSET is signed, two's complement in six bits */
#define MVP_DROOP_CAL_OFFSET_MASK        0x0000003Fu
#define MVP_DROOP_CAL_OFFSET_SHIFT       0
#define MVP_DROOP_CAL_WINDOW_MASK        0x00000700u
#define MVP_DROOP_CAL_WINDOW_SHIFT       8
#define MVP_DROOP_CAL_RELEASE_MASK       0x00FF0000u
#define MVP_DROOP_CAL_RELEASE_SHIFT      16
#define MVP_DROOP_CAL_RESET              0x00000000u

/* CORE_REQ */
#define MVP_CORE_REQ_RATIO_MASK          0x0000003Fu
#define MVP_CORE_REQ_RATIO_SHIFT         0
#define MVP_CORE_REQ_FLOOR_MASK          0x00003F00u
#define MVP_CORE_REQ_FLOOR_SHIFT         8
#define MVP_CORE_REQ_WEIGHT_MASK         0x00FF0000u
#define MVP_CORE_REQ_WEIGHT_SHIFT        16
#define MVP_CORE_REQ_RESET               0x00010808u

/* SENSOR_STATUS */
#define MVP_SENSOR_STATUS_CODE_MASK      0x0000003Fu
#define MVP_SENSOR_STATUS_CODE_SHIFT     0
#define MVP_SENSOR_STATUS_WINMIN_MASK    0x00003F00u
#define MVP_SENSOR_STATUS_WINMIN_SHIFT   8
#define MVP_SENSOR_STATUS_L1_TRIP_MASK   0x00010000u
#define MVP_SENSOR_STATUS_L1_TRIP_SHIFT  16
#define MVP_SENSOR_STATUS_L2_TRIP_MASK   0x00020000u
#define MVP_SENSOR_STATUS_L2_TRIP_SHIFT  17
#define MVP_SENSOR_STATUS_RESET          0x00003F00u

/* SENSOR_FLAGS */
#define MVP_SENSOR_FLAGS_ALL_ONES        (1u << 0)
#define MVP_SENSOR_FLAGS_ALL_ZEROS       (1u << 1)
#define MVP_SENSOR_FLAGS_RESET           0x00000000u

/* DVFS_STATUS */
#define MVP_DVFS_STATUS_ACK_RATIO_MASK   0x0000003Fu
#define MVP_DVFS_STATUS_ACK_RATIO_SHIFT  0
#define MVP_DVFS_STATUS_REQ_RATIO_MASK   0x00003F00u
#define MVP_DVFS_STATUS_REQ_RATIO_SHIFT  8
#define MVP_DVFS_STATUS_TARGET_MASK      0x003F0000u
#define MVP_DVFS_STATUS_TARGET_SHIFT     16
#define MVP_DVFS_STATUS_PENDING_MASK     0x01000000u
#define MVP_DVFS_STATUS_PENDING_SHIFT    24
#define MVP_DVFS_STATUS_TIMED_OUT_MASK   0x02000000u
#define MVP_DVFS_STATUS_TIMED_OUT_SHIFT  25
#define MVP_DVFS_STATUS_RESET            0x00080808u

/* THROTTLE_STATUS; CAUSE 0 none, 1 droop, 2 current, 3 thermal, 4 cap */
#define MVP_THROTTLE_STATUS_LEVEL_MASK   0x00000007u
#define MVP_THROTTLE_STATUS_LEVEL_SHIFT  0
#define MVP_THROTTLE_STATUS_CAUSE_MASK   0x00000070u
#define MVP_THROTTLE_STATUS_CAUSE_SHIFT  4
#define MVP_THROTTLE_STATUS_STRETCH_MASK 0x00000100u
#define MVP_THROTTLE_STATUS_STRETCH_SHIFT 8
#define MVP_THROTTLE_STATUS_RESET        0x00000000u

/* DROOP_COUNT1/2 and RES_*, 32-bit saturating counts, reset to zero */
#define MVP_COUNT_MASK                   0xFFFFFFFFu
#define MVP_COUNT_SHIFT                  0

/* TEMP_STATUS */
#define MVP_TEMP_STATUS_TEMP_MASK        0x00000FFFu
#define MVP_TEMP_STATUS_TEMP_SHIFT       0
#define MVP_TEMP_STATUS_HOT_MASK         0x00010000u
#define MVP_TEMP_STATUS_HOT_SHIFT        16
#define MVP_TEMP_STATUS_CRITICAL_MASK    0x00020000u
#define MVP_TEMP_STATUS_CRITICAL_SHIFT   17
#define MVP_TEMP_STATUS_INVALID_COUNT_MASK  0xFF000000u
#define MVP_TEMP_STATUS_INVALID_COUNT_SHIFT 24
#define MVP_TEMP_STATUS_RESET            0x00000000u

/* SNAP_STATUS */
#define MVP_SNAP_STATUS_STALE_MASK       0x00000001u
#define MVP_SNAP_STATUS_STALE_SHIFT      0
#define MVP_SNAP_STATUS_STALE_COUNT_MASK 0x0000FF00u
#define MVP_SNAP_STATUS_STALE_COUNT_SHIFT 8
#define MVP_SNAP_STATUS_RESET            0x00000000u

/* ACT_SUM_LO holds bits 31 to 0 and ACT_SUM_HI bit 32 of the activity sum */
#define MVP_ACT_SUM_LO_MASK              0xFFFFFFFFu
#define MVP_ACT_SUM_LO_SHIFT             0
#define MVP_ACT_SUM_HI_MASK              0x00000001u
#define MVP_ACT_SUM_HI_SHIFT             0

/* ALLOC_STATUS */
#define MVP_ALLOC_STATUS_RATIO_MASK      0x0000003Fu
#define MVP_ALLOC_STATUS_RATIO_SHIFT     0
#define MVP_ALLOC_STATUS_RESET           0x00000000u

/* VREG_STATUS, the core regulator's handshake, codes in 5 mV steps */
#define MVP_VREG_STATUS_ACK_CODE_MASK      0x000000FFu
#define MVP_VREG_STATUS_ACK_CODE_SHIFT     0
#define MVP_VREG_STATUS_REQ_CODE_MASK      0x0000FF00u
#define MVP_VREG_STATUS_REQ_CODE_SHIFT     8
#define MVP_VREG_STATUS_TARGET_CODE_MASK   0x00FF0000u
#define MVP_VREG_STATUS_TARGET_CODE_SHIFT  16
#define MVP_VREG_STATUS_PENDING_MASK       0x01000000u
#define MVP_VREG_STATUS_PENDING_SHIFT      24
#define MVP_VREG_STATUS_TIMED_OUT_MASK     0x02000000u
#define MVP_VREG_STATUS_TIMED_OUT_SHIFT    25
#define MVP_VREG_STATUS_RESET              0x00787878u

/* CURRENT, the core's current of the last interval in the current format */
#define MVP_CURRENT_CURRENT_MASK         0x000FFFFFu
#define MVP_CURRENT_CURRENT_SHIFT        0
#define MVP_CURRENT_RESET                0x00000000u

#endif /* MVP_PCU_REGS_H */
