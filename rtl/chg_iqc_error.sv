// ============================================================================
// chg_iqc_error.sv : per-block figures, qualifier and field errors
// ============================================================================

module chg_iqc_error #(
    parameter chg_iqc_pkg::chg_iqc_cfg_t CFG       = chg_iqc_pkg::CFG_SELECTED,
    parameter type                       snap_t    = logic,
    parameter type                       figures_t = logic,
    parameter type                       err_t     = logic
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

  // split sums: low halves of LOW_W bits, BASE_LOW_W for the mean products
  localparam int LOW_W = CORR_W / 2;
  localparam int PAIR_HIGH_W = PAIR_W - LOW_W;
  localparam int ACC_HIGH_W = ACC_W - LOW_W;
  localparam int BASE_LOW_W = BASE_W / 2;
  localparam int BASE_HIGH_W = BASE_W - BASE_LOW_W;
  localparam int SQUARE_HIGH_W = PRODUCT_W - BASE_LOW_W;

  // multiplier parts: operand a times the low and the high half of b
  localparam int MU_LOW_W = MU_W / 2;
  localparam int PART_LOW_W = MU_W + MU_LOW_W + 1;
  localparam int PART_HIGH_W = PRODUCT_W - MU_LOW_W;

  // two-step shifts: low bits of each amount taken in the second step
  localparam int EXCESS_FINE_W = 2;
  localparam int IMPROPER_FINE_W = 2;
  localparam int METRIC_FINE_W = 3;

  typedef logic signed [MEAN_W-1:0] mean_value_t;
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

  typedef logic [LOW_W-1:0] low_t;
  typedef logic [PAIR_HIGH_W-1:0] pair_high_t;
  typedef logic [ACC_HIGH_W-1:0] acc_high_t;
  typedef logic [BASE_LOW_W-1:0] base_low_t;
  typedef logic signed [BASE_HIGH_W-1:0] base_high_t;
  typedef logic signed [SQUARE_HIGH_W-1:0] square_high_t;
  typedef logic signed [PART_LOW_W-1:0] part_low_t;
  typedef logic signed [PART_HIGH_W-1:0] part_high_t;

  // low half and the carry, or borrow, out of it
  typedef struct packed {
    logic carry;
    low_t value;
  } low_sum_t;

  typedef struct packed {
    logic      carry;
    base_low_t value;
  } base_low_sum_t;

  function automatic low_sum_t low_add(low_t left, low_t right);
    return {1'b0, left} + {1'b0, right};
  endfunction

  // ==========================================================================
  // Schedule
  // ==========================================================================

  // Steps count the cycles from snap_valid, which is step 0. A lag issued in
  // step t reaches stage s of the lag pipeline in step t + s.
  localparam int MEAN_STEP = 1;
  localparam int OFFSET_STEP = MEAN_STEP + 1;
  localparam int OPERAND_STEP = MEAN_STEP + 1;
  localparam int SQUARE_STEP = OPERAND_STEP + 3;
  localparam int BASE_STEP = OPERAND_STEP + 5;
  localparam int SCALE_STEP = BASE_STEP + 2;
  localparam int CONST_STEP = SCALE_STEP + 1;

  // stages of the lag pipeline
  localparam int STAGE_SUMS = 2;
  localparam int STAGE_CORR = 4;
  localparam int STAGE_PAIR_LOW = 5;
  localparam int STAGE_PAIR_HIGH = 6;
  localparam int STAGES = STAGE_PAIR_HIGH;

  // the constants meet lag 0 as its low sums leave their stage
  localparam int PASS1_STEP = CONST_STEP + 1 - STAGE_SUMS;
  localparam int ACC_STEP = PASS1_STEP + TAPS + STAGES;
  localparam int PART_STEP = ACC_STEP - 1;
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

  if (PART_STEP <= PASS1_STEP + STAGE_CORR) begin : g_part_check
    $error("chg_iqc_error: improper bound taken before P");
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
  off_x_t     off_error_i;
  off_x_t     off_error_q;

  assign off_x_i = off_x_t'(snap.sum_i) <<< OFF_PRE;
  assign off_x_q = off_x_t'(snap.sum_q) <<< OFF_PRE;
  assign off_mask = ~('1 << (OFF_BASE + int'(n_excess_q)));

  // The rounding is added at the width of the shifted sum, where it cannot
  // overflow, and only then widened to the error field.
  assign off_error_i = off_floor_i_q + off_x_t'(off_round_i_q);
  assign off_error_q = off_floor_q_q + off_x_t'(off_round_q_q);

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
      e_d_i_q <= err_value_t'(off_error_i);
      e_d_q_q <= err_value_t'(off_error_q);
    end
  end

  // ==========================================================================
  // Mean products
  // ==========================================================================

  // One multiplier takes muI muI, muQ muQ and muI muQ in turn. It forms a
  // times each half of b in one stage and adds the two in the next, which
  // keeps the carry chains of the widest build near 32 bits.
  mu_t           operand_a_q;
  mu_t           operand_b_q;
  part_low_t     part_low_q;
  part_high_t    part_high_q;
  product_t      product_q;
  product_t      square_i_q;
  product_t      square_q_q;
  square_high_t  square_i_high;
  square_high_t  square_q_high;
  base_low_sum_t base_cr_low_q;
  base_low_sum_t base_rr_low_q;
  base_t         base_cr_q;
  base_t         base_rr_q;
  base_t         base_ci_q;

  assign square_i_high = square_i_q[PRODUCT_W-1:BASE_LOW_W];
  assign square_q_high = square_q_q[PRODUCT_W-1:BASE_LOW_W];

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
    part_low_q  <= operand_a_q * $signed({1'b0, operand_b_q[MU_LOW_W-1:0]});
    part_high_q <= operand_a_q * $signed(operand_b_q[MU_W-1:MU_LOW_W]);
    product_q   <= {part_high_q + part_high_t'(part_low_q >>> MU_LOW_W), part_low_q[MU_LOW_W-1:0]};
    if (step == step_t'(SQUARE_STEP)) begin
      square_i_q <= product_q;
    end
    if (step == step_t'(SQUARE_STEP + 1)) begin
      square_q_q <= product_q;
    end
  end

  // low halves of the squares' sums, then the high halves with their carries
  always_ff @(posedge clk) begin
    if (step == step_t'(BASE_STEP)) begin
      base_cr_low_q <= {1'b0, square_i_q[BASE_LOW_W-1:0]} - {1'b0, square_q_q[BASE_LOW_W-1:0]};
      base_rr_low_q <= {1'b0, square_i_q[BASE_LOW_W-1:0]} + {1'b0, square_q_q[BASE_LOW_W-1:0]};
      base_ci_q     <= base_t'(product_q);
    end
    if (step == step_t'(BASE_STEP + 1)) begin
      base_cr_q <= {
        base_high_t'(square_i_high) - base_high_t'(square_q_high)
                    - base_high_t'(base_cr_low_q.carry),
        base_cr_low_q.value
      };
      base_rr_q <= {
        base_high_t'(square_i_high) + base_high_t'(square_q_high)
                    + base_high_t'(base_rr_low_q.carry),
        base_rr_low_q.value
      };
    end
  end

  // scaled by 2^(M-8), and the cross term twice, by the upper bits of the
  // excess of n first
  corr_t                scaled_cr_q;
  corr_t                scaled_rr_q;
  corr_t                scaled_ci_q;
  corr_t                const_cr_q;
  corr_t                const_rr_q;
  corr_t                const_ci_q;
  logic  [EXCESS_W-1:0] excess_coarse;

  assign excess_coarse = {n_excess_q[EXCESS_W-1:EXCESS_FINE_W], EXCESS_FINE_W'(0)};

  always_ff @(posedge clk) begin
    if (step == step_t'(SCALE_STEP)) begin
      scaled_cr_q <= corr_t'(base_cr_q) <<< (LB + int'(excess_coarse));
      scaled_rr_q <= corr_t'(base_rr_q) <<< (LB + int'(excess_coarse));
      scaled_ci_q <= corr_t'(base_ci_q) <<< (LB + 1 + int'(excess_coarse));
    end
    if (step == step_t'(CONST_STEP)) begin
      const_cr_q <= scaled_cr_q <<< n_excess_q[EXCESS_FINE_W-1:0];
      const_rr_q <= scaled_rr_q <<< n_excess_q[EXCESS_FINE_W-1:0];
      const_ci_q <= scaled_ci_q <<< n_excess_q[EXCESS_FINE_W-1:0];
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

  assign pass1_lag = TB'(step - step_t'(PASS1_STEP));
  assign pass2_offset = (TB + 1)'(step - step_t'(PASS2_STEP));
  assign issue_pass1 = step >= step_t'(PASS1_STEP) && step < step_t'(PASS1_STEP + TAPS);
  assign issue_pass2  = step >= step_t'(PASS2_STEP) && step < step_t'(PASS2_STEP + 2 * TAPS)
      && !pass2_offset[0];

  always_comb begin
    issue.valid = issue_pass1 || issue_pass2;
    issue.pass2 = issue_pass2;
    issue.lag   = issue_pass2 ? pass2_offset[TB:1] : pass1_lag;
  end

  // ==========================================================================
  // Lag pipeline
  // ==========================================================================

  // -cr(k), -ci(k), rr(k) and ri(k) in stage 4, the low halves of the pair
  // sums in stage 5 and their high halves in stage 6
  tag_t       corr_tag;
  tag_t       pair_low_tag;
  tag_t       pair_high_tag;
  corr_t      neg_cr;
  corr_t      neg_ci;
  corr_t      rr;
  corr_t      ri;
  low_t       pair_c_low;
  low_t       pair_r_low;
  pair_high_t pair_c_high;
  pair_high_t pair_r_high;

  chg_iqc_error_lags #(
      .CFG   (CFG),
      .snap_t(snap_t),
      .tag_t (tag_t),
      .LOW_W (LOW_W)
  ) u_lags (
      .clk          (clk),
      .rst_n        (rst_n),
      .snap         (snap),
      .const_cr     (const_cr_q),
      .const_ci     (const_ci_q),
      .const_rr     (const_rr_q),
      .issue        (issue),
      .corr_tag     (corr_tag),
      .neg_cr       (neg_cr),
      .neg_ci       (neg_ci),
      .rr           (rr),
      .ri           (ri),
      .pair_low_tag (pair_low_tag),
      .pair_c_low   (pair_c_low),
      .pair_r_low   (pair_r_low),
      .pair_high_tag(pair_high_tag),
      .pair_c_high  (pair_c_high),
      .pair_r_high  (pair_r_high)
  );

  logic pass1_corr;
  logic pass1_pair_low;
  logic pass1_pair_high;
  logic lag0_corr;
  logic lag0_pair_low;
  logic lag0_pair_high;

  assign pass1_corr      = corr_tag.valid && !corr_tag.pass2;
  assign pass1_pair_low  = pair_low_tag.valid && !pair_low_tag.pass2;
  assign pass1_pair_high = pair_high_tag.valid && !pair_high_tag.pass2;
  assign lag0_corr       = pass1_corr && corr_tag.lag == '0;
  assign lag0_pair_low   = pass1_pair_low && pair_low_tag.lag == '0;
  assign lag0_pair_high  = pass1_pair_high && pair_high_tag.lag == '0;

  // ==========================================================================
  // Block sums
  // ==========================================================================

  // A lag's low halves are summed as it leaves stage 5 and its high halves
  // a cycle later with the carry of the same lag, so no carry is left over
  // after the last lag. The sums are reset because the row sum feeds a
  // leading-one detector, which must not see one half of it undefined.
  low_sum_t   sum_acc_low_q;
  low_sum_t   row_acc_low_q;
  acc_high_t  sum_acc_high_q;
  acc_high_t  row_acc_high_q;
  low_t       coh0_low_q;
  pair_high_t coh0_high_q;
  corr_t      power_q;

  always_ff @(posedge clk) begin
    if (lag0_corr) begin
      power_q <= rr;
    end
    if (lag0_pair_low) begin
      coh0_low_q <= pair_c_low;
    end
    if (lag0_pair_high) begin
      coh0_high_q <= pair_c_high;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_acc_low_q  <= '0;
      row_acc_low_q  <= '0;
      sum_acc_high_q <= '0;
      row_acc_high_q <= '0;
    end else begin
      if (lag0_pair_low) begin
        sum_acc_low_q <= '{carry: 1'b0, value: pair_c_low};
        row_acc_low_q <= '{carry: 1'b0, value: pair_r_low};
      end else if (pass1_pair_low) begin
        sum_acc_low_q <= low_add(sum_acc_low_q.value, pair_c_low);
        row_acc_low_q <= low_add(row_acc_low_q.value, pair_r_low);
      end
      if (lag0_pair_high) begin
        sum_acc_high_q <= acc_high_t'(pair_c_high);
        row_acc_high_q <= acc_high_t'(pair_r_high);
      end else if (pass1_pair_high) begin
        sum_acc_high_q <= sum_acc_high_q + acc_high_t'(pair_c_high)
            + acc_high_t'(sum_acc_low_q.carry);
        row_acc_high_q <= row_acc_high_q + acc_high_t'(pair_r_high)
            + acc_high_t'(row_acc_low_q.carry);
      end
    end
  end

  // ==========================================================================
  // Figures
  // ==========================================================================

  acc_t               sum_acc;
  logic [    H_W-1:0] h_value;
  logic               p_found;
  logic               h_found;
  logic [P_POS_W-1:0] p_top;
  logic [H_POS_W-1:0] h_top;

  assign sum_acc = {sum_acc_high_q, sum_acc_low_q.value};
  assign h_value = {row_acc_high_q, row_acc_low_q.value, 1'b0};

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

  // leading ones, and the improper bound shifted by the upper bits of the
  // setting a step ahead
  logic                p_positive_q;
  logic  [P_POS_W-1:0] p_top_q;
  logic  [H_POS_W-1:0] h_top_q;
  size_t               part_coarse_q;
  size_t               p_part_q;

  always_ff @(posedge clk) begin
    if (step == step_t'(PART_STEP)) begin
      part_coarse_q <= size_t'(power_q) >> {improper_shift_q[3:IMPROPER_FINE_W],
                                            IMPROPER_FINE_W'(0)};
    end
    if (step == step_t'(ACC_STEP)) begin
      p_positive_q <= !power_q[CORR_W-1] && p_found;
      p_top_q      <= p_top;
      h_top_q      <= h_top;
      p_part_q     <= part_coarse_q >> improper_shift_q[IMPROPER_FINE_W-1:0];
    end
  end

  // Metric before saturation, tests and the tap shift. The metric is shifted
  // by the upper bits of L(P) here and by the lower bits as the figures are
  // registered. The improper test compares |cr(0)| + |ci(0)| with its bound
  // one half at a time and joins the results with the figures.
  logic        [METRIC_WIDE_W-1:0] metric_coarse_q;
  logic                            low_power_q;
  logic                            coh_above_high_q;
  logic                            coh_equal_high_q;
  logic                            coh_above_low_q;
  shift_t                          tap_shift_q;
  logic signed [         LP_W-1:0] power_log2;
  logic        [      P_POS_W-1:0] p_top_coarse;
  pair_t                           part;

  assign power_log2   = LP_W'(p_top_q) - LP_W'(m_q);
  assign p_top_coarse = {p_top_q[P_POS_W-1:METRIC_FINE_W], METRIC_FINE_W'(0)};
  assign part         = pair_t'(p_part_q);

  always_ff @(posedge clk) begin
    if (step == step_t'(SHIFT_STEP)) begin
      metric_coarse_q  <= {sum_acc, METRIC_FRAC'(0)} >> p_top_coarse;
      low_power_q      <= !p_positive_q || power_log2 < LP_W'(low_power_limit_q);
      coh_above_high_q <= coh0_high_q > part[PAIR_W-1:LOW_W];
      coh_equal_high_q <= coh0_high_q == part[PAIR_W-1:LOW_W];
      coh_above_low_q  <= coh0_low_q > part[LOW_W-1:0];
      tap_shift_q      <= shift_t'(h_top_q) - shift_t'(COEF_W);
    end
  end

  figures_t                     figures_q;
  logic     [METRIC_WIDE_W-1:0] metric_wide;
  logic                         metric_over;
  logic                         improper;

  assign metric_wide = metric_coarse_q >> p_top_q[METRIC_FINE_W-1:0];
  assign metric_over = |metric_wide[METRIC_WIDE_W-1:BOUND_W];
  assign improper    = p_positive_q
      && (coh_above_high_q || (coh_equal_high_q && coh_above_low_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      figures_q <= '0;
    end else begin
      figures_q.valid <= step == step_t'(FIGURE_STEP);
      if (step == step_t'(FIGURE_STEP)) begin
        figures_q.reasons[REASON_DISABLED]  <= !enabled_q;
        figures_q.reasons[REASON_LOW_POWER] <= low_power_q;
        figures_q.reasons[REASON_CLIPPING]  <= clipping_q;
        figures_q.reasons[REASON_IMPROPER]  <= improper;
        if (!p_positive_q) begin
          figures_q.metric <= '0;
        end else if (metric_over) begin
          figures_q.metric <= '1;
        end else begin
          figures_q.metric <= metric_wide[BOUND_W-1:0];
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
  // registers keep the lag, so the corr stage computes it again.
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
          err_q.error <= err_value_t'(neg_cr);
          err_q.shift <= tap_shift_q;
        end else begin
          err_q.error <= err_value_t'(neg_ci);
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
      check_corr_tag_q <= corr_tag;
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

  // whole-width references of the split block sums
  function automatic size_t check_size(corr_t value);
    return value[CORR_W-1] ? size_t'(-value) : size_t'(value);
  endfunction

  acc_t check_sum_acc_q;
  acc_t check_row_acc_q;

  always_ff @(posedge clk) begin
    if (lag0_corr) begin
      check_sum_acc_q <= acc_t'(check_size(neg_cr)) + acc_t'(check_size(neg_ci));
      check_row_acc_q <= acc_t'(check_size(rr)) + acc_t'(check_size(ri));
    end else if (pass1_corr) begin
      check_sum_acc_q <= check_sum_acc_q + acc_t'(check_size(neg_cr)) + acc_t'(check_size(neg_ci));
      check_row_acc_q <= check_row_acc_q + acc_t'(check_size(rr)) + acc_t'(check_size(ri));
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

  a_offset_error :
  assert property (step == step_t'(OFFSET_STEP + 1) |->
      e_d_i_q == err_value_t'(off_floor_i_q) + err_value_t'(off_round_i_q)
      && e_d_q_q == err_value_t'(off_floor_q_q) + err_value_t'(off_round_q_q))
  else $error("chg_iqc_error: offset error overflowed its width");

  a_products :
  assert property (step == step_t'(SQUARE_STEP) |-> product_q == mu_i_q * mu_i_q
      ##1 product_q == mu_q_q * mu_q_q ##(BASE_STEP - SQUARE_STEP - 1) product_q == mu_i_q * mu_q_q)
  else $error("chg_iqc_error: split product differs from the whole one");

  a_constants :
  assert property (step == step_t'(CONST_STEP + 1) |->
      base_cr_q == base_t'(square_i_q) - base_t'(square_q_q)
      && base_rr_q == base_t'(square_i_q) + base_t'(square_q_q)
      && const_cr_q == corr_t'(base_cr_q) <<< (LB + int'(n_excess_q))
      && const_rr_q == corr_t'(base_rr_q) <<< (LB + int'(n_excess_q))
      && const_ci_q == corr_t'(base_ci_q) <<< (LB + 1 + int'(n_excess_q)))
  else $error("chg_iqc_error: split mean constants differ from the whole ones");

  a_block_sums :
  assert property (step == step_t'(ACC_STEP) |->
      sum_acc == check_sum_acc_q && h_value == {check_row_acc_q, 1'b0})
  else $error("chg_iqc_error: split block sums differ from the whole ones");

  a_split_tests :
  assert property (step == step_t'(FIGURE_STEP) |->
      p_part_q == size_t'(power_q) >> improper_shift_q
      && improper == (p_positive_q && {coh0_high_q, coh0_low_q} > part)
      && metric_wide == {sum_acc, METRIC_FRAC'(0)} >> p_top_q)
  else $error("chg_iqc_error: two-step shift or split compare wrong");

  a_done_step :
  assert property (done == (step == step_t'(DONE_STEP)))
  else $error("chg_iqc_error: done outside its step");

  a_figures_step :
  assert property (figures_q.valid == (step == step_t'(FIGURES_STEP)))
  else $error("chg_iqc_error: figures outside their step");

  a_lag_stages :
  assert property (step > step_t'(STAGES) |-> corr_tag == $past(
      issue, STAGE_CORR
  ) && pair_low_tag == $past(
      issue, STAGE_PAIR_LOW
  ) && pair_high_tag == $past(
      issue, STAGES
  ))
  else $error("chg_iqc_error: lag pipeline stages differ from the schedule");

  a_power_issue :
  assert property (lag0_corr |-> step == step_t'(PASS1_STEP + STAGE_CORR))
  else $error("chg_iqc_error: lag 0 out of step");

  a_tap_source :
  assert property (load && load_field >= FB'(2) && !load_field[0] |->
      corr_tag.valid && corr_tag.pass2
      && FB'(corr_tag.lag) == (load_field - FB'(2)) >> 1)
  else $error("chg_iqc_error: tap error taken from the wrong lag");

  a_tap_repeat :
  assert property (load && load_field >= FB'(2) && load_field[0] |->
      !corr_tag.valid && check_corr_tag_q.valid && check_corr_tag_q.pass2
      && FB'(check_corr_tag_q.lag) == (load_field - FB'(3)) >> 1)
  else $error("chg_iqc_error: imaginary part of a tap not held in the pipeline");

  a_tap_held :
  assert property (load && load_field >= FB'(2) && load_field[0] |-> neg_ci == $past(neg_ci))
  else $error("chg_iqc_error: imaginary part of a tap changed in the gap of pass 2");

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
