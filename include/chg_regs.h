/* ============================================================================
 * chg_regs.h : Chegutu-TIADC register map for software
 * ============================================================================ */

#ifndef CHG_REGS_H
#define CHG_REGS_H

/* ============================================================================
 * Register offsets
 * ============================================================================ */

#define CHG_ID                      0x000u
#define CHG_CONFIG                  0x004u
#define CHG_CTRL                    0x008u
#define CHG_STATUS                  0x00Cu
#define CHG_IRQ_STATUS              0x010u
#define CHG_IRQ_ENABLE              0x014u
#define CHG_OVR_STICKY              0x018u
#define CHG_VERDICT                 0x01Cu
#define CHG_METRIC                  0x020u
#define CHG_QUAL                    0x024u
#define CHG_CLIP_LIMIT              0x028u
#define CHG_GUARD                   0x02Cu
#define CHG_FREEZE                  0x030u
#define CHG_GEAR_ACQ                0x040u
#define CHG_GEAR_TRK                0x060u
#define CHG_COUNTERS                0x080u
#define CHG_CLAMP                   0x0C0u
#define CHG_CLAMP_FORCE             0x0E0u
#define CHG_STAT_GLOBAL             0x100u
#define CHG_STAT_LANE               0x400u
#define CHG_BANK_ACTIVE             0x800u
#define CHG_BANK_SHADOW             0x900u
#define CHG_BANK_GOOD               0xA00u

#define CHG_ADDR_MASK               0xFFFu
#define CHG_ID_VALUE                0x43484701u
#define CHG_LATENCY                 8u

/* ============================================================================
 * Field positions
 * ============================================================================ */

/* CONFIG */
#define CHG_CONFIG_LANES_SHIFT      0
#define CHG_CONFIG_LANES_MASK       0x0000001Fu
#define CHG_CONFIG_WIDTH_SHIFT      8
#define CHG_CONFIG_WIDTH_MASK       0x00001F00u
#define CHG_CONFIG_COEF_W_SHIFT     16
#define CHG_CONFIG_COEF_W_MASK      0x001F0000u
#define CHG_CONFIG_LATENCY_SHIFT    24
#define CHG_CONFIG_LATENCY_MASK     0x0F000000u

/* CTRL */
#define CHG_CTRL_ENABLE             0x00000001u
#define CHG_CTRL_MAGNITUDE          0x00000002u
#define CHG_CTRL_COMMIT             0x00000100u
#define CHG_CTRL_CLEAR_COUNTERS     0x00000200u

/* STATUS */
#define CHG_STATUS_ENGINE_OWNS      0x00000001u
#define CHG_STATUS_SWAP_PENDING     0x00000002u
#define CHG_STATUS_COMMIT_PENDING   0x00000004u
#define CHG_STATUS_GEAR             0x00000008u
#define CHG_STATUS_ARMED            0x00000010u
#define CHG_STATUS_BLOCK_ENABLED    0x00000020u
#define CHG_STATUS_BAD_RUN_SHIFT    8
#define CHG_STATUS_BAD_RUN_MASK     0x00000F00u
#define CHG_STATUS_BLOCK_LOG2_SHIFT 16
#define CHG_STATUS_BLOCK_LOG2_MASK  0x001F0000u

/* IRQ_STATUS and IRQ_ENABLE */
#define CHG_IRQ_BLOCK_DONE          0x00000001u
#define CHG_IRQ_SWAP                0x00000002u
#define CHG_IRQ_COMMIT_DONE         0x00000004u
#define CHG_IRQ_GEAR_CHANGE         0x00000008u
#define CHG_IRQ_FREEZE              0x00000010u
#define CHG_IRQ_REVERT              0x00000020u
#define CHG_IRQ_OVERRANGE           0x00000040u
#define CHG_IRQ_STREAM_GAP          0x00000080u
#define CHG_IRQ_OUT_SAT             0x00000100u
#define CHG_IRQ_ALL                 0x000001FFu

/* freeze reasons, VERDICT bits 5:0 */
#define CHG_FREEZE_DISABLED         0x00000001u
#define CHG_FREEZE_ABORTED          0x00000002u
#define CHG_FREEZE_LOW_POWER        0x00000004u
#define CHG_FREEZE_CLIPPING         0x00000008u
#define CHG_FREEZE_DEGENERATE       0x00000010u
#define CHG_FREEZE_COHERENT         0x00000020u

