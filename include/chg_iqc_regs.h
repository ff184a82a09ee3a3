/* ============================================================================
 * chg_iqc_regs.h : I/Q corrector register map for software
 * ============================================================================ */

#ifndef CHG_IQC_REGS_H
#define CHG_IQC_REGS_H

/* ============================================================================
 * Register offsets
 * ============================================================================ */

#define CHG_IQC_ID                      0x000u
#define CHG_IQC_CONFIG                  0x004u
#define CHG_IQC_TIMING                  0x008u
#define CHG_IQC_CTRL                    0x00Cu
#define CHG_IQC_STATUS                  0x010u
#define CHG_IQC_IRQ_STATUS              0x014u
#define CHG_IQC_IRQ_ENABLE              0x018u
#define CHG_IQC_OVR_STICKY              0x01Cu
#define CHG_IQC_VERDICT                 0x020u
#define CHG_IQC_METRIC                  0x024u
#define CHG_IQC_QUAL                    0x028u
#define CHG_IQC_CLIP_LIMIT              0x02Cu
#define CHG_IQC_GEAR_ACQ                0x040u
#define CHG_IQC_GEAR_TRK                0x060u
#define CHG_IQC_COUNTERS                0x080u
#define CHG_IQC_CLAMP                   0x0C0u
#define CHG_IQC_CLAMP_FORCE             0x0D0u
#define CHG_IQC_STAT_BLOCK              0x100u
#define CHG_IQC_STAT_LAG                0x200u
#define CHG_IQC_BANK_ACTIVE             0x800u
#define CHG_IQC_BANK_SHADOW             0x880u
#define CHG_IQC_BANK_GOOD               0x900u
#define CHG_IQC_ECONST                  0x980u

#define CHG_IQC_ADDR_MASK               0xFFFu
#define CHG_IQC_ID_VALUE                0x43485101u

/* ============================================================================
 * Field positions
 * ============================================================================ */

/* CONFIG */
#define CHG_IQC_CONFIG_SAMPLES_SHIFT    0
#define CHG_IQC_CONFIG_SAMPLES_MASK     0x0000000Fu
#define CHG_IQC_CONFIG_WIDTH_SHIFT      8
#define CHG_IQC_CONFIG_WIDTH_MASK       0x00001F00u
#define CHG_IQC_CONFIG_TAPS_SHIFT       16
#define CHG_IQC_CONFIG_TAPS_MASK        0x001F0000u
#define CHG_IQC_CONFIG_COEF_W_SHIFT     24
#define CHG_IQC_CONFIG_COEF_W_MASK      0x1F000000u

/* TIMING */
#define CHG_IQC_TIMING_LATENCY_SHIFT    0
#define CHG_IQC_TIMING_LATENCY_MASK     0x0000000Fu
#define CHG_IQC_TIMING_LEAD_SHIFT       8
#define CHG_IQC_TIMING_LEAD_MASK        0x00000F00u
#define CHG_IQC_TIMING_GUARD_SHIFT      16
#define CHG_IQC_TIMING_GUARD_MASK       0x00FF0000u
#define CHG_IQC_TIMING_DONE_SHIFT       24
#define CHG_IQC_TIMING_DONE_MASK        0xFF000000u

/* CTRL */
#define CHG_IQC_CTRL_ENABLE             0x00000001u
#define CHG_IQC_CTRL_MAGNITUDE          0x00000002u
#define CHG_IQC_CTRL_COMMIT             0x00000100u
#define CHG_IQC_CTRL_RESTART            0x00000200u
#define CHG_IQC_CTRL_CLEAR_COUNTERS     0x00000400u

/* STATUS */
#define CHG_IQC_STATUS_ENGINE_OWNS      0x00000001u
#define CHG_IQC_STATUS_SWAP_PENDING     0x00000002u
#define CHG_IQC_STATUS_COMMIT_PENDING   0x00000004u
#define CHG_IQC_STATUS_GEAR             0x00000008u
#define CHG_IQC_STATUS_ARMED            0x00000010u
#define CHG_IQC_STATUS_BLOCK_ENABLED    0x00000020u
#define CHG_IQC_STATUS_SEQ_BUSY         0x00000040u
#define CHG_IQC_STATUS_BAD_RUN_SHIFT    8
#define CHG_IQC_STATUS_BAD_RUN_MASK     0x00000F00u
#define CHG_IQC_STATUS_BLOCK_LOG2_SHIFT 16
#define CHG_IQC_STATUS_BLOCK_LOG2_MASK  0x001F0000u

