// ============================================================================
// chg_iqc_pkg.sv : I/Q corrector configuration, formats and settings
// ============================================================================

package chg_iqc_pkg;

  // ==========================================================================
  // Configuration
  // ==========================================================================

  typedef struct packed {
    int unsigned samples;
    int unsigned width;
    int unsigned taps;
    int unsigned coef_w;
  } chg_iqc_cfg_t;

  // shipped builds
  // verilog_format: off
  localparam chg_iqc_cfg_t CFG_DEFAULT     = '{samples: 4, width: 12, taps: 8, coef_w: 18};
  localparam chg_iqc_cfg_t CFG_S1W16T4C20  = '{samples: 1, width: 16, taps: 4, coef_w: 20};
  localparam chg_iqc_cfg_t CFG_S2W14T12C20 = '{samples: 2, width: 14, taps: 12, coef_w: 20};
  localparam chg_iqc_cfg_t CFG_S8W10T4C16  = '{samples: 8, width: 10, taps: 4, coef_w: 16};
  localparam chg_iqc_cfg_t CFG_S1W8T2C12   = '{samples: 1, width: 8, taps: 2, coef_w: 12};
  // verilog_format: on

  // build of the top when none is named (CHG_BUILD selects another)
`ifdef CHG_BUILD
  localparam chg_iqc_cfg_t CFG_SELECTED = `CHG_BUILD;