/* VERDICT */
#define CHG_VERDICT_REASONS_MASK    0x0000003Fu
#define CHG_VERDICT_QUALIFIED       0x00000040u
#define CHG_VERDICT_B_FREEZE        0x00000080u
#define CHG_VERDICT_S_FREEZE        0x00000100u
#define CHG_VERDICT_GOOD            0x00000200u
#define CHG_VERDICT_REVERT          0x00000400u
#define CHG_VERDICT_VALID           0x00000800u
#define CHG_VERDICT_B_ALT_HOLD      0x00001000u

/* QUAL */
#define CHG_QUAL_LOW_POWER_SHIFT    0
#define CHG_QUAL_LOW_POWER_MASK     0x0000003Fu
#define CHG_QUAL_DEGEN_SHIFT_SHIFT  8
#define CHG_QUAL_DEGEN_SHIFT_MASK   0x00001F00u
#define CHG_QUAL_COH_SHIFT_SHIFT    16
#define CHG_QUAL_COH_SHIFT_MASK     0x001F0000u
#define CHG_QUAL_MEAN_SHIFT_SHIFT   24
#define CHG_QUAL_MEAN_SHIFT_MASK    0x1F000000u

/* DEGEN_SHIFT after reset, from log2 of the lane count */
#define CHG_QUAL_DEGEN_SHIFT_RESET(lanes_log2) \
  (18u - 2u * (unsigned)(lanes_log2))

/* CLIP_LIMIT */
#define CHG_CLIP_LIMIT_MASK         0x01FFFFFFu

/* GUARD */
#define CHG_GUARD_REVERT_COUNT_SHIFT   0
#define CHG_GUARD_REVERT_COUNT_MASK    0x0000000Fu
#define CHG_GUARD_ACQ_UPDATES_SHIFT    16
#define CHG_GUARD_ACQ_UPDATES_MASK     0xFFFF0000u

/* FREEZE */
#define CHG_FREEZE_B_DET_SHIFT      0
#define CHG_FREEZE_B_DET_MASK       0x0000001Fu
#define CHG_FREEZE_B_SENS_SHIFT     8
#define CHG_FREEZE_B_SENS_MASK      0x00001F00u
#define CHG_FREEZE_S_SENS_SHIFT     16
#define CHG_FREEZE_S_SENS_MASK      0x001F0000u

/* gear words, offsets from CHG_GEAR_ACQ or CHG_GEAR_TRK */
#define CHG_GEAR_BLOCK              0x00u
#define CHG_GEAR_STEP_K             0x04u
#define CHG_GEAR_STEP_G             0x08u
#define CHG_GEAR_STEP_S             0x0Cu
#define CHG_GEAR_STEP_B             0x10u
#define CHG_GEAR_GOOD_BOUND         0x14u
#define CHG_GEAR_REVERT_BOUND       0x18u
#define CHG_GEAR_MAG                0x1Cu
#define CHG_GEAR_WORDS              8u
#define CHG_GEAR_STEP(field)        (0x04u + 4u * (unsigned)(field))

/* magnitude words after reset; S acquires at SHIFT_MIN at sixteen lanes */
#define CHG_GEAR_MAG_ACQ_RESET(lanes) ((lanes) == 16u ? 0xE000E061u : 0xE0E0E061u)
#define CHG_GEAR_MAG_TRK_RESET        0x08000302u

#define CHG_GEAR_BLOCK_LOG2_SHIFT   0
#define CHG_GEAR_BLOCK_LOG2_MASK    0x0000001Fu
#define CHG_GEAR_UP_RUN_SHIFT       8
#define CHG_GEAR_UP_RUN_MASK        0x00000700u
#define CHG_GEAR_LEAK_SHIFT_SHIFT   16
#define CHG_GEAR_LEAK_SHIFT_MASK    0x001F0000u

#define CHG_GEAR_Q_MIN_SHIFT        0
#define CHG_GEAR_Q_MIN_MASK         0x0000001Fu
#define CHG_GEAR_Q_MAX_SHIFT        8
#define CHG_GEAR_Q_MAX_MASK         0x00001F00u
#define CHG_GEAR_Q_INIT_SHIFT       16
#define CHG_GEAR_Q_INIT_MASK        0x001F0000u

