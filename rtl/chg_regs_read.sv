// ============================================================================
// chg_regs_read.sv : read data of the register map
// ============================================================================

module chg_regs_read #(
    parameter chg_pkg::chg_cfg_t CFG        = chg_pkg::CFG_DEFAULT,
    parameter type               status_t   = logic,
    parameter type               snap_t     = logic,
    parameter type               bank_t     = logic,
    parameter type               clamp_t    = logic,
    parameter type               blk_info_t = logic,
    parameter type               decode_t   = logic
) (
    input  logic                                                               clk,
    input  logic                                                               rst_n,
    // access
    input  decode_t                                                            decode_q,
    input  logic                                                               read_ok,
    input  logic               [                      1:0]                     step_index,
    input  logic               [                      1:0]                     clamp_index,
    // settings
    input  logic                                                               enable,
    input  logic                                                               magnitude,
    input  chg_pkg::gear_cfg_t [                      1:0]                     gear,
    input  chg_pkg::qual_cfg_t                                                 qual,
    input  clamp_t                                                             clamp,
    input  logic               [  chg_pkg::NUM_CAUSES-1:0]                     irq_enable,
    // state shown to software
    input  status_t                                                            status,
    input  blk_info_t                                                          blk_info,
    input  snap_t                                                              snap,
    input  logic                                                               snap_valid,
    input  bank_t                                                              active,
    input  bank_t                                                              shadow,
    input  bank_t                                                              last_good,
    input  clamp_t                                                             clamp_force,
    input  logic               [            CFG.lanes-1:0]                     ovr_sticky,
    // events
    input  logic               [       chg_pkg::REG_W-1:0]                     verdict_word,
    input  logic               [       chg_pkg::REG_W-1:0]                     metric_word,
    input  logic               [chg_pkg::NUM_COUNTERS-1:0][chg_pkg::REG_W-1:0] counters,
    input  logic               [  chg_pkg::NUM_CAUSES-1:0]                     irq_status,
    output logic               [       chg_pkg::REG_W-1:0]                     read_data
);

  import chg_pkg::*;
  import chg_regs_pkg::*;

  localparam int LANES = CFG.lanes;
  localparam int COEF_W = CFG.coef_w;
  localparam int WIDE_W = 2 * REG_W;

  // ==========================================================================
  // Statistics view
  // ==========================================================================

  logic [WIDE_W-1:0] stat_wide;
  logic              stat_low;
  logic              stat_high;
  logic [ REG_W-1:0] hold_q;
  logic              snap_taken_q;

  always_comb begin
    stat_wide = '0;
    stat_low  = 1'b0;
    stat_high = 1'b0;
    if (decode_q.sel == SEL_STAT_LANE) begin
      stat_low  = !decode_q.word[0];
      stat_high = decode_q.word[0];
      unique case (decode_q.word >> 1)
        WORD_W'(STAT_MEAN):  stat_wide = WIDE_W'($signed(snap.mean[decode_q.lane]));
        WORD_W'(STAT_POWER): stat_wide = WIDE_W'(snap.power[decode_q.lane]);
        WORD_W'(STAT_PAIR):  stat_wide = WIDE_W'($signed(snap.pair[decode_q.lane]));
        WORD_W'(STAT_LAG):   stat_wide = WIDE_W'($signed(snap.lag[decode_q.lane]));
        WORD_W'(STAT_ALT):   stat_wide = WIDE_W'($signed(snap.alt[decode_q.lane]));
        WORD_W'(STAT_FAR):   stat_wide = WIDE_W'($signed(snap.far_sum[decode_q.lane]));
        default:             stat_wide = '0;
      endcase
    end else if (decode_q.sel == SEL_STAT_GLOBAL && decode_q.word < WORD_W'(STAT_CLIP_COUNT)) begin
      stat_low  = !decode_q.word[0];
      stat_high = decode_q.word[0];
      unique case (decode_q.word >> 1)
        WORD_W'(STAT_NEAR_SUM): stat_wide = WIDE_W'($signed(snap.near_sum));
        WORD_W'(STAT_WIDE_SUM): stat_wide = WIDE_W'($signed(snap.wide_sum));
        default:                stat_wide = '0;
      endcase
    end
  end

  // holding register for the high words
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= '0;
    end else if (read_ok && stat_low) begin
      hold_q <= stat_wide[WIDE_W-1:REG_W];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_taken_q <= 1'b0;
    end else if (snap_valid) begin
      snap_taken_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Read data
  // ==========================================================================

  logic        [ REG_W-1:0] config_word;
  logic        [ REG_W-1:0] status_word;
  logic        [ REG_W-1:0] gear_word;
  logic        [ REG_W-1:0] stat_word;
  logic        [ REG_W-1:0] snap_info_word;
  logic        [ REG_W-1:0] counter_word;
  bank_t                    bank_view;
  clamp_t                   clamp_view;
  gear_cfg_t                gear_view;
  logic signed [COEF_W-1:0] coef_value;
  logic signed [COEF_W-1:0] clamp_value;

  always_comb begin
    config_word = '0;
    config_word[CONFIG_LANES_LSB+:CONFIG_FIELD_W] = CONFIG_FIELD_W'(LANES);
    config_word[CONFIG_WIDTH_LSB+:CONFIG_FIELD_W] = CONFIG_FIELD_W'(CFG.width);
    config_word[CONFIG_COEF_W_LSB+:CONFIG_FIELD_W] = CONFIG_FIELD_W'(COEF_W);
    config_word[CONFIG_LATENCY_LSB+:CONFIG_LATENCY_W] = CONFIG_LATENCY_W'(LATENCY);
  end

  always_comb begin
    status_word = '0;
    status_word[STATUS_ENGINE_OWNS] = status.engine_owns;
    status_word[STATUS_SWAP_PENDING] = status.swap_pending;
    status_word[STATUS_COMMIT_PENDING] = status.commit_pending;
    status_word[STATUS_GEAR] = status.gear;
    status_word[STATUS_ARMED] = status.armed;
    status_word[STATUS_BLOCK_ENABLED] = blk_info.enabled;
    status_word[STATUS_BAD_RUN_LSB+:$bits(status.bad_run)] = status.bad_run;
    status_word[STATUS_BLOCK_LOG2_LSB+:SHIFT_W] = blk_info.block_log2;
  end

  // gear words
  always_comb begin
    gear_view = gear[decode_q.gear];
    gear_word = '0;
    unique case (decode_q.word)
      WORD_W'(GEAR_WORD_BLOCK): begin
        gear_word[GEAR_BLOCK_LOG2_LSB+:SHIFT_W] = gear_view.block_log2;
        gear_word[GEAR_UP_RUN_LSB+:RUN_W] = gear_view.up_run;
        gear_word[GEAR_LEAK_SHIFT_LSB+:SHIFT_W] = gear_view.leak_shift;
      end
      WORD_W'(GEAR_WORD_GOOD):   gear_word = REG_W'(gear_view.good_bound);
      WORD_W'(GEAR_WORD_REVERT): gear_word = REG_W'(gear_view.revert_bound);
      WORD_W'(GEAR_WORD_MAG): begin
        for (int field = 0; field < NUM_FIELDS; field++) begin
          gear_word[MAG_FIELD_W*field+MAG_SHIFT_MIN_LSB+:Q_W] = gear_view.mag[field].shift_min;
          gear_word[MAG_FIELD_W*field+MAG_SHIFT_SPAN_LSB+:SPAN_W] = gear_view.mag[field].shift_span;
        end
      end
      default: begin
        gear_word[STEP_Q_MIN_LSB+:Q_W]  = gear_view.step[step_index].q_min;
        gear_word[STEP_Q_MAX_LSB+:Q_W]  = gear_view.step[step_index].q_max;
        gear_word[STEP_Q_INIT_LSB+:Q_W] = gear_view.step[step_index].q_init;
      end
    endcase
  end

  // statistics words
  always_comb begin
    snap_info_word = '0;
    snap_info_word[INFO_ABORTED] = snap.aborted;
    snap_info_word[INFO_ENABLED] = snap.info.enabled;
    snap_info_word[INFO_BLOCK_LOG2_LSB+:SHIFT_W] = snap.info.block_log2;
    snap_info_word[INFO_TAKEN] = snap_taken_q || snap_valid;
    snap_info_word[INFO_FAR_LAG_LSB+:FAR_LAG_W] = snap.far_lag;

    if (stat_high) begin
      stat_word = hold_q;
    end else if (stat_low) begin
      stat_word = stat_wide[REG_W-1:0];
    end else begin
      unique case (decode_q.word)
        WORD_W'(STAT_CLIP_COUNT): stat_word = REG_W'(snap.clip_count);
        WORD_W'(STAT_SAT_COUNT):  stat_word = REG_W'(snap.sat_count);
        WORD_W'(STAT_SNAP_INFO):  stat_word = snap_info_word;
        default:                  stat_word = '0;
      endcase
    end
  end

  // bank and clamp words, sign-extended
  always_comb begin
    unique case (decode_q.sel)
      SEL_BANK_SHADOW: bank_view = shadow;
      SEL_BANK_GOOD:   bank_view = last_good;
      default:         bank_view = active;
    endcase
    unique case (decode_q.word[1:0])
      2'(FIELD_K): coef_value = bank_view[decode_q.lane].k;
      2'(FIELD_G): coef_value = bank_view[decode_q.lane].g;
      2'(FIELD_S): coef_value = bank_view[decode_q.lane].s;
      default:     coef_value = bank_view[decode_q.lane].b;
    endcase

    clamp_view  = (decode_q.sel == SEL_CLAMP_FORCE) ? clamp_force : clamp;
    clamp_value = decode_q.word[0] ? clamp_view[clamp_index].max : clamp_view[clamp_index].min;
  end

  // compare select, NUM_COUNTERS is not a power of two
  always_comb begin
    counter_word = '0;
    for (int index = 0; index < NUM_COUNTERS; index++) begin
      if (decode_q.word == WORD_W'(index)) counter_word = counters[index];
    end
  end

  always_comb begin
    read_data = '0;
    unique case (decode_q.sel)
      SEL_ID:                                          read_data = ID_VALUE;
      SEL_CONFIG:                                      read_data = config_word;
      SEL_CTRL: begin
        read_data[CTRL_ENABLE]    = enable;
        read_data[CTRL_MAGNITUDE] = magnitude;
      end
      SEL_STATUS:                                      read_data = status_word;
      SEL_IRQ_STATUS:                                  read_data = REG_W'(irq_status);
      SEL_IRQ_ENABLE:                                  read_data = REG_W'(irq_enable);
      SEL_OVR_STICKY:                                  read_data = REG_W'(ovr_sticky);
      SEL_VERDICT:                                     read_data = verdict_word;
      SEL_METRIC:                                      read_data = metric_word;
      SEL_QUAL: begin
        read_data[QUAL_LOW_POWER_LSB+:$bits(qual.low_power)] = qual.low_power;
        read_data[QUAL_DEGEN_SHIFT_LSB+:SHIFT_W] = qual.degen_shift;
        read_data[QUAL_COH_SHIFT_LSB+:SHIFT_W] = qual.coh_shift;
        read_data[QUAL_MEAN_SHIFT_LSB+:SHIFT_W] = qual.mean_shift;
      end
      SEL_CLIP_LIMIT:                                  read_data = REG_W'(qual.clip_limit);
      SEL_GUARD: begin
        read_data[GUARD_REVERT_COUNT_LSB+:$bits(qual.revert_count)] = qual.revert_count;
        read_data[GUARD_ACQ_UPDATES_LSB+:$bits(qual.acq_updates)]   = qual.acq_updates;
      end
      SEL_FREEZE: begin
        read_data[FREEZE_B_DET_SHIFT_LSB+:SHIFT_W]  = qual.b_det_shift;
        read_data[FREEZE_B_SENS_SHIFT_LSB+:SHIFT_W] = qual.b_sens_shift;
        read_data[FREEZE_S_SENS_SHIFT_LSB+:SHIFT_W] = qual.s_sens_shift;
      end
      SEL_GEAR:                                        read_data = gear_word;
      SEL_COUNTER:                                     read_data = counter_word;
      SEL_CLAMP, SEL_CLAMP_FORCE:                      read_data = REG_W'(clamp_value);
      SEL_STAT_GLOBAL, SEL_STAT_LANE:                  read_data = stat_word;
      SEL_BANK_ACTIVE, SEL_BANK_SHADOW, SEL_BANK_GOOD: read_data = REG_W'(coef_value);
      default:                                         read_data = '0;
    endcase
  end

endmodule
