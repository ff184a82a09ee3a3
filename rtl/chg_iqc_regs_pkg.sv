// ============================================================================
// chg_iqc_regs_pkg.sv : I/Q corrector register windows and word layout
// ============================================================================

package chg_iqc_regs_pkg;

  // ==========================================================================
  // Address windows
  // ==========================================================================

  // verilog_format: off
  localparam int WORD_LSB              = 2;
  localparam int WORD_W                = 5;  // word index inside a window
  localparam int LAG_W                 = 4;  // lag index of STAT_LAG
  // verilog_format: on

  localparam logic [chg_iqc_pkg::APB_ADDR_W-1:0] ADDR_ECONST = 12'h980;

  // verilog_format: off
  localparam int GEAR_SPAN_LOG2        = 5;
  localparam int COUNTER_SPAN_LOG2     = 6;
  localparam int CLAMP_SPAN_LOG2       = 4;
  localparam int STAT_BLOCK_SPAN_LOG2  = 5;
  localparam int STAT_LAG_SPAN_LOG2    = 5;
  localparam int STAT_LAG_WINDOW_LOG2  = 9;
  localparam int BANK_SPAN_LOG2        = 7;
  localparam int ECONST_SPAN_LOG2      = 4;
  // verilog_format: on

  // mapped words of each window
  // verilog_format: off
  localparam int GEAR_WORDS            = 7;
  localparam int STAT_BLOCK_WORDS      = 7;
  // verilog_format: on

  // ==========================================================================
  // Word layout
  // ==========================================================================

  // CONFIG
  // verilog_format: off
  localparam int CONFIG_SAMPLES_LSB    = 0;
  localparam int CONFIG_WIDTH_LSB      = 8;
  localparam int CONFIG_TAPS_LSB       = 16;
  localparam int CONFIG_COEF_W_LSB     = 24;
  localparam int CONFIG_SAMPLES_W      = 4;
  localparam int CONFIG_FIELD_W        = 5;
  // verilog_format: on

  // TIMING
  // verilog_format: off
  localparam int TIMING_LATENCY_LSB    = 0;
  localparam int TIMING_LEAD_LSB       = 8;
  localparam int TIMING_GUARD_LSB      = 16;
  localparam int TIMING_DONE_LSB       = 24;
  localparam int TIMING_LATENCY_W      = 4;
  localparam int TIMING_LEAD_W         = 4;
  localparam int TIMING_GUARD_W        = 8;
  localparam int TIMING_DONE_W         = 8;
  // verilog_format: on

  // CTRL
  // verilog_format: off
  localparam int CTRL_ENABLE           = 0;
  localparam int CTRL_MAGNITUDE        = 1;
  localparam int CTRL_COMMIT           = 8;
  localparam int CTRL_RESTART          = 9;
  localparam int CTRL_CLEAR_COUNTERS   = 10;
  // verilog_format: on

  // STATUS
  // verilog_format: off
  localparam int STATUS_ENGINE_OWNS    = 0;
  localparam int STATUS_SWAP_PENDING   = 1;
  localparam int STATUS_COMMIT_PENDING = 2;
  localparam int STATUS_GEAR           = 3;
  localparam int STATUS_ARMED          = 4;
  localparam int STATUS_BLOCK_ENABLED  = 5;
  localparam int STATUS_SEQ_BUSY       = 6;
  localparam int STATUS_BAD_RUN_LSB    = 8;
  localparam int STATUS_BLOCK_LOG2_LSB = 16;
  // verilog_format: on

  // VERDICT
  // verilog_format: off
  localparam int VERDICT_REASONS_LSB   = 0;
  localparam int VERDICT_TAPS_MOVED    = 8;
  localparam int VERDICT_OFFSETS_MOVED = 9;
  localparam int VERDICT_GOOD          = 10;
  localparam int VERDICT_REVERT        = 11;
  localparam int VERDICT_GEAR          = 12;
  localparam int VERDICT_DONE          = 13;
  // verilog_format: on

  // QUAL
  // verilog_format: off
  localparam int QUAL_LOW_POWER_LSB      = 0;
  localparam int QUAL_IMPROPER_SHIFT_LSB = 8;
  localparam int QUAL_REVERT_COUNT_LSB   = 12;
  localparam int QUAL_ACQ_UPDATES_LSB    = 16;
  // verilog_format: on

  // gear words
  // verilog_format: off
  localparam int GEAR_WORD_BLOCK       = 0;
  localparam int GEAR_WORD_STEP        = 1;  // offset sign, tap sign, offset and tap magnitude
  localparam int GEAR_WORD_GOOD        = 5;
  localparam int GEAR_WORD_BAD         = 6;
  localparam int GEAR_BLOCK_LOG2_LSB   = 0;
  localparam int GEAR_UP_RUN_LSB       = 8;
  localparam int GEAR_LEAK_SHIFT_LSB   = 16;
  localparam int STEP_Q_MIN_LSB        = 0;
  localparam int STEP_Q_MAX_LSB        = 8;
  localparam int STEP_Q_INIT_LSB       = 16;
  // verilog_format: on

  // bits of a step word's index, counted from GEAR_WORD_STEP
  // verilog_format: off
  localparam int STEP_INDEX_CLASS      = 0;
  localparam int STEP_INDEX_MAGNITUDE  = 1;
  // verilog_format: on

  // bits of a clamp word's index
  // verilog_format: off
  localparam int CLAMP_INDEX_MAX       = 0;
  localparam int CLAMP_INDEX_CLASS     = 1;
  // verilog_format: on

  // STAT_BLOCK words
  // verilog_format: off
  localparam int STAT_SUM_I            = 0;  // low and high word
  localparam int STAT_SUM_Q            = 2;
  localparam int STAT_CLIP_COUNT       = 4;
  localparam int STAT_SAT_COUNT        = 5;
  localparam int STAT_INFO             = 6;
  localparam int INFO_BLOCK_LOG2_LSB   = 0;
  localparam int INFO_ENABLED          = 8;
  localparam int INFO_MAGNITUDE        = 9;
  localparam int INFO_GEAR             = 10;
  // verilog_format: on

  // STAT_LAG word pairs
  // verilog_format: off
  localparam int LAG_PAIR_II           = 0;
  localparam int LAG_PAIR_QQ           = 1;
  localparam int LAG_PAIR_IQ           = 2;
  localparam int LAG_PAIR_QI           = 3;
  // verilog_format: on

  // ECONST word pairs
  // verilog_format: off
  localparam int ECONST_PAIR_I         = 0;
  localparam int ECONST_PAIR_Q         = 1;
  // verilog_format: on

  // ==========================================================================
  // Access selects
  // ==========================================================================

  typedef enum logic [4:0] {
    SEL_NONE,
    SEL_ID,
    SEL_CONFIG,
    SEL_TIMING,
    SEL_CTRL,
    SEL_STATUS,
    SEL_IRQ_STATUS,
    SEL_IRQ_ENABLE,
    SEL_OVR_STICKY,
    SEL_VERDICT,
    SEL_METRIC,
    SEL_QUAL,
    SEL_CLIP_LIMIT,
    SEL_GEAR,
    SEL_COUNTER,
    SEL_CLAMP,
    SEL_CLAMP_FORCE,
    SEL_STAT_BLOCK,
    SEL_STAT_LAG,
    SEL_BANK_ACTIVE,
    SEL_BANK_SHADOW,
    SEL_BANK_GOOD,
    SEL_ECONST
  } select_e;

  // decoded address of one access
  typedef struct packed {
    select_e           sel;
    logic              writable;
    logic              gear;      // tracking gear window
    logic [WORD_W-1:0] word;
    logic [LAG_W-1:0]  lag;
  } decode_t;

endpackage
