// ============================================================================
// chg_iqc_adapt.sv : step state and field updates of the I/Q corrector
// ============================================================================

module chg_iqc_adapt #(
    parameter chg_iqc_pkg::chg_iqc_cfg_t CFG        = chg_iqc_pkg::CFG_SELECTED,
    parameter type                       err_t      = logic,
    parameter type                       decision_t = logic,
    parameter type                       bank_t     = logic,
    parameter type                       clamp_t    = logic,
    parameter type                       field_wr_t = logic,
    parameter type                       bank_cmd_t = logic
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  err_t                  err,
    input  decision_t             decision,
    input  chg_iqc_pkg::blk_cfg_t win_cfg,
    input  logic                  done,
    input  bank_t                 active,
    input  bank_t                 last_good,
    input  clamp_t                clamp_force,
    output field_wr_t             eng_wr,
    output bank_cmd_t             cmd           // valid with done
);

  import chg_iqc_pkg::*;

  `include "chg_iqc_types.svh"

  localparam int C = CFG.coef_w;
  localparam int FIELDS = num_fields(CFG);
  localparam int FIELD_W = field_bits(CFG);
  localparam int ERR_W = err_w(CFG);
  localparam int LEAD_W = $clog2(ERR_W);
  localparam int INC_W = C + 2;  // increment magnitude, up to 2^(C+1)
  localparam int VALUE_W = C + 3;  // a + inc and its distance to g
  localparam int LEFT_W = ERR_W + C + 1;  // error shifted left, up to the saturation
  localparam int EXP_W = 10;  // signed shift sums and exponents

  typedef logic signed [C-1:0] coef_t;
  typedef coef_t [FIELDS-1:0] field_array_t;
  typedef logic signed [VALUE_W-1:0] value_t;
  typedef logic signed [EXP_W-1:0] exp_t;
  typedef logic [ERR_W-1:0] size_t;

  localparam logic [INC_W-1:0] INC_POS_MAX = {1'b0, {(C + 1) {1'b1}}};
  localparam logic [INC_W-1:0] INC_NEG_MAX = {1'b1, {(C + 1) {1'b0}}};
  localparam logic [FIELD_W-1:0] FIRST_TAP = FIELD_W'(2);
  localparam gear_cfg_t GEAR_RESET = gear_reset(CFG, 1'b0);

  // ==========================================================================
  // Field helpers
  // ==========================================================================

  function automatic field_array_t bank_fields(chg_iqc_bank_t bank);
    field_array_t fields;
    fields[0] = bank.d_i;
    fields[1] = bank.d_q;
    for (int k = 0; k < CFG.taps; k++) begin
      fields[2+2*k] = bank.w[k].re;
      fields[3+2*k] = bank.w[k].im;
    end
    return fields;
  endfunction

  // indices past the last field read zero
  function automatic coef_t field_of(field_array_t fields, logic [FIELD_W-1:0] index);
    coef_t value;
    value = '0;
    for (int field = 0; field < FIELDS; field++) begin
      if (index == FIELD_W'(field)) begin
        value = fields[field];
      end
    end
    return value;
  endfunction

  function automatic logic tap_class(logic [FIELD_W-1:0] field);
    return field >= FIRST_TAP;
  endfunction

  chg_iqc_err_t      err_in;
  chg_iqc_decision_t dec;
  chg_iqc_clamp_t    clamp;
  field_array_t      active_fields;
  field_array_t      good_fields;

  assign err_in        = err;
  assign dec           = decision;
  assign clamp         = clamp_force;
  assign active_fields = bank_fields(active);
  assign good_fields   = bank_fields(last_good);

  logic moves;
  logic reinit;

  assign moves  = (dec.taps || dec.offsets) && !dec.revert;
  assign reinit = done && (dec.new_gear != dec.gear || dec.revert);

  // settings that only other units use
  logic unused_settings;

  assign unused_settings = ^{
    win_cfg.enabled,
    win_cfg.gear,
    win_cfg.qual,
    win_cfg.gears[0].block_log2,
    win_cfg.gears[0].good_bound,
    win_cfg.gears[0].bad_bound,
    win_cfg.gears[1].block_log2,
    win_cfg.gears[1].good_bound,
    win_cfg.gears[1].bad_bound,
    dec.valid,
    err_in.last
  };

  // ==========================================================================
  // Step rule (stage 0)
  // ==========================================================================

  logic        [FIELDS-1:0][  Q_W-1:0] state_q;
  logic        [FIELDS-1:0]            state_known;
  logic        [FIELDS-1:0]            state_neg;
  logic        [FIELDS-1:0][RUN_W-1:0] state_run;

  logic                                err_tap;
  logic        [   Q_W-1:0]            q_min;
  logic        [   Q_W-1:0]            q_max;
  logic                                err_moving;
  logic                                err_writes;
  logic                                err_zero;
  logic                                err_neg;
  logic                                update;
  logic        [   Q_W-1:0]            q_old;
  logic        [ RUN_W-1:0]            run_old;
  logic                                known_old;
  logic                                neg_old;
  logic        [   RUN_W:0]            run_inc;
  logic                                flip;
  logic                                run_full;
  logic                                q_down;
  logic                                q_up;
  logic signed [   Q_W+1:0]            q_step;
  logic signed [   Q_W+1:0]            q_floor;
  logic        [   Q_W-1:0]            q_new;
  logic        [ RUN_W-1:0]            run_new;

  always_comb begin
    err_tap = tap_class(err_in.field);
    if (win_cfg.magnitude) begin
      q_min = win_cfg.gears[dec.gear].mag_step[err_tap].q_min;
      q_max = win_cfg.gears[dec.gear].mag_step[err_tap].q_max;
    end else begin
      q_min = win_cfg.gears[dec.gear].sign_step[err_tap].q_min;
      q_max = win_cfg.gears[dec.gear].sign_step[err_tap].q_max;
    end
    err_moving = err_tap ? dec.taps : dec.offsets;
    err_zero   = (err_in.error == '0);
    err_neg    = err_in.error[ERR_W-1];
    update     = err_in.valid && err_moving && !err_zero;

    // A revert writes only the offsets. Its taps are loaded from the last-good
    // bank at done, so the shadow never shows the active taps in between.
    err_writes = moves || (dec.revert && !err_tap);

    q_old      = '0;
    run_old    = '0;
    known_old  = 1'b0;
    neg_old    = 1'b0;
    for (int field = 0; field < FIELDS; field++) begin
      if (err_in.field == FIELD_W'(field)) begin
        q_old     = state_q[field];
        run_old   = state_run[field];
        known_old = state_known[field];
        neg_old   = state_neg[field];
      end
    end

    run_inc = {1'b0, run_old} + (RUN_W + 1)'(1);
    flip    = known_old && (err_neg != neg_old);
    run_full = !flip && (run_inc >= {1'b0, win_cfg.gears[dec.gear].up_run});

    // q is the step's log2 in sign mode and an extra shift in magnitude
    // mode, so the rule runs the other way there
    q_down = win_cfg.magnitude ? run_full : flip;
    q_up   = win_cfg.magnitude ? flip : run_full;
    if (q_down) begin
      q_step = signed'({2'b00, q_old}) - (Q_W + 2)'(1);
    end else if (q_up) begin
      q_step = signed'({2'b00, q_old}) + (Q_W + 2)'(1);
    end else begin
      q_step = signed'({2'b00, q_old});
    end

    // lower bound first, so a minimum above the maximum gives the maximum
    q_floor = (q_step < signed'({2'b00, q_min})) ? signed'({2'b00, q_min}) : q_step;
    if (q_floor > signed'({2'b00, q_max})) begin
      q_new = q_max;
    end else begin
      q_new = q_floor[Q_W-1:0];
    end

    if (flip) begin
      run_new = RUN_W'(1);
    end else if (run_full) begin
      run_new = '0;
    end else begin
      run_new = run_inc[RUN_W-1:0];
    end
  end

  // ==========================================================================
  // Step state
  // ==========================================================================

  logic [FIELDS-1:0][Q_W-1:0] reinit_q;

  always_comb begin
    for (int field = 0; field < FIELDS; field++) begin
      if (win_cfg.magnitude) begin
        reinit_q[field] = win_cfg.gears[dec.new_gear].mag_step[tap_class(FIELD_W'(field))].q_init;
      end else begin
        reinit_q[field] = win_cfg.gears[dec.new_gear].sign_step[tap_class(FIELD_W'(field))].q_init;
      end
    end
  end

  // A gear change at done and a field update never meet, because the
  // pipeline drains before done.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int field = 0; field < FIELDS; field++) begin
        state_q[field]     <= GEAR_RESET.mag_step[tap_class(FIELD_W'(field))].q_init;
        state_known[field] <= 1'b0;
        state_neg[field]   <= 1'b0;
        state_run[field]   <= '0;
      end
    end else if (reinit) begin
      for (int field = 0; field < FIELDS; field++) begin
        state_q[field]     <= reinit_q[field];
        state_known[field] <= 1'b0;
        state_neg[field]   <= 1'b0;
        state_run[field]   <= '0;
      end
    end else if (update) begin
      for (int field = 0; field < FIELDS; field++) begin
        if (err_in.field == FIELD_W'(field)) begin
          state_q[field]     <= q_new;
          state_known[field] <= 1'b1;
          state_neg[field]   <= err_neg;
          state_run[field]   <= run_new;
        end
      end
    end
  end

  // ==========================================================================
  // Error size and shift sum (stage 1)
  // ==========================================================================

  logic                           s1_valid;
  logic                           s1_write;
  logic                           s1_update;
  logic        [     FIELD_W-1:0] s1_field;
  logic signed [       ERR_W-1:0] s1_error;
  logic                           s1_neg;
  logic signed [STEP_SHIFT_W-1:0] s1_shift;
  logic        [         Q_W-1:0] s1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid  <= 1'b0;
      s1_write  <= 1'b0;
      s1_update <= 1'b0;
    end else begin
      s1_valid  <= err_in.valid;
      s1_write  <= err_in.valid && err_writes;
      s1_update <= update;
    end
  end

  always_ff @(posedge clk) begin
    s1_field <= err_in.field;
    s1_error <= err_in.error;
    s1_neg   <= err_neg;
    s1_shift <= err_in.shift;
    s1_q     <= q_new;
  end

  size_t             size;
  exp_t              amount;
  coef_t             a;
  logic signed [C:0] a_minus_g;

  // error size, shift sum and field values
  assign size      = s1_neg ? size_t'(-s1_error) : size_t'(s1_error);
  assign amount    = exp_t'(s1_shift) + exp_t'(s1_q);
  assign a         = field_of(active_fields, s1_field);
  assign a_minus_g = (C + 1)'(a) - (C + 1)'(field_of(good_fields, s1_field));

  // ==========================================================================
  // Leading one and magnitude-mode increment (stage 2)
  // ==========================================================================

  logic                           s2_valid;
  logic                           s2_write;
  logic                           s2_update;
  logic        [     FIELD_W-1:0] s2_field;
  logic                           s2_neg;
  size_t                          s2_size;
  exp_t                           s2_amount;
  logic signed [STEP_SHIFT_W-1:0] s2_shift;
  logic        [         Q_W-1:0] s2_q;
  coef_t                          s2_a;
  logic signed [             C:0] s2_a_minus_g;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid  <= 1'b0;
      s2_write  <= 1'b0;
      s2_update <= 1'b0;
    end else begin
      s2_valid  <= s1_valid;
      s2_write  <= s1_write;
      s2_update <= s1_update;
    end
  end

  always_ff @(posedge clk) begin
    s2_field     <= s1_field;
    s2_neg       <= s1_neg;
    s2_size      <= size;
    s2_amount    <= amount;
    s2_shift     <= s1_shift;
    s2_q         <= s1_q;
    s2_a         <= a;
    s2_a_minus_g <= a_minus_g;
  end

  logic              lead_found;
  logic [LEAD_W-1:0] lead;

  chg_lead_one #(
      .WIDTH(ERR_W)
  ) u_lead_one (
      .value   (s2_size),
      .found   (lead_found),
      .position(lead)
  );

  exp_t               left_amount;
  size_t              right;
  logic  [LEFT_W-1:0] left;
  logic               mag_over;
  logic  [       C:0] mag_low;
  logic  [ INC_W-1:0] mag_inc;

  // The increment saturates at 2^(C+1), so only the bits up to C are kept
  // and any bit above them marks the saturation.
  always_comb begin
    left_amount = -s2_amount;
    right       = '0;
    left        = '0;
    if (!s2_amount[EXP_W-1]) begin
      right    = s2_size >> s2_amount;
      mag_over = |right[ERR_W-1:C+1];
      mag_low  = right[C:0];
    end else if (left_amount > exp_t'(C + 1)) begin
      mag_over = (s2_size != '0);
      mag_low  = '0;
    end else begin
      left     = LEFT_W'(s2_size) << left_amount;
      mag_over = |left[LEFT_W-1:C+1];
      mag_low  = left[C:0];
    end

    if (mag_over) begin
      mag_inc = s2_neg ? INC_NEG_MAX : INC_POS_MAX;
    end else begin
      mag_inc = {1'b0, mag_low};
    end
  end

  // ==========================================================================
  // Sign-mode increment and mode select (stage 3)
  // ==========================================================================

  logic                           s3_valid;
  logic                           s3_write;
  logic                           s3_update;
  logic        [     FIELD_W-1:0] s3_field;
  logic                           s3_neg;
  logic                           s3_found;
  logic        [      LEAD_W-1:0] s3_lead;
  logic        [       INC_W-1:0] s3_mag_inc;
  logic signed [STEP_SHIFT_W-1:0] s3_shift;
  logic        [         Q_W-1:0] s3_q;
  coef_t                          s3_a;
  logic signed [             C:0] s3_a_minus_g;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid  <= 1'b0;
      s3_write  <= 1'b0;
      s3_update <= 1'b0;
    end else begin
      s3_valid  <= s2_valid;
      s3_write  <= s2_write;
      s3_update <= s2_update;
    end
  end

  always_ff @(posedge clk) begin
    s3_field     <= s2_field;
    s3_neg       <= s2_neg;
    s3_found     <= lead_found;
    s3_lead      <= lead;
    s3_mag_inc   <= mag_inc;
    s3_shift     <= s2_shift;
    s3_q         <= s2_q;
    s3_a         <= s2_a;
    s3_a_minus_g <= s2_a_minus_g;
  end

  exp_t             power;
  exp_t             step_power;
  logic [INC_W-1:0] sign_inc;
  logic [INC_W-1:0] inc;

  // p2(|tz(error, shift)|) is 2^(L - shift), and zero when L < shift
  always_comb begin
    power      = exp_t'(s3_lead) - exp_t'(s3_shift);
    step_power = (exp_t'(s3_q) < power) ? exp_t'(s3_q) : power;
    if (!s3_found || power[EXP_W-1]) begin
      sign_inc = '0;
    end else if (step_power > exp_t'(C)) begin
      sign_inc = s3_neg ? INC_NEG_MAX : INC_POS_MAX;
    end else begin
      sign_inc = INC_W'(1) << step_power;
    end

    inc = win_cfg.magnitude ? s3_mag_inc : sign_inc;
  end

  // ==========================================================================
  // New value before leakage (stage 4)
  // ==========================================================================

  logic                      s4_valid;
  logic                      s4_write;
  logic                      s4_update;
  logic        [FIELD_W-1:0] s4_field;
  logic                      s4_neg;
  logic        [  INC_W-1:0] s4_inc;
  coef_t                     s4_a;
  logic signed [        C:0] s4_a_minus_g;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid  <= 1'b0;
      s4_write  <= 1'b0;
      s4_update <= 1'b0;
    end else begin
      s4_valid  <= s3_valid;
      s4_write  <= s3_write;
      s4_update <= s3_update;
    end
  end

  always_ff @(posedge clk) begin
    s4_field     <= s3_field;
    s4_neg       <= s3_neg;
    s4_inc       <= inc;
    s4_a         <= s3_a;
    s4_a_minus_g <= s3_a_minus_g;
  end

  value_t moved;
  value_t distance;

  // b = a + inc, and b - g from a - g
  always_comb begin
    if (s4_neg) begin
      moved    = value_t'(s4_a) - value_t'(s4_inc);
      distance = value_t'(s4_a_minus_g) - value_t'(s4_inc);
    end else begin
      moved    = value_t'(s4_a) + value_t'(s4_inc);
      distance = value_t'(s4_a_minus_g) + value_t'(s4_inc);
    end
  end

  // ==========================================================================
  // Distance to last good (stage 5)
  // ==========================================================================

  logic                 s5_valid;
  logic                 s5_write;
  logic                 s5_update;
  logic   [FIELD_W-1:0] s5_field;
  coef_t                s5_a;
  value_t               s5_moved;
  value_t               s5_distance;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s5_valid  <= 1'b0;
      s5_write  <= 1'b0;
      s5_update <= 1'b0;
    end else begin
      s5_valid  <= s4_valid;
      s5_write  <= s4_write;
      s5_update <= s4_update;
    end
  end

  always_ff @(posedge clk) begin
    s5_field    <= s4_field;
    s5_a        <= s4_a;
    s5_moved    <= moved;
    s5_distance <= distance;
  end

  logic [VALUE_W-1:0] gap;

  assign gap = s5_distance[VALUE_W-1] ? VALUE_W'(-s5_distance) : VALUE_W'(s5_distance);

  // ==========================================================================
  // Leakage (stage 6)
  // ==========================================================================

  logic                 s6_valid;
  logic                 s6_write;
  logic                 s6_update;
  logic   [FIELD_W-1:0] s6_field;
  coef_t                s6_a;
  value_t               s6_moved;
  logic                 s6_below;
  logic   [VALUE_W-1:0] s6_gap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s6_valid  <= 1'b0;
      s6_write  <= 1'b0;
      s6_update <= 1'b0;
    end else begin
      s6_valid  <= s5_valid;
      s6_write  <= s5_write;
      s6_update <= s5_update;
    end
  end

  always_ff @(posedge clk) begin
    s6_field <= s5_field;
    s6_a     <= s5_a;
    s6_moved <= s5_moved;
    s6_below <= s5_distance[VALUE_W-1];
    s6_gap   <= gap;
  end

  logic   [SHIFT_W-1:0] leak_shift;
  logic   [VALUE_W-1:0] leak;
  value_t               leaked;

  // The leak is taken from the distance's magnitude, which rounds it toward
  // zero on both sides of the last-good value.
  assign leak_shift = win_cfg.gears[dec.gear].leak_shift;
  assign leak       = (leak_shift == '0) ? '0 : s6_gap >> leak_shift;
  assign leaked     = s6_below ? s6_moved + value_t'(leak) : s6_moved - value_t'(leak);

  // ==========================================================================
  // Clamps and shadow write (stage 7)
  // ==========================================================================

  logic                 s7_valid;
  logic                 s7_write;
  logic                 s7_update;
  logic   [FIELD_W-1:0] s7_field;
  coef_t                s7_a;
  value_t               s7_leaked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s7_valid  <= 1'b0;
      s7_write  <= 1'b0;
      s7_update <= 1'b0;
    end else begin
      s7_valid  <= s6_valid;
      s7_write  <= s6_write;
      s7_update <= s6_update;
    end
  end

  always_ff @(posedge clk) begin
    s7_field  <= s6_field;
    s7_a      <= s6_a;
    s7_leaked <= leaked;
  end

  chg_iqc_clamp_field_t field_clamp;
  value_t               clamp_low;
  value_t               clamp_high;
  value_t               raised;
  coef_t                result;

  always_comb begin
    field_clamp = clamp[tap_class(s7_field)];
    clamp_low   = value_t'(field_clamp.min);
    clamp_high  = value_t'(field_clamp.max);
    raised      = (s7_leaked < clamp_low) ? clamp_low : s7_leaked;
    if (!s7_update) begin
      result = s7_a;
    end else if (raised > clamp_high) begin
      result = field_clamp.max;
    end else begin
      result = coef_t'(raised);
    end
  end

  chg_iqc_field_wr_t wr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr <= '0;
    end else begin
      wr.valid <= s7_valid && s7_write;
      wr.field <= s7_field;
      wr.value <= result;
    end
  end

  assign eng_wr = wr;

  // ==========================================================================
  // Bank actions
  // ==========================================================================

  chg_iqc_bank_cmd_t bank_cmd;

  always_comb begin
    bank_cmd.valid     = done;
    bank_cmd.swap      = done && (dec.taps || dec.offsets || dec.revert);
    bank_cmd.keep_good = done && dec.good;
    bank_cmd.revert    = done && dec.revert;
  end

  assign cmd = bank_cmd;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // The Verilator lint takes a reset named in disable iff as a synchronous use
  // of it, so the checks are disabled through a copy.
  logic check_off;

  assign check_off = !rst_n;

  default clocking @(posedge clk);
  endclocking

  default disable iff (check_off);

  // err cycle to eng_wr cycle
  localparam int DEPTH = 8;

  logic check_busy;

  assign check_busy = s1_valid || s2_valid || s3_valid || s4_valid || s5_valid || s6_valid
      || s7_valid || wr.valid;

  // error stream
  logic [FIELD_W:0] check_expect;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_expect <= '0;
    end else if (err_in.valid) begin
      check_expect <= err_in.last ? '0 : check_expect + 1'b1;
    end
  end

  a_err_order :
  assert property (err_in.valid |-> (FIELD_W + 1)'(err_in.field) == check_expect)
  else $error("chg_iqc_adapt: error fields out of order");

  a_err_last :
  assert property (err_in.valid |-> err_in.last == (err_in.field == FIELD_W'(FIELDS - 1)))
  else $error("chg_iqc_adapt: last flag not on the last field");

  a_err_decided :
  assert property (err_in.valid |-> dec.valid)
  else $error("chg_iqc_adapt: error without a decision");

  // inputs held while fields are in flight
  a_decision_held :
  assert property ((err_in.valid || check_busy) |-> $stable(dec) && $stable(win_cfg))
  else $error("chg_iqc_adapt: decision or settings changed while fields are in flight");

  // a disabled block's sequence moves nothing, so a commit may land in it
  a_banks_held :
  assert property (check_busy && (dec.taps || dec.offsets) |-> $stable(
      active_fields
  ) && $stable(
      good_fields
  ) && $stable(
      clamp
  ))
  else $error("chg_iqc_adapt: bank or clamps changed while fields are in flight");

  a_done_drained :
  assert property (done |-> dec.valid && !err_in.valid && !check_busy)
  else $error("chg_iqc_adapt: done while fields are in flight");

  a_revert_alone :
  assert property (dec.valid && dec.revert |-> !dec.taps && dec.offsets && !dec.good)
  else $error("chg_iqc_adapt: revert decided with a tap move, frozen offsets or a good block");

  // shadow writes
  a_write_delay :
  assert property (err_in.valid |-> ##DEPTH wr.valid == $past(
      err_writes, DEPTH
  ) && wr.field == $past(
      err_in.field, DEPTH
  ))
  else $error("chg_iqc_adapt: shadow write not at its fixed delay");

  a_revert_writes_offsets :
  assert property (wr.valid && dec.revert |-> !tap_class(wr.field))
  else $error("chg_iqc_adapt: revert wrote a tap of the shadow bank");

  a_write_from_stream :
  assert property (wr.valid |-> $past(err_in.valid, DEPTH))
  else $error("chg_iqc_adapt: shadow write without an error field");

  if (DEPTH > 10) begin : g_depth_check
    $error("chg_iqc_adapt: err to eng_wr delay above 10 cycles");
  end

  chg_iqc_clamp_field_t check_clamp;
  logic                 check_ordered;
  logic                 check_in_range;
  logic                 check_moving;

  always_comb begin
    check_clamp    = clamp[tap_class(wr.field)];
    check_ordered  = (check_clamp.min <= check_clamp.max);
    check_in_range = (wr.value >= check_clamp.min) && (wr.value <= check_clamp.max);
    check_moving   = tap_class(wr.field) ? dec.taps : dec.offsets;
  end

  a_write_in_clamps :
  assert property (wr.valid && check_ordered |-> check_in_range)
  else $error("chg_iqc_adapt: shadow write outside the clamps in force");

  a_still_field_kept :
  assert property (wr.valid && !check_moving |-> wr.value == field_of(active_fields, wr.field))
  else $error("chg_iqc_adapt: field that does not move written with another value");

  // step state
  a_q_bounds :
  assert property (update && q_min <= q_max |-> q_new >= q_min && q_new <= q_max)
  else $error("chg_iqc_adapt: q left the bounds of its class");

  a_state_quiet :
  assert property (!$stable(
      {state_q, state_known, state_neg, state_run}
  ) |-> $past(
      update || reinit
  ))
  else $error("chg_iqc_adapt: step state changed without an update or a gear change");

  a_run_bounded :
  assert property (update |-> run_new <= RUN_W'(6))
  else $error("chg_iqc_adapt: run beyond the largest up-run");

`endif

endmodule
