// ============================================================================
// chg_iqc_regs_read.sv : read data of the I/Q corrector registers
// ============================================================================

module chg_iqc_regs_read #(
    parameter chg_iqc_pkg::chg_iqc_cfg_t CFG      = chg_iqc_pkg::CFG_SELECTED,
    parameter type                       ctrl_t   = logic,
    parameter type                       snap_t   = logic,
    parameter type                       bank_t   = logic,
    parameter type                       econst_t = logic,
    parameter type                       clamp_t  = logic
) (
    // access
    input chg_iqc_regs_pkg::decode_t decode_q,
    // settings and state
    input ctrl_t ctrl,
    input logic [chg_iqc_pkg::NUM_CAUSES-1:0] irq_enable,
    input logic [chg_iqc_pkg::REG_W-1:0] status_word,
    input chg_iqc_pkg::blk_cfg_t win_cfg,
    // readback
    input snap_t snap,
    input bank_t active,
    input econst_t active_e,
    input bank_t shadow,
    input bank_t last_good,
    input clamp_t clamp_force,
    // events
    input logic [CFG.samples-1:0] ovr_sticky,
    input logic [chg_iqc_pkg::REG_W-1:0] verdict_word,
    input logic [chg_iqc_pkg::REG_W-1:0] metric_word,
    input logic [chg_iqc_pkg::NUM_COUNTERS-1:0][chg_iqc_pkg::REG_W-1:0] counters,
    input logic [chg_iqc_pkg::NUM_CAUSES-1:0] irq_status,
    output logic [chg_iqc_pkg::REG_W-1:0] read_data
);

  import chg_iqc_pkg::*;
  import chg_iqc_regs_pkg::*;

  localparam int TAPS = CFG.taps;
  localparam int COEF_W = CFG.coef_w;
  localparam int FIELDS = num_fields(CFG);
  localparam int WIDE_W = 2 * REG_W;

  typedef logic signed [COEF_W-1:0] coef_word_t;

  // fields in bank order: dI, dQ, then the real and imaginary part of each tap
  function automatic coef_word_t field_of(bank_t bank, logic [WORD_W-1:0] field);
    coef_word_t value;
    value = '0;
    for (int index = 0; index < FIELDS; index++) begin
      if (field == WORD_W'(index)) begin
        if (index == 0) begin
          value = bank.d_i;
        end else if (index == 1) begin
          value = bank.d_q;
        end else if (index % 2 == 0) begin
          value = bank.w[(index-2)/2].re;
        end else begin
          value = bank.w[(index-2)/2].im;
        end
      end
    end
    return value;
  endfunction

  // ==========================================================================
  // Fixed words
  // ==========================================================================

  logic [REG_W-1:0] config_word;
  logic [REG_W-1:0] timing_word;

  always_comb begin
    config_word                                       = '0;
    config_word[CONFIG_SAMPLES_LSB+:CONFIG_SAMPLES_W] = CONFIG_SAMPLES_W'(CFG.samples);
    config_word[CONFIG_WIDTH_LSB+:CONFIG_FIELD_W]     = CONFIG_FIELD_W'(CFG.width);
    config_word[CONFIG_TAPS_LSB+:CONFIG_FIELD_W]      = CONFIG_FIELD_W'(CFG.taps);
    config_word[CONFIG_COEF_W_LSB+:CONFIG_FIELD_W]    = CONFIG_FIELD_W'(CFG.coef_w);
  end

  always_comb begin
    timing_word                                       = '0;
    timing_word[TIMING_LATENCY_LSB+:TIMING_LATENCY_W] = TIMING_LATENCY_W'(LATENCY);
    timing_word[TIMING_LEAD_LSB+:TIMING_LEAD_W]       = TIMING_LEAD_W'(lead_beats(CFG));
    timing_word[TIMING_GUARD_LSB+:TIMING_GUARD_W]     = TIMING_GUARD_W'(GUARD_BEATS);
    timing_word[TIMING_DONE_LSB+:TIMING_DONE_W]       = TIMING_DONE_W'(DONE_DELAY);
  end

  // ==========================================================================
  // Settings
  // ==========================================================================

  logic      [ REG_W-1:0] ctrl_word;
  logic      [ REG_W-1:0] qual_word;
  logic      [ REG_W-1:0] gear_word;
  gear_cfg_t              gear_view;
  step_cfg_t              step_view;
  logic      [WORD_W-1:0] step_index;

  always_comb begin
    ctrl_word = '0;
    ctrl_word[CTRL_ENABLE]    = ctrl.enable;
    ctrl_word[CTRL_MAGNITUDE] = ctrl.magnitude;
  end

  always_comb begin
    qual_word                                                           = '0;
    qual_word[QUAL_LOW_POWER_LSB+:$bits(ctrl.qual.low_power)]           = ctrl.qual.low_power;
    qual_word[QUAL_IMPROPER_SHIFT_LSB+:$bits(ctrl.qual.improper_shift)] = ctrl.qual.improper_shift;
    qual_word[QUAL_REVERT_COUNT_LSB+:$bits(ctrl.qual.revert_count)]     = ctrl.qual.revert_count;
    qual_word[QUAL_ACQ_UPDATES_LSB+:$bits(ctrl.qual.acq_updates)]       = ctrl.qual.acq_updates;
  end

  // gear words
  always_comb begin
    gear_view  = ctrl.gear[decode_q.gear];
    step_index = decode_q.word - WORD_W'(GEAR_WORD_STEP);
    if (step_index[STEP_INDEX_MAGNITUDE]) begin
      step_view = gear_view.mag_step[step_index[STEP_INDEX_CLASS]];
    end else begin
      step_view = gear_view.sign_step[step_index[STEP_INDEX_CLASS]];
    end

    gear_word = '0;
    unique case (decode_q.word)
      WORD_W'(GEAR_WORD_BLOCK): begin
        gear_word[GEAR_BLOCK_LOG2_LSB+:SHIFT_W] = gear_view.block_log2;
        gear_word[GEAR_UP_RUN_LSB+:RUN_W]       = gear_view.up_run;
        gear_word[GEAR_LEAK_SHIFT_LSB+:SHIFT_W] = gear_view.leak_shift;
      end
      WORD_W'(GEAR_WORD_GOOD): gear_word = REG_W'(gear_view.good_bound);
      WORD_W'(GEAR_WORD_BAD):  gear_word = REG_W'(gear_view.bad_bound);
      default: begin
        gear_word[STEP_Q_MIN_LSB+:Q_W]  = step_view.q_min;
        gear_word[STEP_Q_MAX_LSB+:Q_W]  = step_view.q_max;
        gear_word[STEP_Q_INIT_LSB+:Q_W] = step_view.q_init;
      end
    endcase
  end

  // ==========================================================================
  // Statistics and bank constant
  // ==========================================================================

  logic [WIDE_W-1:0] wide_value;
  logic [ REG_W-1:0] info_word;
  logic [ REG_W-1:0] stat_word;

  always_comb begin
    info_word                               = '0;
    info_word[INFO_BLOCK_LOG2_LSB+:SHIFT_W] = win_cfg.gears[win_cfg.gear].block_log2;
    info_word[INFO_ENABLED]                 = win_cfg.enabled;
    info_word[INFO_MAGNITUDE]               = win_cfg.magnitude;
    info_word[INFO_GEAR]                    = win_cfg.gear;
  end

  // sums wider than a word, sign-extended to two
  always_comb begin
    wide_value = '0;
    unique case (decode_q.sel)
      SEL_STAT_BLOCK: begin
        unique case (decode_q.word[2:1])
          2'(STAT_SUM_I / 2): wide_value = WIDE_W'($signed(snap.sum_i));
          2'(STAT_SUM_Q / 2): wide_value = WIDE_W'($signed(snap.sum_q));
          default:            wide_value = '0;
        endcase
      end
      SEL_STAT_LAG: begin
        for (int lag = 0; lag < TAPS; lag++) begin
          if (decode_q.lag == LAG_W'(lag)) begin
            unique case (decode_q.word[2:1])
              2'(LAG_PAIR_II): wide_value = WIDE_W'($signed(snap.lag[lag].ii));
              2'(LAG_PAIR_QQ): wide_value = WIDE_W'($signed(snap.lag[lag].qq));
              2'(LAG_PAIR_IQ): wide_value = WIDE_W'($signed(snap.lag[lag].iq));
              2'(LAG_PAIR_QI): wide_value = WIDE_W'($signed(snap.lag[lag].qi));
              default:         ;
            endcase
          end
        end
      end
      SEL_ECONST: begin
        unique case (decode_q.word[1])
          1'(ECONST_PAIR_I): wide_value = WIDE_W'($signed(active_e.i));
          1'(ECONST_PAIR_Q): wide_value = WIDE_W'($signed(active_e.q));
          default:           ;
        endcase
      end
      default: wide_value = '0;
    endcase
  end

  always_comb begin
    unique case (decode_q.word)
      WORD_W'(STAT_CLIP_COUNT): stat_word = REG_W'(snap.clip_count);
      WORD_W'(STAT_SAT_COUNT): stat_word = REG_W'(snap.sat_count);
      WORD_W'(STAT_INFO): stat_word = info_word;
      default: stat_word = decode_q.word[0] ? wide_value[WIDE_W-1:REG_W] : wide_value[REG_W-1:0];
    endcase
  end

  // ==========================================================================
  // Banks, clamps and counters
  // ==========================================================================

  bank_t                  bank_view;
  clamp_t                 clamp_view;
  coef_word_t             coef_value;
  coef_word_t             clamp_value;
  logic       [REG_W-1:0] counter_word;

  always_comb begin
    unique case (decode_q.sel)
      SEL_BANK_SHADOW: bank_view = shadow;
      SEL_BANK_GOOD:   bank_view = last_good;
      default:         bank_view = active;
    endcase
    coef_value = field_of(bank_view, decode_q.word);

    clamp_view = (decode_q.sel == SEL_CLAMP_FORCE) ? clamp_force : ctrl.clamp;
    if (decode_q.word[CLAMP_INDEX_MAX]) begin
      clamp_value = clamp_view[decode_q.word[CLAMP_INDEX_CLASS]].max;
    end else begin
      clamp_value = clamp_view[decode_q.word[CLAMP_INDEX_CLASS]].min;
    end
  end

  // compare select, NUM_COUNTERS is not a power of two
  always_comb begin
    counter_word = '0;
    for (int index = 0; index < NUM_COUNTERS; index++) begin
      if (decode_q.word == WORD_W'(index)) counter_word = counters[index];
    end
  end

  // ==========================================================================
  // Read data
  // ==========================================================================

  always_comb begin
    unique case (decode_q.sel)
      SEL_ID: read_data = ID_VALUE;
      SEL_CONFIG: read_data = config_word;
      SEL_TIMING: read_data = timing_word;
      SEL_CTRL: read_data = ctrl_word;
      SEL_STATUS: read_data = status_word;
      SEL_IRQ_STATUS: read_data = REG_W'(irq_status);
      SEL_IRQ_ENABLE: read_data = REG_W'(irq_enable);
      SEL_OVR_STICKY: read_data = REG_W'(ovr_sticky);
      SEL_VERDICT: read_data = verdict_word;
      SEL_METRIC: read_data = metric_word;
      SEL_QUAL: read_data = qual_word;
      SEL_CLIP_LIMIT: read_data = REG_W'(ctrl.qual.clip_limit);
      SEL_GEAR: read_data = gear_word;
      SEL_COUNTER: read_data = counter_word;
      SEL_CLAMP, SEL_CLAMP_FORCE: read_data = REG_W'(clamp_value);
      SEL_STAT_BLOCK: read_data = stat_word;
      SEL_STAT_LAG, SEL_ECONST:
      read_data = decode_q.word[0] ? wide_value[WIDE_W-1:REG_W] : wide_value[REG_W-1:0];
      SEL_BANK_ACTIVE, SEL_BANK_SHADOW, SEL_BANK_GOOD: read_data = REG_W'(coef_value);
      default: read_data = '0;
    endcase
  end

  // The writable flag serves the access checks only, and the snapshot info
  // shows just the enable, mode, gear and length of its block.
  logic unused_fields;

  assign unused_fields = ^{decode_q.writable, win_cfg};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic [REG_W-1:0] check_coef_word;

  assign check_coef_word = REG_W'($signed(read_data[COEF_W-1:0]));

  always_comb begin
    if (decode_q.sel == SEL_NONE) begin
      assert (read_data == '0)
      else $error("chg_iqc_regs_read: data for an unmapped word");
    end
    if (decode_q.sel inside {SEL_BANK_ACTIVE, SEL_BANK_SHADOW, SEL_BANK_GOOD, SEL_CLAMP,
                             SEL_CLAMP_FORCE}) begin
      assert (read_data == check_coef_word)
      else $error("chg_iqc_regs_read: coefficient word not sign-extended");
    end
  end
`endif

endmodule
