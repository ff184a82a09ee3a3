// ============================================================================
// chg_iqc_error.sv : per-block figures, qualifier and field errors
// ============================================================================

module chg_iqc_error #(
    parameter chg_iqc_pkg::chg_iqc_cfg_t CFG = chg_iqc_pkg::CFG_SELECTED,
    parameter type snap_t = logic,
    parameter type figures_t = logic,
    parameter type err_t = logic
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  snap_t                 snap,
    input  logic                  snap_valid,
    input  chg_iqc_pkg::blk_cfg_t win_cfg,
    output figures_t              figures,     // one-cycle valid
    output err_t                  err,         // 2T + 2 fields, one a cycle, field order
    output logic                  done         // E + DONE_DELAY - 1: results take effect at its end
);

  import chg_iqc_pkg::*;

  // ==========================================================================
  // Formats
  // ==========================================================================

  function automatic int max_of(int left, int right);
    return (left > right) ? left : right;
  endfunction

  localparam int TAPS = CFG.taps;
  localparam int COEF_W = CFG.coef_w;
  localparam int LB = sample_bits(CFG);
  localparam int TB = tap_bits(CFG);
  localparam int FB = field_bits(CFG);
  localparam int FIELDS = num_fields(CFG);
  localparam int F_D = offset_frac(CFG);

  localparam int MEAN_W = mean_w(CFG);
  localparam int LAG_W = lag_w(CFG);
  localparam int CORR_W = corr_w(CFG);
  localparam int H_W = h_w(CFG);
  localparam int ERR_W = err_w(CFG);
  localparam int MU_W = mu_w(CFG);

  // sums over the lags; h is twice the row sum
  localparam int ACC_W = H_W - 1;
  localparam int PAIR_W = CORR_W + 1;
  localparam int PRODUCT_W = 2 * MU_W;
  localparam int BASE_W = PRODUCT_W + 1;
  localparam int METRIC_WIDE_W = ACC_W + METRIC_FRAC;
  localparam int P_POS_W = $clog2(CORR_W);
  localparam int H_POS_W = lead_pos_w(CFG);

  // M = n + log2(S)
  localparam int M_MIN = BLOCK_LOG2_MIN + LB;
  localparam int M_W = $clog2(BLOCK_LOG2_MAX + LB + 1);
  localparam int EXCESS_W = $clog2(BLOCK_LOG2_MAX - BLOCK_LOG2_MIN + 1);

  // mean: SI shifted by M - 4, of which M_MIN - 4 is fixed
  localparam int MEAN_BASE = M_MIN - MEAN_FRAC;

  // The offset error shifts SI by M - F_D, which is negative on builds with
  // F_D > M_MIN. SI is widened by OFF_PRE bits first, so every shift is a
  // right shift of OFF_BASE plus the excess of n.
  localparam int OFF_PRE = max_of(0, F_D - M_MIN);
  localparam int OFF_BASE = M_MIN - F_D + OFF_PRE;
  localparam int OFF_X_W = MEAN_W + OFF_PRE;

  // signed L(P) - M against LOW_POWER
  localparam int LP_W = 9;

  typedef logic signed [MEAN_W-1:0] mean_value_t;
  typedef logic signed [LAG_W-1:0] lag_value_t;
  typedef logic signed [LAG_W:0] lag_sum_t;
  typedef logic signed [CORR_W-1:0] corr_t;
  typedef logic [CORR_W-1:0] size_t;
  typedef logic [PAIR_W-1:0] pair_t;
  typedef logic [ACC_W-1:0] acc_t;
  typedef logic signed [MU_W-1:0] mu_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [BASE_W-1:0] base_t;
  typedef logic signed [OFF_X_W-1:0] off_x_t;
  typedef logic signed [ERR_W-1:0] err_value_t;
  typedef logic signed [STEP_SHIFT_W-1:0] shift_t;

  function automatic size_t magnitude(corr_t value);
    return value[CORR_W-1] ? size_t'(-value) : size_t'(value);
  endfunction

  // ==========================================================================
  // Schedule
  // ==========================================================================

  // Steps count the cycles from snap_valid, which is step 0. A lag issued in
  // step t reaches stage s of the lag pipeline in step t + s.
  localparam int MEAN_STEP = 1;
  localparam int OFFSET_STEP = MEAN_STEP + 1;
  localparam int OPERAND_STEP = MEAN_STEP + 1;
  localparam int SQUARE_STEP = OPERAND_STEP + 2;
  localparam int BASE_STEP = OPERAND_STEP + 4;
  localparam int SCALE_STEP = BASE_STEP + 1;

  // lag pipeline: select, sums, corr, size, pair
  localparam int STAGE_SUMS = 2;
  localparam int STAGE_CORR = 3;
  localparam int STAGE_PAIR = 5;
  localparam int STAGES = STAGE_PAIR;

  // the constants meet lag 0 as it leaves the sums stage
  localparam int PASS1_STEP = SCALE_STEP + 1 - STAGE_SUMS;
  localparam int ACC_STEP = PASS1_STEP + TAPS + STAGES;
  localparam int SHIFT_STEP = ACC_STEP + 1;
  localparam int FIGURE_STEP = ACC_STEP + 2;
  localparam int FIGURES_STEP = FIGURE_STEP + 1;

  // The guard registers its decision a cycle after the figures, so the
  // stream starts a cycle after that.
  localparam int STREAM_STEP = FIGURES_STEP + 2;
  localparam int LOAD_STEP = STREAM_STEP - 1;
  localparam int PASS2_STEP = LOAD_STEP + 2 - STAGE_CORR;
  localparam int LAST_ERR_STEP = STREAM_STEP + FIELDS - 1;
  localparam int DONE_STEP = DONE_DELAY - SNAP_DELAY - 1;
  localparam int ADAPT_MARGIN = 12;

  localparam int STEP_W = $clog2(DONE_STEP + 1);

  typedef logic [STEP_W-1:0] step_t;

  if (STREAM_STEP < FIGURES_STEP + 2 || LAST_ERR_STEP > DONE_STEP - ADAPT_MARGIN)
  begin : g_schedule_check
    $error("chg_iqc_error: error stream does not fit the sequence");
  end

  if (PASS2_STEP < PASS1_STEP + TAPS || OFFSET_STEP >= LOAD_STEP) begin : g_pass_check
    $error("chg_iqc_error: pass 2 overlaps pass 1");
  end

  if (longint'(TAPS) * (64'sd1 <<< CORR_W) > (64'sd1 <<< ACC_W) - 1) begin : g_width_check
    $error("chg_iqc_error: lag sums do not fit ACC_W");
  end

  if (OFF_X_W - OFF_BASE > ERR_W) begin : g_offset_check
    $error("chg_iqc_error: offset error wider than the error field");
  end

  // ==========================================================================
  // Sequence counter
  // ==========================================================================

  step_t step;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step <= '0;
    end else if (snap_valid) begin
      step <= step_t'(1);
    end else if (step == step_t'(DONE_STEP)) begin
      step <= '0;
    end else if (step != '0) begin
      step <= step + 1'b1;
    end
  end

  logic done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else begin
      done_q <= step == step_t'(DONE_STEP - 1);
    end
  end

  assign done = done_q;

  // ==========================================================================
  // Block settings
  // ==========================================================================

  // The sequence reads its own copy, so a block start that cuts the guard
  // cannot change the settings under it.
  logic        [EXCESS_W-1:0] n_excess_q;
  logic        [     M_W-1:0] m_q;
  logic                       enabled_q;
  logic                       clipping_q;
  logic signed [         6:0] low_power_limit_q;
  logic        [         3:0] improper_shift_q;
  logic        [ SHIFT_W-1:0] block_log2;

  assign block_log2 = win_cfg.gears[win_cfg.gear].block_log2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      n_excess_q        <= '0;
      m_q               <= M_W'(M_MIN);
      enabled_q         <= 1'b0;
      clipping_q        <= 1'b0;
      low_power_limit_q <= '0;
      improper_shift_q  <= '0;
    end else if (snap_valid) begin
      n_excess_q        <= EXCESS_W'(block_log2 - SHIFT_W'(BLOCK_LOG2_MIN));
      m_q               <= M_W'(block_log2) + M_W'(LB);
      enabled_q         <= win_cfg.enabled;
      clipping_q        <= snap.clip_count > win_cfg.qual.clip_limit;
      low_power_limit_q <= win_cfg.qual.low_power;
      improper_shift_q  <= win_cfg.qual.improper_shift;
    end
  end

  // ==========================================================================
  // Means and offset errors
  // ==========================================================================

  mu_t        mu_i_q;
  mu_t        mu_q_q;
  off_x_t     off_floor_i_q;
  off_x_t     off_floor_q_q;
  logic       off_round_i_q;
  logic       off_round_q_q;
  err_value_t e_d_i_q;
  err_value_t e_d_q_q;
  off_x_t     off_x_i;
  off_x_t     off_x_q;
  off_x_t     off_mask;

  assign off_x_i  = off_x_t'(snap.sum_i) <<< OFF_PRE;
  assign off_x_q  = off_x_t'(snap.sum_q) <<< OFF_PRE;
  assign off_mask = ~('1 << (OFF_BASE + int'(n_excess_q)));

  // tz as the floor plus one where a negative value had bits below the cut
  always_ff @(posedge clk) begin
    if (step == step_t'(MEAN_STEP)) begin
      mu_i_q        <= mu_t'((snap.sum_i >>> MEAN_BASE) >>> n_excess_q);
      mu_q_q        <= mu_t'((snap.sum_q >>> MEAN_BASE) >>> n_excess_q);
      off_floor_i_q <= (off_x_i >>> OFF_BASE) >>> n_excess_q;
      off_floor_q_q <= (off_x_q >>> OFF_BASE) >>> n_excess_q;
      off_round_i_q <= off_x_i[OFF_X_W-1] && |(off_x_i & off_mask);
      off_round_q_q <= off_x_q[OFF_X_W-1] && |(off_x_q & off_mask);
    end
    if (step == step_t'(OFFSET_STEP)) begin
      e_d_i_q <= err_value_t'(off_floor_i_q) + err_value_t'(off_round_i_q);
      e_d_q_q <= err_value_t'(off_floor_q_q) + err_value_t'(off_round_q_q);
    end
  end

  // ==========================================================================
  // Mean products
  // ==========================================================================

  // One multiplier takes muI muI, muQ muQ and muI muQ in turn.
  mu_t      operand_a_q;
  mu_t      operand_b_q;
  product_t product_q;
  product_t square_i_q;
  product_t square_q_q;
  base_t    base_cr_q;
  base_t    base_rr_q;
  base_t    base_ci_q;
  corr_t    const_cr_q;
  corr_t    const_rr_q;
  corr_t    const_ci_q;

  always_ff @(posedge clk) begin
    if (step == step_t'(OPERAND_STEP)) begin
      operand_a_q <= mu_i_q;
      operand_b_q <= mu_i_q;
    end else if (step == step_t'(OPERAND_STEP + 1)) begin
      operand_a_q <= mu_q_q;
      operand_b_q <= mu_q_q;
    end else if (step == step_t'(OPERAND_STEP + 2)) begin
      operand_a_q <= mu_i_q;
      operand_b_q <= mu_q_q;
    end
    product_q <= operand_a_q * operand_b_q;
    if (step == step_t'(SQUARE_STEP)) begin
      square_i_q <= product_q;
    end
    if (step == step_t'(SQUARE_STEP + 1)) begin
      square_q_q <= product_q;
    end
    if (step == step_t'(BASE_STEP)) begin
      base_cr_q <= base_t'(square_i_q) - base_t'(square_q_q);
      base_rr_q <= base_t'(square_i_q) + base_t'(square_q_q);
      base_ci_q <= base_t'(product_q);
    end
  end

  // scaled by 2^(M-8), and the cross term twice
  always_ff @(posedge clk) begin
    if (step == step_t'(SCALE_STEP)) begin
      const_cr_q <= corr_t'(base_cr_q) <<< (LB + int'(n_excess_q));
      const_rr_q <= corr_t'(base_rr_q) <<< (LB + int'(n_excess_q));
      const_ci_q <= corr_t'(base_ci_q) <<< (LB + 1 + int'(n_excess_q));
    end
  end

  // ==========================================================================
  // Lag issue
  // ==========================================================================

  // Pass 1 takes a lag a cycle for the block figures. Pass 2 takes one every
  // second cycle and streams its two errors.
  typedef struct packed {
    logic          valid;
    logic          pass2;
    logic [TB-1:0] lag;
  } tag_t;

  logic          issue_pass1;
  logic          issue_pass2;
  logic [TB-1:0] pass1_lag;
  logic [  TB:0] pass2_offset;
  tag_t          issue;

  assign pass1_lag    = TB'(step - step_t'(PASS1_STEP));
  assign pass2_offset = (TB + 1)'(step - step_t'(PASS2_STEP));
  assign issue_pass1  = step >= step_t'(PASS1_STEP) && step < step_t'(PASS1_STEP + TAPS);
  assign issue_pass2  = step >= step_t'(PASS2_STEP) && step < step_t'(PASS2_STEP + 2 * TAPS)
      && !pass2_offset[0];

  always_comb begin
    issue.valid = issue_pass1 || issue_pass2;
    issue.pass2 = issue_pass2;
    issue.lag   = issue_pass2 ? pass2_offset[TB:1] : pass1_lag;
  end

  tag_t stage_tag[1:STAGES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 1; stage <= STAGES; stage++) begin
        stage_tag[stage] <= '0;
      end
    end else begin
      stage_tag[1] <= issue;
      for (int stage = 2; stage <= STAGES; stage++) begin
        stage_tag[stage] <= stage_tag[stage-1];
      end
    end
  end

  logic pass1_corr;
  logic pass1_pair;
  logic lag0_corr;
  logic lag0_pair;

  assign pass1_corr = stage_tag[STAGE_CORR].valid && !stage_tag[STAGE_CORR].pass2;
  assign pass1_pair = stage_tag[STAGE_PAIR].valid && !stage_tag[STAGE_PAIR].pass2;
  assign lag0_corr  = pass1_corr && stage_tag[STAGE_CORR].lag == '0;
  assign lag0_pair  = pass1_pair && stage_tag[STAGE_PAIR].lag == '0;

  // ==========================================================================
  // Lag pipeline
  // ==========================================================================

  lag_value_t sel_ii_q;
  lag_value_t sel_qq_q;
  lag_value_t sel_iq_q;
  lag_value_t sel_qi_q;

  // lag select as a loop, so no index can pass the array on builds whose
  // T is not a power of two
  lag_value_t issue_ii;
  lag_value_t issue_qq;
  lag_value_t issue_iq;
  lag_value_t issue_qi;

  always_comb begin
    issue_ii = snap.lag[0].ii;
    issue_qq = snap.lag[0].qq;
    issue_iq = snap.lag[0].iq;
    issue_qi = snap.lag[0].qi;
    for (int lag = 1; lag < CFG.taps; lag++) begin
      if (issue.lag == $bits(issue.lag)'(lag)) begin
        issue_ii = snap.lag[lag].ii;
        issue_qq = snap.lag[lag].qq;
        issue_iq = snap.lag[lag].iq;
        issue_qi = snap.lag[lag].qi;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue.valid) begin
      sel_ii_q <= issue_ii;
      sel_qq_q <= issue_qq;
      sel_iq_q <= issue_iq;
      sel_qi_q <= issue_qi;
    end
  end

  // sums of the lag's four products; the mean terms of ri cancel
  lag_sum_t diff_cr_q;
  lag_sum_t sum_ci_q;
  lag_sum_t sum_rr_q;
  lag_sum_t diff_ri_q;

  always_ff @(posedge clk) begin
    diff_cr_q <= lag_sum_t'(sel_ii_q) - lag_sum_t'(sel_qq_q);
    sum_ci_q  <= lag_sum_t'(sel_iq_q) + lag_sum_t'(sel_qi_q);
    sum_rr_q  <= lag_sum_t'(sel_ii_q) + lag_sum_t'(sel_qq_q);
    diff_ri_q <= lag_sum_t'(sel_qi_q) - lag_sum_t'(sel_iq_q);
  end

  // -cr(k), -ci(k), rr(k), ri(k)
  corr_t neg_cr_q;
  corr_t neg_ci_q;
  corr_t rr_q;
  corr_t ri_q;

  always_ff @(posedge clk) begin
    neg_cr_q <= const_cr_q - corr_t'(diff_cr_q);
    neg_ci_q <= const_ci_q - corr_t'(sum_ci_q);
    rr_q     <= corr_t'(sum_rr_q) - const_rr_q;
    ri_q     <= corr_t'(diff_ri_q);
  end

  // magnitudes and pair sums
  size_t size_cr_q;
  size_t size_ci_q;
  size_t size_rr_q;
  size_t size_ri_q;
  pair_t pair_c_q;
  pair_t pair_r_q;

  always_ff @(posedge clk) begin
    size_cr_q <= magnitude(neg_cr_q);
    size_ci_q <= magnitude(neg_ci_q);
    size_rr_q <= magnitude(rr_q);
    size_ri_q <= magnitude(ri_q);
    pair_c_q  <= pair_t'(size_cr_q) + pair_t'(size_ci_q);
    pair_r_q  <= pair_t'(size_rr_q) + pair_t'(size_ri_q);
  end

  // ==========================================================================
  // Block sums
  // ==========================================================================

  acc_t  sum_acc_q;
  acc_t  row_acc_q;
  pair_t coh0_q;
  corr_t power_q;

  always_ff @(posedge clk) begin
    if (lag0_corr) begin
      power_q <= rr_q;
    end
    if (lag0_pair) begin
      coh0_q    <= pair_c_q;
      sum_acc_q <= acc_t'(pair_c_q);
      row_acc_q <= acc_t'(pair_r_q);
    end else if (pass1_pair) begin
      sum_acc_q <= sum_acc_q + acc_t'(pair_c_q);
      row_acc_q <= row_acc_q + acc_t'(pair_r_q);
    end
  end

  // ==========================================================================
  // Figures
  // ==========================================================================

  logic [    H_W-1:0] h_value;
  logic               p_found;
  logic               h_found;
  logic [P_POS_W-1:0] p_top;
  logic [H_POS_W-1:0] h_top;

  assign h_value = {row_acc_q, 1'b0};

  chg_lead_one #(
      .WIDTH(CORR_W)
  ) u_lead_power (
      .value   (power_q),
      .found   (p_found),
      .position(p_top)
  );

  chg_lead_one #(
      .WIDTH(H_W)
  ) u_lead_row (
      .value   (h_value),
      .found   (h_found),
      .position(h_top)
  );

  // The sat count and the other settings are read elsewhere, and h is zero
  // only when P is, which freezes the taps.
  logic unused_fields;

  assign unused_fields = ^{win_cfg.magnitude, win_cfg.gears, win_cfg.qual.revert_count,
                           win_cfg.qual.acq_updates, snap.sat_count, h_found};

  // leading ones and the improper bound
  logic               p_positive_q;
  logic [P_POS_W-1:0] p_top_q;
  logic [H_POS_W-1:0] h_top_q;
  size_t              p_part_q;

  always_ff @(posedge clk) begin
    if (step == step_t'(ACC_STEP)) begin
      p_positive_q <= !power_q[CORR_W-1] && p_found;
      p_top_q      <= p_top;
      h_top_q      <= h_top;
      p_part_q     <= size_t'(power_q) >> improper_shift_q;
    end
  end

  // metric before saturation, tests and the tap shift
  logic [METRIC_WIDE_W-1:0] metric_wide_q;
  logic                     low_power_q;
  logic                     improper_q;
  shift_t                   tap_shift_q;
  logic signed [  LP_W-1:0] power_log2;

  assign power_log2 = LP_W'(p_top_q) - LP_W'(m_q);

  always_ff @(posedge clk) begin
    if (step == step_t'(SHIFT_STEP)) begin
      metric_wide_q <= {sum_acc_q, METRIC_FRAC'(0)} >> p_top_q;
      low_power_q   <= !p_positive_q || power_log2 < LP_W'(low_power_limit_q);
      improper_q    <= p_positive_q && coh0_q > pair_t'(p_part_q);
      tap_shift_q   <= shift_t'(h_top_q) - shift_t'(COEF_W);
    end
  end

  figures_t figures_q;
  logic     metric_over;

  assign metric_over = |metric_wide_q[METRIC_WIDE_W-1:BOUND_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      figures_q <= '0;
    end else begin
      figures_q.valid <= step == step_t'(FIGURE_STEP);
      if (step == step_t'(FIGURE_STEP)) begin
        figures_q.reasons[REASON_DISABLED]  <= !enabled_q;
        figures_q.reasons[REASON_LOW_POWER] <= low_power_q;
        figures_q.reasons[REASON_CLIPPING]  <= clipping_q;
        figures_q.reasons[REASON_IMPROPER]  <= improper_q;
        if (!p_positive_q) begin
          figures_q.metric <= '0;
        end else if (metric_over) begin
          figures_q.metric <= '1;
        end else begin
          figures_q.metric <= metric_wide_q[BOUND_W-1:0];
        end
      end
    end
  end

  assign figures = figures_q;

  // ==========================================================================
  // Error stream
  // ==========================================================================

  // Field f is loaded in step LOAD_STEP + f, a tap's real part as its lag
  // reaches the corr stage. The imaginary part is taken a cycle later, with
  // no hold register: pass 2 leaves a gap after each lag and the select
  // register keeps the lag, so the corr stage computes it again.
  logic          load;
  logic [FB-1:0] load_field;
  err_t          err_q;

  assign load       = step >= step_t'(LOAD_STEP) && step < step_t'(LOAD_STEP + FIELDS);
  assign load_field = FB'(step - step_t'(LOAD_STEP));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_q <= '0;
    end else begin
      err_q.valid <= load;
      err_q.last  <= load && load_field == FB'(FIELDS - 1);
      if (load) begin
        err_q.field <= load_field;
        if (load_field == FB'(0)) begin
          err_q.error <= e_d_i_q;
          err_q.shift <= '0;
        end else if (load_field == FB'(1)) begin
          err_q.error <= e_d_q_q;
          err_q.shift <= '0;
        end else if (!load_field[0]) begin
          err_q.error <= err_value_t'(neg_cr_q);
          err_q.shift <= tap_shift_q;
        end else begin
          err_q.error <= err_value_t'(neg_ci_q);
          err_q.shift <= tap_shift_q;
        end
      end
    end
  end

  assign err = err_q;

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

  // sequence bookkeeping
  logic [FB:0] check_err_count;
  logic        check_figures_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_err_count    <= '0;
      check_figures_seen <= 1'b0;
    end else if (snap_valid) begin
      check_err_count    <= '0;
      check_figures_seen <= 1'b0;
    end else begin
      if (err_q.valid) begin
        check_err_count <= check_err_count + 1'b1;
      end
      if (figures_q.valid) begin
        check_figures_seen <= 1'b1;
      end
    end
  end

  tag_t check_corr_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_corr_tag_q <= '0;
    end else begin
      check_corr_tag_q <= stage_tag[STAGE_CORR];
    end
  end

  // snapshot ranges: the means and lag sums of W-bit samples
  mean_value_t check_mean_i;
  mean_value_t check_mean_q;
  logic        check_lags_in_range;

  assign check_mean_i = (snap.sum_i >>> MEAN_BASE) >>> n_excess_q;
  assign check_mean_q = (snap.sum_q >>> MEAN_BASE) >>> n_excess_q;

  always_comb begin
    lag_sum_t bound;
    bound = lag_sum_t'(1) <<< (2 * CFG.width - 2 + int'(m_q));
    check_lags_in_range = 1'b1;
    for (int lag = 0; lag < TAPS; lag++) begin
      check_lags_in_range &= lag_sum_t'(snap.lag[lag].ii) <= bound;
      check_lags_in_range &= lag_sum_t'(snap.lag[lag].ii) >= -bound;
      check_lags_in_range &= lag_sum_t'(snap.lag[lag].qq) <= bound;
      check_lags_in_range &= lag_sum_t'(snap.lag[lag].qq) >= -bound;
      check_lags_in_range &= lag_sum_t'(snap.lag[lag].iq) <= bound;
      check_lags_in_range &= lag_sum_t'(snap.lag[lag].iq) >= -bound;
      check_lags_in_range &= lag_sum_t'(snap.lag[lag].qi) <= bound;
      check_lags_in_range &= lag_sum_t'(snap.lag[lag].qi) >= -bound;
    end
  end

  a_block_log2 :
  assert property (snap_valid |-> int'(block_log2) inside {[BLOCK_LOG2_MIN : BLOCK_LOG2_MAX]})
  else $error("chg_iqc_error: block length out of range");

  a_snap_apart :
  assert property (snap_valid |-> step == '0)
  else $error("chg_iqc_error: snapshot while the sequence runs");

  a_snap_stable :
  assert property (step != '0 |-> $stable(snap))
  else $error("chg_iqc_error: snapshot changed during the sequence");

  a_means_fit :
  assert property (step == step_t'(MEAN_STEP) |->
      check_mean_i == mean_value_t'(mu_t'(check_mean_i))
      && check_mean_q == mean_value_t'(mu_t'(check_mean_q)))
  else $error("chg_iqc_error: block mean beyond the sample range");

  a_lags_in_range :
  assert property (step == step_t'(MEAN_STEP) |-> check_lags_in_range)
  else $error("chg_iqc_error: lag sum beyond the sample range");

  a_done_step :
  assert property (done == (step == step_t'(DONE_STEP)))
  else $error("chg_iqc_error: done outside its step");

  a_figures_step :
  assert property (figures_q.valid == (step == step_t'(FIGURES_STEP)))
  else $error("chg_iqc_error: figures outside their step");

  a_power_issue :
  assert property (lag0_corr |-> step == step_t'(PASS1_STEP + STAGE_CORR))
  else $error("chg_iqc_error: lag 0 out of step");

  a_tap_source :
  assert property (load && load_field >= FB'(2) && !load_field[0] |->
      stage_tag[STAGE_CORR].valid && stage_tag[STAGE_CORR].pass2
      && FB'(stage_tag[STAGE_CORR].lag) == (load_field - FB'(2)) >> 1)
  else $error("chg_iqc_error: tap error taken from the wrong lag");

  a_tap_repeat :
  assert property (load && load_field >= FB'(2) && load_field[0] |->
      !stage_tag[STAGE_CORR].valid && check_corr_tag_q.valid && check_corr_tag_q.pass2
      && FB'(check_corr_tag_q.lag) == (load_field - FB'(3)) >> 1)
  else $error("chg_iqc_error: imaginary part of a tap not held in the pipeline");

  a_err_order :
  assert property (err_q.valid |-> check_figures_seen
      && (FB + 1)'(err_q.field) == check_err_count
      && err_q.last == (err_q.field == FB'(FIELDS - 1)))
  else $error("chg_iqc_error: error out of order");

  a_err_window :
  assert property (err_q.valid |->
      step >= step_t'(FIGURES_STEP + 2) && step <= step_t'(DONE_STEP - ADAPT_MARGIN))
  else $error("chg_iqc_error: error outside its window");

  a_all_errors :
  assert property (done |-> check_figures_seen && check_err_count == (FB + 1)'(FIELDS))
  else $error("chg_iqc_error: sequence ended without every field");

  a_metric_zero :
  assert property (figures_q.valid && figures_q.reasons[REASON_LOW_POWER] && !p_positive_q
      |-> figures_q.metric == '0)
  else $error("chg_iqc_error: metric nonzero without power");

  a_row_bound :
  assert property (step == step_t'(SHIFT_STEP) && p_positive_q |-> h_found)
  else $error("chg_iqc_error: zero row bound with positive power");
`endif

endmodule
