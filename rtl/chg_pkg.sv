// ============================================================================
// chg_pkg.sv : configuration, formats and register map
// ============================================================================

package chg_pkg;

  // ==========================================================================
  // Configuration
  // ==========================================================================

  typedef struct packed {
    int unsigned lanes;
    int unsigned width;
    int unsigned coef_w;
  } chg_cfg_t;

  // shipped builds
  // verilog_format: off
  localparam chg_cfg_t CFG_DEFAULT   = '{lanes: 8,  width: 12, coef_w: 18};
  localparam chg_cfg_t CFG_B2W8C14   = '{lanes: 2,  width: 8,  coef_w: 14};
  localparam chg_cfg_t CFG_B4W14C20  = '{lanes: 4,  width: 14, coef_w: 20};
  localparam chg_cfg_t CFG_B16W14C20 = '{lanes: 16, width: 14, coef_w: 20};
  localparam chg_cfg_t CFG_B16W8C14  = '{lanes: 16, width: 8,  coef_w: 14};
  localparam chg_cfg_t CFG_B2W14C20  = '{lanes: 2,  width: 14, coef_w: 20};
  // verilog_format: on

  // build of the top when none is named (CHG_BUILD selects another)
`ifdef CHG_BUILD
  localparam chg_cfg_t CFG_SELECTED = `CHG_BUILD;