/* IRQ_STATUS and IRQ_ENABLE */
#define CHG_IQC_IRQ_BLOCK_DONE          0x00000001u
#define CHG_IQC_IRQ_SWAP                0x00000002u
#define CHG_IQC_IRQ_GEAR                0x00000004u
#define CHG_IQC_IRQ_FREEZE              0x00000008u
#define CHG_IQC_IRQ_REVERT              0x00000010u
#define CHG_IQC_IRQ_OVERRANGE           0x00000020u
#define CHG_IQC_IRQ_SATURATION          0x00000040u
#define CHG_IQC_IRQ_ALL                 0x0000007Fu

/* OVR_STICKY, one bit per sample position */
#define CHG_IQC_OVR_MASK(samples)       ((1u << (unsigned)(samples)) - 1u)

/* freeze reasons, VERDICT bits 3:0 */
#define CHG_IQC_REASON_DISABLED         0x00000001u
#define CHG_IQC_REASON_LOW_POWER        0x00000002u
#define CHG_IQC_REASON_CLIPPING         0x00000004u
#define CHG_IQC_REASON_IMPROPER         0x00000008u

/* VERDICT */
#define CHG_IQC_VERDICT_REASONS_MASK    0x0000000Fu
#define CHG_IQC_VERDICT_TAPS_MOVED      0x00000100u
#define CHG_IQC_VERDICT_OFFSETS_MOVED   0x00000200u
#define CHG_IQC_VERDICT_GOOD            0x00000400u
#define CHG_IQC_VERDICT_REVERT          0x00000800u
#define CHG_IQC_VERDICT_GEAR            0x00001000u
#define CHG_IQC_VERDICT_DONE            0x00002000u

/* METRIC, unsigned with 16 fraction bits */
#define CHG_IQC_METRIC_FRAC             16

/* QUAL, LOW_POWER is a signed 7-bit field */
#define CHG_IQC_QUAL_LOW_POWER_SHIFT       0
#define CHG_IQC_QUAL_LOW_POWER_MASK        0x0000007Fu
#define CHG_IQC_QUAL_IMPROPER_SHIFT_SHIFT  8
#define CHG_IQC_QUAL_IMPROPER_SHIFT_MASK   0x00000F00u
#define CHG_IQC_QUAL_REVERT_COUNT_SHIFT    12
#define CHG_IQC_QUAL_REVERT_COUNT_MASK     0x0000F000u
#define CHG_IQC_QUAL_ACQ_UPDATES_SHIFT     16
#define CHG_IQC_QUAL_ACQ_UPDATES_MASK      0xFFFF0000u

/* CLIP_LIMIT */
#define CHG_IQC_CLIP_LIMIT_MASK         0x0FFFFFFFu

/* ============================================================================
 * Gears
 * ============================================================================ */

/* word offsets from CHG_IQC_GEAR_ACQ or CHG_IQC_GEAR_TRK */
#define CHG_IQC_GEAR_BLOCK              0x00u
#define CHG_IQC_GEAR_OFFSET_SIGN        0x04u
#define CHG_IQC_GEAR_TAP_SIGN           0x08u
#define CHG_IQC_GEAR_OFFSET_MAG         0x0Cu
#define CHG_IQC_GEAR_TAP_MAG            0x10u
#define CHG_IQC_GEAR_GOOD_BOUND         0x14u
#define CHG_IQC_GEAR_BAD_BOUND          0x18u
#define CHG_IQC_GEAR_WORDS              7u

/* gear word 0 */
#define CHG_IQC_GEAR_BLOCK_LOG2_SHIFT   0
#define CHG_IQC_GEAR_BLOCK_LOG2_MASK    0x0000001Fu
#define CHG_IQC_GEAR_UP_RUN_SHIFT       8
#define CHG_IQC_GEAR_UP_RUN_MASK        0x00000700u
#define CHG_IQC_GEAR_LEAK_SHIFT_SHIFT   16
#define CHG_IQC_GEAR_LEAK_SHIFT_MASK    0x001F0000u

/* gear words 1 to 4 */
#define CHG_IQC_GEAR_Q_MIN_SHIFT        0
#define CHG_IQC_GEAR_Q_MIN_MASK         0x0000001Fu
#define CHG_IQC_GEAR_Q_MAX_SHIFT        8
#define CHG_IQC_GEAR_Q_MAX_MASK         0x00001F00u
#define CHG_IQC_GEAR_Q_INIT_SHIFT       16
#define CHG_IQC_GEAR_Q_INIT_MASK        0x001F0000u

/* written values are limited to these */
#define CHG_IQC_BLOCK_LOG2_MIN          8u
#define CHG_IQC_BLOCK_LOG2_MAX          24u
#define CHG_IQC_Q_LIMIT(coef_w)         ((unsigned)(coef_w) - 2u)