/* GEAR MAG, one byte per field (K, G, S, B from the lowest) */
#define CHG_GEAR_MAG_SHIFT(field)   (8 * (int)(field))
#define CHG_GEAR_MAG_MIN_MASK       0x1Fu
#define CHG_GEAR_MAG_SPAN_SHIFT     5
#define CHG_GEAR_MAG_SPAN_MASK      0xE0u

#define CHG_BLOCK_LOG2_MIN          8u
#define CHG_BLOCK_LOG2_MAX          24u

/* ============================================================================
 * Counters
 * ============================================================================ */

#define CHG_CNT_BLOCKS              0u
#define CHG_CNT_UPDATES             1u
#define CHG_CNT_REVERTS             2u
#define CHG_CNT_FRZ_DISABLED        3u
#define CHG_CNT_FRZ_ABORTED         4u
#define CHG_CNT_FRZ_LOW_POWER       5u
#define CHG_CNT_FRZ_CLIPPING        6u
#define CHG_CNT_FRZ_DEGENERATE      7u
#define CHG_CNT_FRZ_COHERENT        8u
#define CHG_CNT_B_FROZEN            9u
#define CHG_CNT_STREAM_GAPS         10u
#define CHG_CNT_SAT_WORDS           11u
#define CHG_NUM_COUNTERS            12u

#define CHG_COUNTER(index)          (CHG_COUNTERS + 4u * (unsigned)(index))

/* ============================================================================
 * Coefficient fields, clamps and banks
 * ============================================================================ */

#define CHG_FIELD_K                 0u
#define CHG_FIELD_G                 1u
#define CHG_FIELD_S                 2u
#define CHG_FIELD_B                 3u
#define CHG_NUM_FIELDS              4u

/* clamp words in the order K_MIN, K_MAX, G_MIN, ..., B_MAX */
#define CHG_CLAMP_WORDS             8u
#define CHG_CLAMP_MIN(field)        (CHG_CLAMP + 8u * (unsigned)(field))
#define CHG_CLAMP_MAX(field)        (CHG_CLAMP + 8u * (unsigned)(field) + 4u)
#define CHG_CLAMP_FORCE_MIN(field)  (CHG_CLAMP_FORCE + 8u * (unsigned)(field))
#define CHG_CLAMP_FORCE_MAX(field)  (CHG_CLAMP_FORCE + 8u * (unsigned)(field) + 4u)

#define CHG_BANK_LANE_STRIDE        0x10u
#define CHG_BANK_ADDR(base, lane, field) \
  ((base) + CHG_BANK_LANE_STRIDE * (unsigned)(lane) + 4u * (unsigned)(field))

/* ============================================================================
 * Statistics
 * ============================================================================ */

#define CHG_STAT_NEAR_SUM_LO        0x100u
#define CHG_STAT_NEAR_SUM_HI        0x104u
#define CHG_STAT_WIDE_SUM_LO        0x108u
#define CHG_STAT_WIDE_SUM_HI        0x10Cu
#define CHG_STAT_CLIP_COUNT         0x110u
#define CHG_STAT_SAT_COUNT          0x114u
#define CHG_STAT_SNAP_INFO          0x118u

#define CHG_SNAP_INFO_ABORTED       0x00000001u
#define CHG_SNAP_INFO_ENABLED       0x00000002u
#define CHG_SNAP_INFO_LOG2_SHIFT    8
#define CHG_SNAP_INFO_LOG2_MASK     0x00001F00u
#define CHG_SNAP_INFO_TAKEN         0x00010000u
#define CHG_SNAP_INFO_FAR_LAG_SHIFT 24
#define CHG_SNAP_INFO_FAR_LAG_MASK  0x03000000u

/* per-lane statistics, each a low and a high word */
#define CHG_STAT_MEAN               0u
#define CHG_STAT_POWER              1u
#define CHG_STAT_PAIR               2u
#define CHG_STAT_LAG                3u
#define CHG_STAT_ALT                4u
#define CHG_STAT_FAR                5u
#define CHG_NUM_LANE_STATS          6u

#define CHG_STAT_LANE_STRIDE        0x40u
#define CHG_STAT_LANE_LO(lane, stat) \
  (CHG_STAT_LANE + CHG_STAT_LANE_STRIDE * (unsigned)(lane) + 8u * (unsigned)(stat))
#define CHG_STAT_LANE_HI(lane, stat) (CHG_STAT_LANE_LO(lane, stat) + 4u)

#endif