`else
  localparam chg_cfg_t CFG_SELECTED = CFG_DEFAULT;
`endif

  // ==========================================================================
  // Fixed figures
  // ==========================================================================

  // verilog_format: off
  localparam int LATENCY        = 8;
  localparam int GUARD_WORDS    = 128;
  localparam int BLOCK_LOG2_MIN = 8;
  localparam int BLOCK_LOG2_MAX = 24;
  localparam int MEAN_FRAC      = 4;
  localparam int COUNT_W        = 25;
  localparam int Q_W            = 5;
  localparam int RUN_W          = 3;
  localparam int SHIFT_W        = 5;
  localparam int BOUND_W        = 32;
  localparam int REG_W          = 32;
  localparam int APB_ADDR_W     = 12;
  localparam int NUM_FIELDS     = 4;
  localparam int NUM_REASONS    = 6;
  localparam int NUM_CAUSES     = 9;
  localparam int SNAP_DELAY     = 5;
  localparam int SEQ_EXTRA      = 52;
  localparam int HOLD_EXTRA     = 3;
  localparam int SPAN_W         = 3;
  localparam int FAR_LAG_MIN    = 2;
  localparam int FAR_LAG_MAX    = 3;
  localparam int FAR_LAG_W      = 2;
  localparam int STEP_SHIFT_W   = 6;
  localparam int DC_SHIFT       = 6;
  // verilog_format: on

  // coefficient fields, in bank order
  localparam int FIELD_K = 0;
  localparam int FIELD_G = 1;
  localparam int FIELD_S = 2;
  localparam int FIELD_B = 3;

  // freeze reasons, in status order
  // verilog_format: off
  localparam int REASON_DISABLED   = 0;
  localparam int REASON_ABORTED    = 1;
  localparam int REASON_LOW_POWER  = 2;
  localparam int REASON_CLIPPING   = 3;
  localparam int REASON_DEGENERATE = 4;
  localparam int REASON_COHERENT   = 5;
  // verilog_format: on

  // interrupt causes, in status order
  // verilog_format: off
  localparam int CAUSE_BLOCK_DONE  = 0;
  localparam int CAUSE_SWAP        = 1;
  localparam int CAUSE_COMMIT_DONE = 2;
  localparam int CAUSE_GEAR_CHANGE = 3;
  localparam int CAUSE_FREEZE      = 4;
  localparam int CAUSE_REVERT      = 5;
  localparam int CAUSE_OVERRANGE   = 6;
  localparam int CAUSE_STREAM_GAP  = 7;
  localparam int CAUSE_OUT_SAT     = 8;
  // verilog_format: on

  // ==========================================================================
  // Derived widths
  // ==========================================================================

  function automatic int lane_bits(chg_cfg_t cfg);
    return (cfg.lanes > 2) ? $clog2(cfg.lanes) : 1;
  endfunction

  function automatic int slot_w(chg_cfg_t cfg);
    return (cfg.width > 8) ? 16 : 8;
  endfunction

  function automatic int k_frac(chg_cfg_t cfg);
    return cfg.coef_w - cfg.width + 4;
  endfunction

  function automatic int tap_frac(chg_cfg_t cfg);
    return cfg.coef_w + 1;
  endfunction

  function automatic int err_frac(chg_cfg_t cfg);
    return cfg.coef_w + 4;
  endfunction

  function automatic int err_w(chg_cfg_t cfg);
    return cfg.coef_w + 7;
  endfunction

  // the B gradient of pass 2
  function automatic int grad_w(chg_cfg_t cfg);
    return cfg.coef_w + 11;
  endfunction

  function automatic int acc_w(chg_cfg_t cfg);
    return cfg.coef_w + cfg.width + 4;
  endfunction

  function automatic int mean_w(chg_cfg_t cfg);
    return cfg.width + 25;
  endfunction

  function automatic int power_w(chg_cfg_t cfg);
    return 2 * cfg.width + 23;
  endfunction

  function automatic int pair_w(chg_cfg_t cfg);
    return 2 * cfg.width + 24;
  endfunction

  function automatic int cross_w(chg_cfg_t cfg);
    return 2 * cfg.width + 24 + lane_bits(cfg);
  endfunction

  function automatic int mu_w(chg_cfg_t cfg);
    return cfg.width + MEAN_FRAC + 1;
  endfunction

  // common-mode hold pass, one lane a cycle after the updates
  function automatic int hold_len(chg_cfg_t cfg);
    return cfg.lanes + HOLD_EXTRA;
  endfunction

  function automatic int seq_len(chg_cfg_t cfg);
    return 2 * cfg.lanes + SEQ_EXTRA + hold_len(cfg);
  endfunction

  function automatic int metric_w(chg_cfg_t cfg);
    return grad_w(cfg) + lane_bits(cfg) + 2;
  endfunction

  // ==========================================================================
  // Control settings from the register file
  // ==========================================================================

  typedef struct packed {
    logic [Q_W-1:0] q_min;
    logic [Q_W-1:0] q_max;
    logic [Q_W-1:0] q_init;
  } step_cfg_t;

  typedef struct packed {
    logic [Q_W-1:0]    shift_min;
    logic [SPAN_W-1:0] shift_span;
  } mag_cfg_t;

  typedef struct packed {
    logic [SHIFT_W-1:0]         block_log2;
    logic [RUN_W-1:0]           up_run;
    logic [SHIFT_W-1:0]         leak_shift;
    step_cfg_t [NUM_FIELDS-1:0] step;
    mag_cfg_t [NUM_FIELDS-1:0]  mag;
    logic [BOUND_W-1:0]         good_bound;
    logic [BOUND_W-1:0]         revert_bound;
  } gear_cfg_t;

  typedef struct packed {
    logic signed [5:0]  low_power;
    logic [SHIFT_W-1:0] degen_shift;
    logic [SHIFT_W-1:0] coh_shift;
    logic [SHIFT_W-1:0] mean_shift;
    logic [SHIFT_W-1:0] b_det_shift;
    logic [SHIFT_W-1:0] b_sens_shift;
    logic [SHIFT_W-1:0] s_sens_shift;
    logic [COUNT_W-1:0] clip_limit;
    logic [3:0]         revert_count;
    logic [15:0]        acq_updates;
  } qual_cfg_t;

  // ==========================================================================
  // Register map (byte addresses)
  // ==========================================================================

  // verilog_format: off
  localparam logic [APB_ADDR_W-1:0] ADDR_ID          = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_CONFIG      = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL        = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS      = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS  = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE  = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_OVR_STICKY  = 12'h018;
  localparam logic [APB_ADDR_W-1:0] ADDR_VERDICT     = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] ADDR_METRIC      = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_QUAL        = 12'h024;
  localparam logic [APB_ADDR_W-1:0] ADDR_CLIP_LIMIT  = 12'h028;
  localparam logic [APB_ADDR_W-1:0] ADDR_GUARD       = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] ADDR_FREEZE      = 12'h030;
  localparam logic [APB_ADDR_W-1:0] ADDR_GEAR_ACQ    = 12'h040;
  localparam logic [APB_ADDR_W-1:0] ADDR_GEAR_TRK    = 12'h060;
  localparam logic [APB_ADDR_W-1:0] ADDR_COUNTERS    = 12'h080;
  localparam logic [APB_ADDR_W-1:0] ADDR_CLAMP       = 12'h0C0;
  localparam logic [APB_ADDR_W-1:0] ADDR_CLAMP_FORCE = 12'h0E0;
  localparam logic [APB_ADDR_W-1:0] ADDR_STAT_GLOBAL = 12'h100;
  localparam logic [APB_ADDR_W-1:0] ADDR_STAT_LANE   = 12'h400;
  localparam logic [APB_ADDR_W-1:0] ADDR_BANK_ACTIVE = 12'h800;
  localparam logic [APB_ADDR_W-1:0] ADDR_BANK_SHADOW = 12'h900;
  localparam logic [APB_ADDR_W-1:0] ADDR_BANK_GOOD   = 12'hA00;
  // verilog_format: on

  localparam logic [REG_W-1:0] ID_VALUE = 32'h4348_4701;

  localparam int NUM_COUNTERS = 12;

  // ==========================================================================
  // Reset values of the settings
  // ==========================================================================

  // Step bounds (q_min, q_max, q_init) of K, G, S and B at C = 18 and eight
  // lanes. Every field moves with the coefficient width of other builds.
  // verilog_format: off
  localparam int STEP_ACQ_BASE[NUM_FIELDS][3] = '{'{2, 12, 8}, '{6, 11, 8}, '{6, 11, 7}, '{2, 11, 7}};
  localparam int STEP_TRK_BASE[NUM_FIELDS][3] = '{'{0, 2, 2}, '{2, 6, 6}, '{3, 6, 6}, '{0, 3, 3}};
  localparam int STEP_BASE_COEF_W             = 18;
  // verilog_format: on

  // verilog_format: off
  localparam int ACQ_BLOCK_LOG2_RESET = 14;
  localparam int TRK_BLOCK_LOG2_RESET = 16;
  localparam int UP_RUN_RESET         = 2;
  localparam int TRK_UP_RUN_RESET     = 3;
  localparam int LEAK_SHIFT_RESET     = 0;
  // verilog_format: on

  // Magnitude-mode shift bounds (shift_min, shift_span) for K, G, S and B.
  // The error and the coefficient scale alike with the build, so one set
  // serves every build but the acquisition span of S at sixteen lanes.
  localparam int MAG_ACQ_RESET[NUM_FIELDS][2] = '{'{1, 3}, '{0, 7}, '{0, 7}, '{0, 7}};
  localparam int MAG_TRK_RESET[NUM_FIELDS][2] = '{'{2, 0}, '{3, 0}, '{0, 0}, '{8, 0}};

  function automatic logic [Q_W-1:0] step_limit(chg_cfg_t cfg, int value);
    int limited;
    limited = value;
    if (limited < 0) limited = 0;
    if (limited > int'(cfg.coef_w) - 2) limited = int'(cfg.coef_w) - 2;
    return Q_W'(limited);
  endfunction

  // Offsets of (q_min, q_max, q_init) of K at 16 lanes, where the block means
  // carry input near fs/16 into K
  localparam int K_WIDE_ACQ[3] = '{3, 0, 0};
  localparam int K_WIDE_TRK[3] = '{4, 3, 3};

  // The skew floor drops at 16 lanes, where the smoothest skew pattern
  // reaches e_s four times weaker than at eight. The 14-bit builds of two and
  // four lanes track G and S with floors 2 lower, below the tone limit cycle
  // that the default floors leave.
  function automatic int step_offset(chg_cfg_t cfg, bit tracking, int field, int which);
    int offset;
    offset = int'(cfg.coef_w) - STEP_BASE_COEF_W;
    if (field == FIELD_S && which == 0 && cfg.lanes > 8) begin
      offset -= 2 * (lane_bits(cfg) - 3);
    end
    if (field == FIELD_K && cfg.lanes > 8) begin
      offset += tracking ? K_WIDE_TRK[which] : K_WIDE_ACQ[which];
    end
    if ((field == FIELD_G || field == FIELD_S) && tracking && which == 0
        && cfg.width >= 14 && cfg.lanes <= 4) begin
      offset -= 2;
    end
    return offset;
  endfunction

  function automatic step_cfg_t step_reset(chg_cfg_t cfg, bit tracking, int field);
    step_cfg_t step;
    int        bound[3];
    for (int which = 0; which < 3; which++) begin
      bound[which] = (tracking ? STEP_TRK_BASE[field][which] : STEP_ACQ_BASE[field][which])
          + step_offset(cfg, tracking, field, which);
    end
    step.q_min  = step_limit(cfg, bound[0]);
    step.q_max  = step_limit(cfg, bound[1]);
    step.q_init = step_limit(cfg, bound[2]);
    return step;
  endfunction

  function automatic gear_cfg_t gear_reset(chg_cfg_t cfg, bit tracking);
    gear_cfg_t gear;
    gear.block_log2 = SHIFT_W'(tracking ? TRK_BLOCK_LOG2_RESET : ACQ_BLOCK_LOG2_RESET);
    gear.up_run     = RUN_W'(tracking ? TRK_UP_RUN_RESET : UP_RUN_RESET);
    gear.leak_shift = SHIFT_W'(LEAK_SHIFT_RESET);
    for (int field = 0; field < NUM_FIELDS; field++) begin
      gear.step[field] = step_reset(cfg, tracking, field);
    end
    for (int field = 0; field < NUM_FIELDS; field++) begin
      gear.mag[field].shift_min  = Q_W'(tracking ? MAG_TRK_RESET[field][0] : MAG_ACQ_RESET[field][0]);
      gear.mag[field].shift_span = SPAN_W'(tracking ? MAG_TRK_RESET[field][1] : MAG_ACQ_RESET[field][1]);
    end

    // At sixteen lanes S acquires at SHIFT_MIN, because a shift raised at a
    // sign change there held the smooth skew patterns back on tones.
    if (!tracking && cfg.lanes == 16) begin
      gear.mag[FIELD_S].shift_span = '0;
    end

    gear.good_bound   = BOUND_W'(cfg.lanes) << (err_frac(cfg) - 3);
    gear.revert_bound = BOUND_W'(cfg.lanes) << (err_frac(cfg) - 2);
    return gear;
  endfunction

  localparam int DEGEN_SHIFT_BASE = 18;

  // DEGEN_SHIFT drops by two at each doubling of the lanes, which keeps the
  // frozen band around the multiples of fs/(2*LANES) equally wide on every
  // build.
  function automatic qual_cfg_t qual_reset(chg_cfg_t cfg);
    qual_cfg_t qual;
    qual.low_power    = 6'sd4;
    qual.degen_shift  = SHIFT_W'(DEGEN_SHIFT_BASE - 2 * $clog2(cfg.lanes));
    qual.coh_shift    = 5'd4;
    qual.mean_shift   = 5'd6;
    qual.b_det_shift  = 5'd10;
    qual.b_sens_shift = 5'd4;
    qual.s_sens_shift = 5'd10;
    qual.clip_limit   = 25'd16;
    qual.revert_count = 4'd4;
    qual.acq_updates  = 16'd64;
    return qual;
  endfunction

endpackage