/* ============================================================================
 * Counters
 * ============================================================================ */

#define CHG_IQC_CNT_BLOCKS              0u
#define CHG_IQC_CNT_TAP_UPDATES         1u
#define CHG_IQC_CNT_OFFSET_UPDATES      2u
#define CHG_IQC_CNT_DISABLED            3u
#define CHG_IQC_CNT_LOW_POWER           4u
#define CHG_IQC_CNT_CLIPPING            5u
#define CHG_IQC_CNT_IMPROPER            6u
#define CHG_IQC_CNT_ABORTED             7u
#define CHG_IQC_CNT_GOOD                8u
#define CHG_IQC_CNT_REVERTS             9u
#define CHG_IQC_CNT_SWAPS               10u
#define CHG_IQC_CNT_OVERRANGE           11u
#define CHG_IQC_NUM_COUNTERS            12u

#define CHG_IQC_COUNTER(index)          (CHG_IQC_COUNTERS + 4u * (unsigned)(index))

/* ============================================================================
 * Clamps, banks and bank constant
 * ============================================================================ */

#define CHG_IQC_CLASS_OFFSET            0u
#define CHG_IQC_CLASS_TAP               1u

/* clamp words in the order offset min, offset max, tap min, tap max */
#define CHG_IQC_CLAMP_WORDS             4u
#define CHG_IQC_CLAMP_MIN(cls)          (CHG_IQC_CLAMP + 8u * (unsigned)(cls))
#define CHG_IQC_CLAMP_MAX(cls)          (CHG_IQC_CLAMP + 8u * (unsigned)(cls) + 4u)
#define CHG_IQC_CLAMP_FORCE_MIN(cls)    (CHG_IQC_CLAMP_FORCE + 8u * (unsigned)(cls))
#define CHG_IQC_CLAMP_FORCE_MAX(cls)    (CHG_IQC_CLAMP_FORCE + 8u * (unsigned)(cls) + 4u)

/* field index: dI, dQ, then the real and imaginary part of each tap */
#define CHG_IQC_FIELD_DI                0u
#define CHG_IQC_FIELD_DQ                1u
#define CHG_IQC_FIELD_TAP_RE(tap)       (2u + 2u * (unsigned)(tap))
#define CHG_IQC_FIELD_TAP_IM(tap)       (3u + 2u * (unsigned)(tap))
#define CHG_IQC_NUM_FIELDS(taps)        (2u * (unsigned)(taps) + 2u)

#define CHG_IQC_BANK_ADDR(base, field)  ((base) + 4u * (unsigned)(field))

/* ECONST, each component a low and a high word */
#define CHG_IQC_ECONST_I_LO             0x980u
#define CHG_IQC_ECONST_I_HI             0x984u
#define CHG_IQC_ECONST_Q_LO             0x988u
#define CHG_IQC_ECONST_Q_HI             0x98Cu

/* ============================================================================
 * Statistics snapshot
 * ============================================================================ */

#define CHG_IQC_STAT_SI_LO              0x100u
#define CHG_IQC_STAT_SI_HI              0x104u
#define CHG_IQC_STAT_SQ_LO              0x108u
#define CHG_IQC_STAT_SQ_HI              0x10Cu
#define CHG_IQC_STAT_CLIP_COUNT         0x110u
#define CHG_IQC_STAT_SAT_COUNT          0x114u
#define CHG_IQC_STAT_INFO               0x118u

#define CHG_IQC_INFO_BLOCK_LOG2_SHIFT   0
#define CHG_IQC_INFO_BLOCK_LOG2_MASK    0x0000001Fu
#define CHG_IQC_INFO_ENABLED            0x00000100u
#define CHG_IQC_INFO_MAGNITUDE          0x00000200u
#define CHG_IQC_INFO_GEAR               0x00000400u

/* lag sums, each a low and a high word, offsets within a lag */
#define CHG_IQC_LAG_II_LO               0x00u
#define CHG_IQC_LAG_II_HI               0x04u
#define CHG_IQC_LAG_QQ_LO               0x08u
#define CHG_IQC_LAG_QQ_HI               0x0Cu
#define CHG_IQC_LAG_IQ_LO               0x10u
#define CHG_IQC_LAG_IQ_HI               0x14u
#define CHG_IQC_LAG_QI_LO               0x18u
#define CHG_IQC_LAG_QI_HI               0x1Cu

#define CHG_IQC_STAT_LAG_STRIDE         0x20u
#define CHG_IQC_STAT_LAG_ADDR(lag, word) \
  (CHG_IQC_STAT_LAG + CHG_IQC_STAT_LAG_STRIDE * (unsigned)(lag) + (word))

#endif
