// ============================================================================
// chg_error.sv : error former, sequence and pass 2 errors
// ============================================================================

module chg_error #(
  parameter chg_pkg::chg_cfg_t CFG       = chg_pkg::CFG_DEFAULT,
  parameter type               snap_t    = logic,
  parameter type               bank_t    = logic,
  parameter type               verdict_t = logic,
  parameter type               err_t     = logic
) (
  input  logic               clk,
  input  logic               rst_n,
  input  snap_t              snap,
  input  logic               snap_valid,
  input  bank_t              active,
  input  chg_pkg::qual_cfg_t qual,
  output verdict_t           verdict,
  output err_t               err,
  output logic               busy,        // seq_busy: the SEQ_LEN cycles after snap_valid
  output logic               decide       // pulse in the last busy cycle, the guard's decision cycle
);

  // ==========================================================================
  // Formats
  // ==========================================================================

  function automatic int max_of(int left, int right);
    return (left > right) ? left : right;
  endfunction

  localparam int LANES = CFG.lanes;
  localparam int WIDTH = CFG.width;
  localparam int COEF_W = CFG.coef_w;
  localparam int LB = chg_pkg::lane_bits(CFG);
  localparam int MF = chg_pkg::MEAN_FRAC;
  localparam int EF = chg_pkg::err_frac(CFG);
  localparam int EW = chg_pkg::err_w(CFG);
  localparam int WW = EW + 1;
  localparam int GW = chg_pkg::grad_w(CFG);
  localparam int SEQ_LEN = chg_pkg::seq_len(CFG);
  localparam int LOG2_W = chg_pkg::SHIFT_W;
  localparam int LOG2_MAX = chg_pkg::BLOCK_LOG2_MAX;

  // snapshot fields
  localparam int MEAN_W = chg_pkg::mean_w(CFG);
  localparam int POWER_W = chg_pkg::power_w(CFG);
  localparam int PAIR_W = chg_pkg::pair_w(CFG);
  localparam int CROSS_W = chg_pkg::cross_w(CFG);

  // front end, exact for every snapshot within the field widths
  localparam int MU_W = chg_pkg::mu_w(CFG);
  localparam int SQUARE_W = 2 * MU_W;
  localparam int C2_W = SQUARE_W + LOG2_MAX - 2 * MF;
  localparam int FRONT_W = max_of(max_of(POWER_W + 1, PAIR_W), C2_W) + 1;
  localparam int K_TERM_W = COEF_W + LOG2_MAX;
  localparam int RAW_W = max_of(MEAN_W, K_TERM_W) + 1;

  // lane sums and block figures
  localparam int SUM_W = FRONT_W + LB;
  localparam int X_W = max_of(CROSS_W + 1, C2_W + LB + 1) + 1;
  localparam int P_POS_W = $clog2(FRONT_W);

  // normalized values; u and v add two lane values and twice a lane
  // average, so they take two bits over a lane value
  localparam int NORM_W = max_of(max_of(FRONT_W + 2, X_W - LB), MEAN_W + 1);
  localparam int AMOUNT_W = $clog2(NORM_W + EF + 1);

  typedef logic signed [NORM_W-1:0] norm_value_t;
  typedef logic [AMOUNT_W-1:0] norm_amount_t;

  // ==========================================================================
  // Schedule (sequence steps, step 0 is the cycle after snap_valid)
  // ==========================================================================

  // Pass 1 issues lanes at steps 0 to LANES-1. The figures take the
  // normalized correlations at NORMED_STEP and are done FIGURES_DONE steps
  // later, and pass 2 starts so that its first error follows the verdict.
  localparam int FIGURES_DONE = 29;
  localparam int SPREAD_STEP = LANES + 4;
  localparam int SUMS_STEP = LANES + 5;
  localparam int FIGURE_STEP = SUMS_STEP + 1;
  localparam int LEVEL_STEP = SUMS_STEP + 1;
  localparam int COHERENT_STEP = SUMS_STEP + 2;
  localparam int NORMED_STEP = FIGURE_STEP + 4;
  localparam int VERDICT_STEP = NORMED_STEP + FIGURES_DONE;
  localparam int LAST_STEP = SEQ_LEN - 1;
  localparam int STEP_W = $clog2(SEQ_LEN);

  // lane pipeline stages, counted from the issue step
  localparam int F1 = 1;
  localparam int F2 = 2;
  localparam int F3 = 3;
  localparam int F4 = 4;
  localparam int F5 = 5;
  localparam int F6 = 6;
  localparam int F7 = 7;
  localparam int NORM_OUT = 10;
  localparam int MULT_IN = 11;
  localparam int PASS2_LATENCY = 9;
  localparam int ERR_STAGE = MULT_IN + PASS2_LATENCY + 1;

  localparam int PASS2_STEP = VERDICT_STEP + 2 - ERR_STAGE;

  // ==========================================================================
  // Sequence counter
  // ==========================================================================

  logic              busy_q;
  logic [STEP_W-1:0] step_q;
  logic              start;

  assign start = snap_valid && !busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      step_q <= '0;
    end else if (start) begin
      busy_q <= 1'b1;
      step_q <= '0;
    end else if (busy_q) begin
      busy_q <= step_q != STEP_W'(LAST_STEP);
      step_q <= (step_q == STEP_W'(LAST_STEP)) ? '0 : step_q + 1'b1;
    end
  end

  assign busy   = busy_q;
  assign decide = busy_q && step_q == STEP_W'(LAST_STEP);

  // pass 1 steps
  logic at_spread;
  logic at_sums;
  logic at_figures;
  logic at_level;
  logic at_coherent;
  logic at_normed;
  logic at_verdict;

  assign at_spread   = busy_q && step_q == STEP_W'(SPREAD_STEP);
  assign at_sums     = busy_q && step_q == STEP_W'(SUMS_STEP);
  assign at_figures  = busy_q && step_q == STEP_W'(FIGURE_STEP);
  assign at_level    = busy_q && step_q == STEP_W'(LEVEL_STEP);
  assign at_coherent = busy_q && step_q == STEP_W'(COHERENT_STEP);
  assign at_normed   = busy_q && step_q == STEP_W'(NORMED_STEP);
  assign at_verdict  = busy_q && step_q == STEP_W'(VERDICT_STEP);

  // ==========================================================================
  // Lane issue and stage tags
  // ==========================================================================

  typedef struct packed {
    logic          valid;
    logic          pass2;
    logic [LB-1:0] lane;
  } tag_t;

  logic          issue_valid;
  logic          issue_pass2;
  logic [LB-1:0] issue_lane;

  assign issue_pass2 = busy_q && step_q >= STEP_W'(PASS2_STEP)
      && step_q < STEP_W'(PASS2_STEP + LANES);
  assign issue_valid = issue_pass2 || (busy_q && step_q < STEP_W'(LANES));
  assign issue_lane = issue_pass2 ? LB'(step_q - STEP_W'(PASS2_STEP)) : LB'(step_q);

  // lane issued in the next cycle, lane 0 while idle
  logic [STEP_W-1:0] ahead_step;
  logic [    LB-1:0] ahead_lane;

  assign ahead_step = busy_q ? step_q + 1'b1 : '0;
  assign ahead_lane = (ahead_step >= STEP_W'(PASS2_STEP)) ? LB'(ahead_step - STEP_W'(PASS2_STEP))
                                                          : LB'(ahead_step);

  tag_t stage_tag[1:ERR_STAGE];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 1; stage <= ERR_STAGE; stage++) begin
        stage_tag[stage] <= '0;
      end
    end else begin
      stage_tag[1] <= '{valid: issue_valid, pass2: issue_pass2, lane: issue_lane};
      for (int stage = 2; stage <= ERR_STAGE; stage++) begin
        stage_tag[stage] <= stage_tag[stage-1];
      end
    end
  end

  // pass membership of the stages in use
  logic pass1_f1;
  logic pass1_f2;
  logic pass1_f3;
  logic pass1_f4;
  logic pass2_f6;
  logic pass2_f7;
  logic pass2_mult;
  logic pass2_err;

  assign pass1_f1   = stage_tag[F1].valid && !stage_tag[F1].pass2;
  assign pass1_f2   = stage_tag[F2].valid && !stage_tag[F2].pass2;
  assign pass1_f3   = stage_tag[F3].valid && !stage_tag[F3].pass2;
  assign pass1_f4   = stage_tag[F4].valid && !stage_tag[F4].pass2;
  assign pass2_f6   = stage_tag[F6].valid && stage_tag[F6].pass2;
  assign pass2_f7   = stage_tag[F7].valid && stage_tag[F7].pass2;
  assign pass2_mult = stage_tag[MULT_IN].valid && stage_tag[MULT_IN].pass2;
  assign pass2_err  = stage_tag[ERR_STAGE-1].valid && stage_tag[ERR_STAGE-1].pass2;

  // ==========================================================================
  // Front end and pass 1 sums
  // ==========================================================================

  localparam int ALT_POS_W = $clog2(MEAN_W);

  typedef logic signed [FRONT_W-1:0] front_value_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [X_W-1:0] cross_t;
  typedef logic signed [RAW_W-1:0] raw_t;

  logic         [   LOG2_W-1:0] block_log2;
  logic                         lag_three;
  sum_t                         sum_mean;
  sum_t                         sum_power;
  sum_t                         sum_lag;
  sum_t                         sum_pw;
  sum_t                         sum_lg;
  sum_t                         sum_pr;
  sum_t                         sum_fr;
  cross_t                       near_total;
  cross_t                       wide_total;
  logic                         alt_found;
  logic         [ALT_POS_W-1:0] alt_top;
  raw_t                         raw_max;
  raw_t                         raw_min;
  front_value_t                 f5_pw;
  front_value_t                 f5_pr;
  front_value_t                 f5_fr;
  logic signed  [   MEAN_W-1:0] f5_mean;
  front_value_t                 pr_prev;
  front_value_t                 fr_behind;
  front_value_t                 pw_ahead;
  front_value_t                 pw_back2;

  // d stays at 2 with two lanes
  assign block_log2 = snap.info.block_log2;
  assign lag_three  = LANES > 2 && snap.far_lag == chg_pkg::FAR_LAG_W'(3);

  chg_error_front #(
    .CFG    (CFG),
    .bank_t (bank_t),
    .value_t(front_value_t),
    .sum_t  (sum_t),
    .cross_t(cross_t),
    .raw_t  (raw_t)
  ) u_front (
    .clk       (clk),
    .rst_n     (rst_n),
    .mean      (snap.mean),
    .power     (snap.power),
    .pair      (snap.pair),
    .lag       (snap.lag),
    .alt       (snap.alt),
    .far_sum   (snap.far_sum),
    .near_sum  (snap.near_sum),
    .wide_sum  (snap.wide_sum),
    .block_log2(block_log2),
    .lag_three (lag_three),
    .active    (active),
    .start     (start),
    .issue_lane(issue_lane),
    .ahead_lane(ahead_lane),
    .pass1_f1  (pass1_f1),
    .pass1_f2  (pass1_f2),
    .pass1_f3  (pass1_f3),
    .pass1_f4  (pass1_f4),
    .f3_lane   (stage_tag[F3].lane),
    .f5_valid  (stage_tag[F5].valid),
    .f5_lane   (stage_tag[F5].lane),
    .f6_lane   (stage_tag[F6].lane),
    .sum_mean  (sum_mean),
    .sum_power (sum_power),
    .sum_lag   (sum_lag),
    .sum_pw    (sum_pw),
    .sum_lg    (sum_lg),
    .sum_pr    (sum_pr),
    .sum_fr    (sum_fr),
    .near_total(near_total),
    .wide_total(wide_total),
    .alt_found (alt_found),
    .alt_top   (alt_top),
    .raw_max   (raw_max),
    .raw_min   (raw_min),
    .f5_pw     (f5_pw),
    .f5_pr     (f5_pr),
    .f5_fr     (f5_fr),
    .f5_mean   (f5_mean),
    .pr_prev   (pr_prev),
    .fr_behind (fr_behind),
    .pw_ahead  (pw_ahead),
    .pw_back2  (pw_back2)
  );

  // block figures
  logic signed [FRONT_W-1:0] p_value;
  logic signed [FRONT_W-1:0] a_pair;
  logic signed [FRONT_W-1:0] a_far;
  logic signed [ MEAN_W-1:0] a_mean;
  norm_value_t               a_near;
  norm_value_t               a_wide;
  logic                      p_positive_q;
  logic        [P_POS_W-1:0] p_top_q;

  assign p_value = FRONT_W'(sum_pw >>> LB);
  assign a_pair  = FRONT_W'(sum_pr >>> LB);
  assign a_far   = FRONT_W'(sum_fr >>> LB);
  assign a_mean  = MEAN_W'(sum_mean >>> LB);
  assign a_near  = NORM_W'(near_total >>> LB);
  assign a_wide  = NORM_W'(wide_total >>> LB);

  // ==========================================================================
  // Normalizers
  // ==========================================================================

  // 0: P, then pw - P (e_g)
  // 1: A_pair, then pr - pr[m-1] (s)
  // 2: A_near, then pr + pr[m-1] - 2*A_pair (u)
  // 3: A_far, then fr + fr[m-d] - 2*A_far (v)
  // 4: A_wide, then mean - A_mean (e_k)
  // 5: pass 2 only, fr - fr[m-d] (f)
  // 6: pass 2 only, pw[m+1] - pw[m-1] (h), one step later
  localparam int NORMS = 7;
  localparam int NORM_G = 0;
  localparam int NORM_S = 1;
  localparam int NORM_U = 2;
  localparam int NORM_V = 3;
  localparam int NORM_K = 4;
  localparam int NORM_F = 5;
  localparam int NORM_H = 6;
  localparam int HALF_W = NORM_W / 2;
  localparam int UPPER_W = NORM_W - HALF_W;

  norm_value_t                 norm_first     [NORMS];
  norm_value_t                 norm_second    [NORMS];
  norm_value_t                 norm_less      [NORMS];
  logic         [  NORM_W-1:0] norm_inverse   [NORMS];
  logic         [  HALF_W+1:0] norm_low_q     [NORMS];
  logic         [ UPPER_W-1:0] norm_high_q    [NORMS];
  norm_value_t                 norm_joined    [NORMS];
  norm_value_t                 norm_value     [NORMS];
  norm_amount_t                norm_amount    [NORMS];
  logic                        norm_zero      [NORMS];
  logic         [   NORMS-1:0] norm_in_valid;
  logic                        norm_out_valid [NORMS];
  logic signed  [      EW-1:0] norm_result    [NORMS];
  logic         [AMOUNT_W-1:0] k_amount_q;
  logic                        k_zero_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_in_valid <= '0;
    end else begin
      norm_in_valid         <= {NORMS{at_figures || pass2_f6}};
      norm_in_valid[NORM_F] <= pass2_f6;
      norm_in_valid[NORM_H] <= pass2_f7;
    end
  end

  // pass 2 inputs, first + second - less
  always_comb begin
    norm_first[NORM_G]  = NORM_W'(f5_pw);
    norm_second[NORM_G] = '0;
    norm_less[NORM_G]   = NORM_W'(p_value);
    norm_first[NORM_S]  = NORM_W'(f5_pr);
    norm_second[NORM_S] = '0;
    norm_less[NORM_S]   = NORM_W'(pr_prev);
    norm_first[NORM_U]  = NORM_W'(f5_pr);
    norm_second[NORM_U] = NORM_W'(pr_prev);
    norm_less[NORM_U]   = NORM_W'(a_pair) <<< 1;
    norm_first[NORM_V]  = NORM_W'(f5_fr);
    norm_second[NORM_V] = NORM_W'(fr_behind);
    norm_less[NORM_V]   = NORM_W'(a_far) <<< 1;
    norm_first[NORM_K]  = NORM_W'(f5_mean);
    norm_second[NORM_K] = '0;
    norm_less[NORM_K]   = NORM_W'(a_mean);
    norm_first[NORM_F]  = NORM_W'(f5_fr);
    norm_second[NORM_F] = '0;
    norm_less[NORM_F]   = NORM_W'(fr_behind);
    norm_first[NORM_H]  = NORM_W'(pw_ahead);
    norm_second[NORM_H] = '0;
    norm_less[NORM_H]   = NORM_W'(pw_back2);
  end

  // The inputs are summed in halves over two steps, with the carry of the
  // low half registered, to keep the carry chains within one clock. The
  // subtrahend is added as its inverse plus one.
  always_comb begin
    for (int index = 0; index < NORMS; index++) begin
      norm_inverse[index] = ~norm_less[index];
    end
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < NORMS; index++) begin
      norm_low_q[index] <= (HALF_W + 2)'(norm_first[index][HALF_W-1:0])
          + (HALF_W + 2)'(norm_second[index][HALF_W-1:0])
          + (HALF_W + 2)'(norm_inverse[index][HALF_W-1:0]) + (HALF_W + 2)'(1);
      norm_high_q[index] <= norm_first[index][NORM_W-1:HALF_W]
          + norm_second[index][NORM_W-1:HALF_W] + norm_inverse[index][NORM_W-1:HALF_W];
    end
  end

  always_comb begin
    for (int index = 0; index < NORMS; index++) begin
      norm_joined[index] = {
        norm_high_q[index] + UPPER_W'(norm_low_q[index][HALF_W+1:HALF_W]),
        norm_low_q[index][HALF_W-1:0]
      };
    end
  end

  // The e_k path uses the shift n - KF, fed to the normalizer as n + WIDTH.
  always_ff @(posedge clk) begin
    if (at_figures) begin
      norm_value[NORM_G] <= NORM_W'(p_value);
      norm_value[NORM_S] <= NORM_W'(a_pair);
      norm_value[NORM_U] <= a_near;
      norm_value[NORM_V] <= NORM_W'(a_far);
      norm_value[NORM_K] <= a_wide;
      k_amount_q         <= AMOUNT_W'(p_top_q);
      k_zero_q           <= !p_positive_q;
    end else begin
      for (int index = 0; index < NORM_F; index++) begin
        norm_value[index] <= norm_joined[index];
      end
      k_amount_q <= AMOUNT_W'(block_log2) + AMOUNT_W'(WIDTH);
      k_zero_q   <= 1'b0;
    end
    norm_value[NORM_F] <= norm_joined[NORM_F];
    norm_value[NORM_H] <= norm_joined[NORM_H];
  end

  always_comb begin
    for (int index = 0; index < NORMS; index++) begin
      norm_amount[index] = AMOUNT_W'(p_top_q);
      norm_zero[index]   = !p_positive_q;
    end
    norm_amount[NORM_K] = k_amount_q;
    norm_zero[NORM_K]   = k_zero_q;
  end

  for (genvar index = 0; index < NORMS; index++) begin : g_norm
    chg_error_norm #(
      .CFG     (CFG),
      .value_t (norm_value_t),
      .amount_t(norm_amount_t)
    ) u_norm (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (norm_in_valid[index]),
      .value    (norm_value[index]),
      .amount   (norm_amount[index]),
      .zero     (norm_zero[index]),
      .out_valid(norm_out_valid[index]),
      .result   (norm_result[index])
    );
  end

  // ==========================================================================
  // Qualifier and pass 1 figures
  // ==========================================================================

  // The settings are copied into the error former a clock before use. They
  // fan out from the register file to every shifter of the qualifier and
  // the figures, and the copy keeps that load off the timed paths. A write
  // that acts by the end of the snap_valid cycle still applies.
  chg_pkg::qual_cfg_t qual_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qual_q <= chg_pkg::QUAL_RESET;
    end else begin
      qual_q <= qual;
    end
  end

  logic                                    figures_done;
  logic                                    b_freeze;
  logic                                    s_freeze;
  logic                                    b_alt_hold;
  logic signed [chg_pkg::STEP_SHIFT_W-1:0] shift_g;
  logic signed [chg_pkg::STEP_SHIFT_W-1:0] shift_s;
  logic signed [chg_pkg::STEP_SHIFT_W-1:0] shift_b;
  logic signed [                   EW-1:0] r0;
  logic signed [                   EW-1:0] r1;
  logic signed [                   WW-1:0] w_s1;
  logic signed [                   WW-1:0] w_sd;
  logic signed [                   WW-1:0] b_power;
  logic signed [                   WW-1:0] b_pair;
  logic signed [                   WW-1:0] b_far;

  chg_error_figures #(
    .CFG(CFG)
  ) u_figures (
    .clk         (clk),
    .rst_n       (rst_n),
    .b_det_shift (qual_q.b_det_shift),
    .b_sens_shift(qual_q.b_sens_shift),
    .s_sens_shift(qual_q.s_sens_shift),
    .lag_three   (lag_three),
    .p_positive  (p_positive_q),
    .load        (at_normed),
    .r0_in       (norm_result[NORM_G]),
    .r1_in       (norm_result[NORM_S]),
    .rd_in       (norm_result[NORM_V]),
    .rn_in       (norm_result[NORM_U]),
    .rw_in       (norm_result[NORM_K]),
    .r0          (r0),
    .r1          (r1),
    .w_s1        (w_s1),
    .w_sd        (w_sd),
    .b_power     (b_power),
    .b_pair      (b_pair),
    .b_far       (b_far),
    .done        (figures_done),
    .b_freeze    (b_freeze),
    .s_freeze    (s_freeze),
    .b_alt_hold  (b_alt_hold),
    .shift_g     (shift_g),
    .shift_s     (shift_s),
    .shift_b     (shift_b)
  );

  chg_error_qual #(
    .CFG      (CFG),
    .verdict_t(verdict_t),
    .value_t  (front_value_t),
    .sum_t    (sum_t),
    .raw_t    (raw_t)
  ) u_qual (
    .clk        (clk),
    .rst_n      (rst_n),
    .low_power  (qual_q.low_power),
    .degen_shift(qual_q.degen_shift),
    .coh_shift  (qual_q.coh_shift),
    .mean_shift (qual_q.mean_shift),
    .clip_limit (qual_q.clip_limit),
    .block_log2 (block_log2),
    .enabled    (snap.info.enabled),
    .aborted    (snap.aborted),
    .clip_count (snap.clip_count),
    .at_spread  (at_spread),
    .at_sums    (at_sums),
    .at_level   (at_level),
    .at_coherent(at_coherent),
    .at_verdict (at_verdict),
    .p_value    (p_value),
    .sum_power  (sum_power),
    .sum_lag    (sum_lag),
    .sum_pw     (sum_pw),
    .sum_lg     (sum_lg),
    .alt_found  (alt_found),
    .alt_top    (alt_top),
    .raw_max    (raw_max),
    .raw_min    (raw_min),
    .b_freeze   (b_freeze),
    .s_freeze   (s_freeze),
    .b_alt_hold (b_alt_hold),
    .shift_g    (shift_g),
    .shift_s    (shift_s),
    .shift_b    (shift_b),
    .p_positive (p_positive_q),
    .p_top      (p_top_q),
    .verdict    (verdict)
  );

  // ==========================================================================
  // Pass 2 errors
  // ==========================================================================

  logic signed [EW-1:0] e_g_q;
  logic signed [EW-1:0] s_q;
  logic signed [EW-1:0] f_q;
  logic signed [EW-1:0] u_q;
  logic signed [EW-1:0] v_q;
  logic signed [EW-1:0] e_s_value;
  logic signed [GW-1:0] e_b_value;

  // e_g, s, f, u and v wait a step for h
  always_ff @(posedge clk) begin
    e_g_q <= norm_result[NORM_G];
    s_q   <= norm_result[NORM_S];
    f_q   <= norm_result[NORM_F];
    u_q   <= norm_result[NORM_U];
    v_q   <= norm_result[NORM_V];
  end

  chg_error_pass2 #(
    .CFG(CFG)
  ) u_pass2 (
    .clk     (clk),
    .rst_n   (rst_n),
    .r0      (r0),
    .r1      (r1),
    .w_s1    (w_s1),
    .w_sd    (w_sd),
    .b_power (b_power),
    .b_pair  (b_pair),
    .b_far   (b_far),
    .in_valid(pass2_mult),
    .s       (s_q),
    .h       (norm_result[NORM_H]),
    .f       (f_q),
    .e_g     (e_g_q),
    .u       (u_q),
    .v       (v_q),
    .e_s     (e_s_value),
    .e_b     (e_b_value)
  );

  // e_k and e_g wait for e_s and e_b
  logic signed [EW-1:0] e_k_delay[  MULT_IN:ERR_STAGE-1];
  logic signed [EW-1:0] e_g_delay[MULT_IN+1:ERR_STAGE-1];

  always_ff @(posedge clk) begin
    e_k_delay[MULT_IN]   <= norm_result[NORM_K];
    e_g_delay[MULT_IN+1] <= e_g_q;
    for (int stage = MULT_IN + 1; stage < ERR_STAGE; stage++) begin
      e_k_delay[stage] <= e_k_delay[stage-1];
    end
    for (int stage = MULT_IN + 2; stage < ERR_STAGE; stage++) begin
      e_g_delay[stage] <= e_g_delay[stage-1];
    end
  end

  err_t err_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_q <= '0;
    end else begin
      err_q.valid <= pass2_err;
      err_q.last  <= pass2_err && stage_tag[ERR_STAGE-1].lane == LB'(LANES - 1);
      if (pass2_err) begin
        err_q.lane <= stage_tag[ERR_STAGE-1].lane;
        err_q.e_k  <= e_k_delay[ERR_STAGE-1];
        err_q.e_g  <= e_g_delay[ERR_STAGE-1];
        err_q.e_s  <= e_s_value;
        err_q.e_b  <= e_b_value;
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

  if (LANES != (1 << LB)) begin : g_lanes_check
    $error("chg_error: LANES must be a power of two");
  end

  // pass 2 must start after the pass 1 normalizers and end clear of the
  // adaptation engine's hold pass
  localparam int LAST_ERROR_STEP = PASS2_STEP + LANES - 1 + ERR_STAGE;
  localparam int HOLD_MARGIN = LANES + 10;

  if (PASS2_STEP + F7 <= NORMED_STEP || LAST_ERROR_STEP > LAST_STEP - HOLD_MARGIN)
  begin : g_schedule_check
    $error("chg_error: pass 2 does not fit the sequence");
  end

  // sequence bookkeeping
  logic        verdict_seen;
  logic [LB:0] err_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_seen <= 1'b0;
      err_count    <= '0;
    end else if (start) begin
      verdict_seen <= 1'b0;
      err_count    <= '0;
    end else begin
      if (verdict.valid) begin
        verdict_seen <= 1'b1;
      end
      if (err_q.valid) begin
        err_count <= err_count + 1'b1;
      end
    end
  end

  logic [LB-1:0] check_ahead_q;

  always_ff @(posedge clk) begin
    check_ahead_q <= ahead_lane;
  end

  a_ahead_lane :
  assert property (@(posedge clk) disable iff (check_off) issue_valid |-> issue_lane == check_ahead_q)
  else $error("chg_error: issued lane differs from the lane read ahead");

  a_no_snap_while_busy :
  assert property (@(posedge clk) disable iff (check_off) !(snap_valid && busy))
  else $error("chg_error: snap_valid while the sequence runs");

  a_busy_start :
  assert property (@(posedge clk) disable iff (check_off) snap_valid |=> $rose(busy))
  else $error("chg_error: busy did not rise after snap_valid");

  a_busy_length :
  assert property (@(posedge clk) disable iff (check_off) $rose(busy) |-> busy [* SEQ_LEN] ##1 !busy)
  else $error("chg_error: busy length differs from SEQ_LEN");

  a_decide_last :
  assert property (@(posedge clk) disable iff (check_off) decide |-> busy ##1 !busy)
  else $error("chg_error: decide outside the last busy cycle");

  a_decide_once :
  assert property (@(posedge clk) disable iff (check_off) $fell(busy) |-> $past(decide))
  else $error("chg_error: busy ended without decide");

  a_block_log2 :
  assert property (@(posedge clk) disable iff (check_off)
      start |-> int'(block_log2) inside {[chg_pkg::BLOCK_LOG2_MIN : LOG2_MAX]})
  else $error("chg_error: snapshot block length out of range");

  a_far_lag :
  assert property (@(posedge clk) disable iff (check_off) start |-> int'(snap.far_lag) inside {
      [chg_pkg::FAR_LAG_MIN : chg_pkg::FAR_LAG_MAX]})
  else $error("chg_error: snapshot far lag out of range");

  a_figures_done :
  assert property (@(posedge clk) disable iff (check_off) figures_done == at_verdict)
  else $error("chg_error: figures out of step with the verdict");

  a_verdict_once :
  assert property (@(posedge clk) disable iff (check_off) verdict.valid |-> busy && !verdict_seen
      && err_count == '0)
  else $error("chg_error: verdict not once and ahead of the errors");

  a_err_order :
  assert property (@(posedge clk) disable iff (check_off) err_q.valid |-> busy && verdict_seen
      && err_q.lane == LB'(err_count) && err_q.last == (err_count == (LB + 1)'(LANES - 1)))
  else $error("chg_error: error out of order");

  a_err_early :
  assert property (@(posedge clk) disable iff (check_off) err_q.valid |-> step_q <= STEP_W'(
      LAST_STEP - HOLD_MARGIN
  ))
  else $error("chg_error: error too late for the adaptation engine");

  a_all_errors :
  assert property (@(posedge clk) disable iff (check_off) decide |-> verdict_seen
      && err_count == (LB + 1)'(LANES))
  else $error("chg_error: sequence ended without a verdict and LANES errors");

  a_shared_slots :
  assert property (@(posedge clk) disable iff (check_off) !(at_figures && pass2_f6))
  else $error("chg_error: pass 1 and pass 2 meet on a shared normalizer");

  localparam int F8 = F7 + 1;

  logic pass2_f8;
  logic pass2_norm;

  assign pass2_f8   = stage_tag[F8].valid && stage_tag[F8].pass2;
  assign pass2_norm = stage_tag[NORM_OUT].valid && stage_tag[NORM_OUT].pass2;

  // split input sums against a single adder, two steps on
  for (genvar index = 0; index < NORMS; index++) begin : g_norm_check
    norm_value_t sum;
    norm_value_t sum_q;
    norm_value_t sum_qq;

    assign sum = norm_first[index] + norm_second[index] - norm_less[index];

    // The second simulator mishandles $past inside a generate loop, so the
    // check keeps its own two-stage copy.
    always_ff @(posedge clk) begin
      sum_q  <= sum;
      sum_qq <= sum_q;
    end

    // h is formed a step after the others, and f only in pass 2
    logic expect_valid;
    logic input_ready;

    assign expect_valid = (index == NORM_H) ? pass2_mult
        : (index == NORM_F) ? pass2_norm : at_normed || pass2_norm;
    assign input_ready = (index == NORM_H) ? pass2_f8 : pass2_f7;

    a_norm_valid :
    assert property (@(posedge clk) disable iff (check_off) norm_out_valid[index] == expect_valid)
    else $error("chg_error: normalizer %0d out of step with the schedule", index);

    a_norm_input :
    assert property (@(posedge clk) disable iff (check_off) input_ready |-> norm_value[index] == sum_qq)
    else $error("chg_error: split sum of normalizer %0d input is wrong", index);
  end

  // lanes behind the neighbor values
  logic [LB-1:0] back1_lane;
  logic [LB-1:0] back2_lane;
  logic [LB-1:0] back3_lane;
  logic          first_seen;
  logic          ahead_lane_ok;
  logic [LB-1:0] behind_lane;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      back1_lane <= '0;
      back2_lane <= '0;
      back3_lane <= '0;
      first_seen <= 1'b0;
    end else begin
      if (start) begin
        first_seen <= 1'b0;
      end else if (stage_tag[F5].valid && stage_tag[F5].lane == '0) begin
        first_seen <= 1'b1;
      end
      if (stage_tag[F5].valid) begin
        back1_lane <= stage_tag[F5].lane;
        back2_lane <= back1_lane;
        back3_lane <= back2_lane;
      end
    end
  end

  assign ahead_lane_ok = (stage_tag[F6].lane == LB'(LANES - 1)) ? first_seen
      : stage_tag[F5].valid && stage_tag[F5].pass2 && stage_tag[F5].lane == stage_tag[F6].lane + 1'b1;
  assign behind_lane = lag_three ? back3_lane : back2_lane;

  a_neighbor_lanes :
  assert property (@(posedge clk) disable iff (check_off) pass2_f6 |-> ahead_lane_ok
      && back2_lane == stage_tag[F6].lane - 1'b1)
  else $error("chg_error: h formed from the wrong lanes");

  a_far_partner :
  assert property (@(posedge clk) disable iff (check_off) stage_tag[F5].valid
      && stage_tag[F5].pass2 |-> behind_lane == stage_tag[F5].lane - (lag_three ? LB'(3) : LB'(2))
      && back1_lane == stage_tag[F5].lane - 1'b1)
  else $error("chg_error: v or u formed from the wrong lanes");

  if (LANES == 2) begin : g_two_lanes
    a_neighbor_zero :
    assert property (@(posedge clk) disable iff (check_off) pass2_mult |-> norm_result[NORM_H]
        == '0)
    else $error("chg_error: h nonzero with two lanes");
  end
`endif

endmodule
