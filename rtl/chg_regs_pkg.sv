// ============================================================================
// chg_regs_pkg.sv : register windows, word layout and access selects
// ============================================================================

package chg_regs_pkg;

  // ==========================================================================
  // Address windows
  // ==========================================================================

  localparam int WORD_LSB = 2;
  localparam int WORD_W = 4;
  localparam int ADDR_LANE_W = 4;
  localparam int GEAR_SPAN_LOG2 = 5;
  localparam int COUNTER_SPAN_LOG2 = 6;
  localparam int CLAMP_SPAN_LOG2 = 5;
  localparam int STAT_GLOBAL_SPAN_LOG2 = 5;
  localparam int STAT_LANE_SPAN_LOG2 = 6;
  localparam int STAT_LANE_WINDOW_LOG2 = 10;
  localparam int BANK_LANE_SPAN_LOG2 = 4;
  localparam int BANK_WINDOW_LOG2 = 8;

  // mapped words of each window
  localparam int GEAR_WORDS = 8;
  localparam int CLAMP_WORDS = 2 * chg_pkg::NUM_FIELDS;
  localparam int STAT_GLOBAL_WORDS = 7;
  localparam int STAT_LANE_WORDS = 12;

  // ==========================================================================
  // Word layout
  // ==========================================================================

  // CONFIG
  localparam int CONFIG_LANES_LSB = 0;
  localparam int CONFIG_WIDTH_LSB = 8;
  localparam int CONFIG_COEF_W_LSB = 16;
  localparam int CONFIG_LATENCY_LSB = 24;
  localparam int CONFIG_FIELD_W = 5;
  localparam int CONFIG_LATENCY_W = 4;

  // CTRL
  localparam int CTRL_ENABLE = 0;
  localparam int CTRL_MAGNITUDE = 1;
  localparam int CTRL_COMMIT = 8;
  localparam int CTRL_CLEAR_COUNTERS = 9;

  // STATUS
  localparam int STATUS_ENGINE_OWNS = 0;
  localparam int STATUS_SWAP_PENDING = 1;
  localparam int STATUS_COMMIT_PENDING = 2;
  localparam int STATUS_GEAR = 3;
  localparam int STATUS_ARMED = 4;
  localparam int STATUS_BLOCK_ENABLED = 5;
  localparam int STATUS_BAD_RUN_LSB = 8;
  localparam int STATUS_BLOCK_LOG2_LSB = 16;

  // QUAL, GUARD and FREEZE
  localparam int QUAL_LOW_POWER_LSB = 0;
  localparam int QUAL_DEGEN_SHIFT_LSB = 8;
  localparam int QUAL_COH_SHIFT_LSB = 16;
  localparam int QUAL_MEAN_SHIFT_LSB = 24;
  localparam int GUARD_REVERT_COUNT_LSB = 0;
  localparam int GUARD_ACQ_UPDATES_LSB = 16;
  localparam int FREEZE_B_DET_SHIFT_LSB = 0;
  localparam int FREEZE_B_SENS_SHIFT_LSB = 8;
  localparam int FREEZE_S_SENS_SHIFT_LSB = 16;

  // gear words
  localparam int GEAR_WORD_BLOCK = 0;
  localparam int GEAR_WORD_STEP = 1;  // first of NUM_FIELDS
  localparam int GEAR_WORD_GOOD = 5;
  localparam int GEAR_WORD_REVERT = 6;
  localparam int GEAR_WORD_MAG = 7;
  localparam int GEAR_BLOCK_LOG2_LSB = 0;
  localparam int GEAR_UP_RUN_LSB = 8;
  localparam int GEAR_LEAK_SHIFT_LSB = 16;
  localparam int STEP_Q_MIN_LSB = 0;
  localparam int STEP_Q_MAX_LSB = 8;
  localparam int STEP_Q_INIT_LSB = 16;
  localparam int MAG_FIELD_W = 8;  // one byte per field, K in the lowest
  localparam int MAG_SHIFT_MIN_LSB = 0;
  localparam int MAG_SHIFT_SPAN_LSB = 5;

  // statistics words
  localparam int STAT_NEAR_SUM = 0;
  localparam int STAT_WIDE_SUM = 1;
  localparam int STAT_CLIP_COUNT = 4;
  localparam int STAT_SAT_COUNT = 5;
  localparam int STAT_SNAP_INFO = 6;
  localparam int STAT_MEAN = 0;
  localparam int STAT_POWER = 1;
  localparam int STAT_PAIR = 2;
  localparam int STAT_LAG = 3;
  localparam int STAT_ALT = 4;
  localparam int STAT_FAR = 5;
  localparam int INFO_ABORTED = 0;
  localparam int INFO_ENABLED = 1;
  localparam int INFO_BLOCK_LOG2_LSB = 8;
  localparam int INFO_TAKEN = 16;
  localparam int INFO_FAR_LAG_LSB = 24;

  // ==========================================================================
  // Access selects
  // ==========================================================================

  typedef enum logic [4:0] {
    SEL_NONE,
    SEL_ID,
    SEL_CONFIG,
    SEL_CTRL,
    SEL_STATUS,
    SEL_IRQ_STATUS,
    SEL_IRQ_ENABLE,
    SEL_OVR_STICKY,
    SEL_VERDICT,
    SEL_METRIC,
    SEL_QUAL,
    SEL_CLIP_LIMIT,
    SEL_GUARD,
    SEL_FREEZE,
    SEL_GEAR,
    SEL_COUNTER,
    SEL_CLAMP,
    SEL_CLAMP_FORCE,
    SEL_STAT_GLOBAL,
    SEL_STAT_LANE,
    SEL_BANK_ACTIVE,
    SEL_BANK_SHADOW,
    SEL_BANK_GOOD
  } select_e;

endpackage