`else
  localparam chg_iqc_cfg_t CFG_SELECTED = CFG_DEFAULT;
`endif

  // ==========================================================================
  // Fixed figures
  // ==========================================================================

  // verilog_format: off
  localparam int LATENCY        = 7;
  localparam int SNAP_DELAY     = 12;
  localparam int DONE_DELAY     = 100;
  localparam int GUARD_BEATS    = 128;
  localparam int BLOCK_LOG2_MIN = 8;
  localparam int BLOCK_LOG2_MAX = 24;
  localparam int MEAN_FRAC      = 4;
  localparam int METRIC_FRAC    = 16;
  localparam int COUNT_W        = 28;
  localparam int Q_W            = 5;
  localparam int RUN_W          = 3;
  localparam int SHIFT_W        = 5;
  localparam int STEP_SHIFT_W   = 8;
  localparam int BOUND_W        = 32;
  localparam int REG_W          = 32;
  localparam int APB_ADDR_W     = 12;
  localparam int NUM_CLASSES    = 2;
  localparam int NUM_REASONS    = 4;
  localparam int NUM_CAUSES     = 7;
  localparam int NUM_COUNTERS   = 12;
  // verilog_format: on

  // field classes
  // verilog_format: off
  localparam int CLASS_OFFSET = 0;
  localparam int CLASS_TAP    = 1;
  // verilog_format: on

  // gears
  localparam int GEAR_ACQ = 0;
  localparam int GEAR_TRK = 1;

  // freeze reasons, in VERDICT order
  // verilog_format: off
  localparam int REASON_DISABLED  = 0;
  localparam int REASON_LOW_POWER = 1;
  localparam int REASON_CLIPPING  = 2;
  localparam int REASON_IMPROPER  = 3;
  // verilog_format: on

  // interrupt causes, in IRQ_STATUS order
  // verilog_format: off
  localparam int CAUSE_BLOCK_DONE = 0;
  localparam int CAUSE_SWAP       = 1;
  localparam int CAUSE_GEAR       = 2;
  localparam int CAUSE_FREEZE     = 3;
  localparam int CAUSE_REVERT     = 4;
  localparam int CAUSE_OVERRANGE  = 5;
  localparam int CAUSE_SATURATION = 6;
  // verilog_format: on

  // event counters, in COUNTERS order
  // verilog_format: off
  localparam int COUNT_BLOCKS         = 0;
  localparam int COUNT_TAP_UPDATES    = 1;
  localparam int COUNT_OFFSET_UPDATES = 2;
  localparam int COUNT_DISABLED       = 3;
  localparam int COUNT_LOW_POWER      = 4;
  localparam int COUNT_CLIPPING       = 5;
  localparam int COUNT_IMPROPER       = 6;
  localparam int COUNT_ABORTED        = 7;
  localparam int COUNT_GOOD           = 8;
  localparam int COUNT_REVERTS        = 9;
  localparam int COUNT_SWAPS          = 10;
  localparam int COUNT_OVERRANGE      = 11;
  // verilog_format: on

  // ==========================================================================
  // Derived widths
  // ==========================================================================

  function automatic int sample_bits(chg_iqc_cfg_t cfg);
    return $clog2(cfg.samples);
  endfunction

  function automatic int tap_bits(chg_iqc_cfg_t cfg);
    return (cfg.taps > 2) ? $clog2(cfg.taps) : 1;
  endfunction

  function automatic int slot_w(chg_iqc_cfg_t cfg);
    return (cfg.width > 8) ? 16 : 8;
  endfunction

  function automatic int data_w(chg_iqc_cfg_t cfg);
    return 2 * cfg.samples * slot_w(cfg);
  endfunction

  // valid beats from a block start to its window
  function automatic int lead_beats(chg_iqc_cfg_t cfg);
    return (cfg.taps - 1 + cfg.samples - 1) / cfg.samples;
  endfunction

  // raw samples seen by one beat's filters
  function automatic int span(chg_iqc_cfg_t cfg);
    return cfg.samples + cfg.taps - 1;
  endfunction

  function automatic int tap_frac(chg_iqc_cfg_t cfg);
    return cfg.coef_w + 1;
  endfunction

  function automatic int offset_frac(chg_iqc_cfg_t cfg);
    return cfg.coef_w - cfg.width + 4;
  endfunction

  // bank constant e, at tap_frac fraction bits
  function automatic int econst_w(chg_iqc_cfg_t cfg);
    return cfg.width + cfg.coef_w + 2;
  endfunction

  // exact filter sum, at tap_frac fraction bits
  function automatic int sum_w(chg_iqc_cfg_t cfg);
    return cfg.width + cfg.coef_w + 5;
  endfunction

  function automatic int mean_w(chg_iqc_cfg_t cfg);
    return cfg.width + BLOCK_LOG2_MAX + sample_bits(cfg);
  endfunction

  function automatic int lag_w(chg_iqc_cfg_t cfg);
    return 2 * cfg.width + BLOCK_LOG2_MAX + sample_bits(cfg);
  endfunction

  // mean-removed correlation components
  function automatic int corr_w(chg_iqc_cfg_t cfg);
    return lag_w(cfg) + 2;
  endfunction

  function automatic int h_w(chg_iqc_cfg_t cfg);
    return corr_w(cfg) + tap_bits(cfg) + 2;
  endfunction

  function automatic int mu_w(chg_iqc_cfg_t cfg);
    return cfg.width + MEAN_FRAC + 1;
  endfunction

  // field index: 0 dI, 1 dQ, 2 + 2k real part of w[k], 3 + 2k imaginary part
  function automatic int num_fields(chg_iqc_cfg_t cfg);
    return 2 * cfg.taps + 2;
  endfunction

  function automatic int field_bits(chg_iqc_cfg_t cfg);
    return $clog2(num_fields(cfg));
  endfunction

  // error streamed to the adaptation, the direction of the move
  function automatic int err_w(chg_iqc_cfg_t cfg);
    return corr_w(cfg);
  endfunction

  function automatic int lead_pos_w(chg_iqc_cfg_t cfg);
    return $clog2(h_w(cfg));
  endfunction

  // ==========================================================================
  // Settings from the register file
  // ==========================================================================

  typedef struct packed {
    logic [Q_W-1:0] q_min;
    logic [Q_W-1:0] q_max;
    logic [Q_W-1:0] q_init;
  } step_cfg_t;

  typedef struct packed {
    logic [SHIFT_W-1:0]          block_log2;
    logic [RUN_W-1:0]            up_run;
    logic [SHIFT_W-1:0]          leak_shift;
    step_cfg_t [NUM_CLASSES-1:0] sign_step;
    step_cfg_t [NUM_CLASSES-1:0] mag_step;
    logic [BOUND_W-1:0]          good_bound;
    logic [BOUND_W-1:0]          bad_bound;
  } gear_cfg_t;

  typedef struct packed {
    logic signed [6:0]  low_power;
    logic [3:0]         improper_shift;
    logic [3:0]         revert_count;
    logic [15:0]        acq_updates;
    logic [COUNT_W-1:0] clip_limit;
  } qual_cfg_t;

  // every setting of one block, sampled at its first beat
  typedef struct packed {
    logic            enabled;
    logic            magnitude;
    logic            gear;       // gear in force at the block start
    gear_cfg_t [1:0] gears;
    qual_cfg_t       qual;
  } blk_cfg_t;

  // ==========================================================================
  // Reset values
  // ==========================================================================

  // verilog_format: off
  localparam bit MAGNITUDE_RESET    = 1'b1;
  localparam int ACQ_BLOCK_LOG2     = 12;
  localparam int TRK_BLOCK_LOG2     = 16;
  localparam int UP_RUN_RESET       = 3;
  localparam int LEAK_SHIFT_RESET   = 8;
  localparam int IMPROPER_SHIFT     = 2;
  localparam int REVERT_COUNT_RESET = 4;
  localparam int ACQ_UPDATES_RESET  = 48;
  localparam int CLIP_LIMIT_RESET   = 16;
  // verilog_format: on

  // (q_min, q_max, q_init) of offsets and taps; sign-mode figures are for
  // C = 18 and move with the coefficient width
  // verilog_format: off
  localparam int SIGN_ACQ_BASE[NUM_CLASSES][3] = '{'{0, 10, 8}, '{2, 12, 10}};
  localparam int SIGN_TRK_BASE[NUM_CLASSES][3] = '{'{0, 3, 2}, '{2, 5, 4}};
  localparam int MAG_ACQ_RESET[NUM_CLASSES][3] = '{'{0, 3, 0}, '{0, 3, 0}};
  localparam int MAG_TRK_RESET[NUM_CLASSES][3] = '{'{2, 4, 3}, '{2, 4, 3}};
  localparam int STEP_BASE_COEF_W              = 18;
  // verilog_format: on

  // guard bounds at METRIC_FRAC fraction bits
  // verilog_format: off
  localparam int GOOD_BOUND_ACQ = 32'h0000_4000;
  localparam int BAD_BOUND_ACQ  = 32'h0001_0000;
  localparam int GOOD_BOUND_TRK = 32'h0000_1000;
  localparam int BAD_BOUND_TRK  = 32'h0000_2000;
  // verilog_format: on

  function automatic logic [Q_W-1:0] q_limit(chg_iqc_cfg_t cfg, int value);
    int limited;
    limited = value;
    if (limited < 0) limited = 0;
    if (limited > int'(cfg.coef_w) - 2) limited = int'(cfg.coef_w) - 2;
    return Q_W'(limited);
  endfunction

  function automatic step_cfg_t step_reset(chg_iqc_cfg_t cfg, bit tracking, bit magnitude, int cls);
    step_cfg_t step;
    int        bound[3];
    for (int which = 0; which < 3; which++) begin
      if (magnitude) begin
        bound[which] = tracking ? MAG_TRK_RESET[cls][which] : MAG_ACQ_RESET[cls][which];
      end else begin
        bound[which] = (tracking ? SIGN_TRK_BASE[cls][which] : SIGN_ACQ_BASE[cls][which])
            + int'(cfg.coef_w) - STEP_BASE_COEF_W;
      end
    end
    step.q_min  = q_limit(cfg, bound[0]);
    step.q_max  = q_limit(cfg, bound[1]);
    step.q_init = q_limit(cfg, bound[2]);
    return step;
  endfunction

  function automatic gear_cfg_t gear_reset(chg_iqc_cfg_t cfg, bit tracking);
    gear_cfg_t gear;
    gear.block_log2 = SHIFT_W'(tracking ? TRK_BLOCK_LOG2 : ACQ_BLOCK_LOG2);
    gear.up_run     = RUN_W'(UP_RUN_RESET);
    gear.leak_shift = SHIFT_W'(LEAK_SHIFT_RESET);
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      gear.sign_step[cls] = step_reset(cfg, tracking, 1'b0, cls);
      gear.mag_step[cls]  = step_reset(cfg, tracking, 1'b1, cls);
    end
    gear.good_bound = BOUND_W'(tracking ? GOOD_BOUND_TRK : GOOD_BOUND_ACQ);
    gear.bad_bound  = BOUND_W'(tracking ? BAD_BOUND_TRK : BAD_BOUND_ACQ);
    return gear;
  endfunction

  // low power below -48 dBFS
  function automatic qual_cfg_t qual_reset(chg_iqc_cfg_t cfg);
    qual_cfg_t qual;
    qual.low_power      = 7'(2 * int'(cfg.width) - 17);
    qual.improper_shift = 4'(IMPROPER_SHIFT);
    qual.revert_count   = 4'(REVERT_COUNT_RESET);
    qual.acq_updates    = 16'(ACQ_UPDATES_RESET);
    qual.clip_limit     = COUNT_W'(CLIP_LIMIT_RESET);
    return qual;
  endfunction

  // ==========================================================================
  // Register map (byte addresses)
  // ==========================================================================

  // verilog_format: off
  localparam logic [APB_ADDR_W-1:0] ADDR_ID          = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_CONFIG      = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_TIMING      = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL        = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS      = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS  = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE  = 12'h018;
  localparam logic [APB_ADDR_W-1:0] ADDR_OVR_STICKY  = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] ADDR_VERDICT     = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_METRIC      = 12'h024;
  localparam logic [APB_ADDR_W-1:0] ADDR_QUAL        = 12'h028;
  localparam logic [APB_ADDR_W-1:0] ADDR_CLIP_LIMIT  = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] ADDR_GEAR_ACQ    = 12'h040;
  localparam logic [APB_ADDR_W-1:0] ADDR_GEAR_TRK    = 12'h060;
  localparam logic [APB_ADDR_W-1:0] ADDR_COUNTERS    = 12'h080;
  localparam logic [APB_ADDR_W-1:0] ADDR_CLAMP       = 12'h0C0;
  localparam logic [APB_ADDR_W-1:0] ADDR_CLAMP_FORCE = 12'h0D0;
  localparam logic [APB_ADDR_W-1:0] ADDR_STAT_BLOCK  = 12'h100;
  localparam logic [APB_ADDR_W-1:0] ADDR_STAT_LAG    = 12'h200;
  localparam logic [APB_ADDR_W-1:0] ADDR_BANK_ACTIVE = 12'h800;
  localparam logic [APB_ADDR_W-1:0] ADDR_BANK_SHADOW = 12'h880;
  localparam logic [APB_ADDR_W-1:0] ADDR_BANK_GOOD   = 12'h900;
  // verilog_format: on

  localparam logic [REG_W-1:0] ID_VALUE = 32'h4348_5101;

endpackage
