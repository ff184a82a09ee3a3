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

  // normalized values and products
  localparam int NORM_W = max_of(max_of(FRONT_W + 1, X_W - LB), MEAN_W + 1);
  localparam int AMOUNT_W = $clog2(NORM_W + EF + 1);
  localparam int PRODUCT_W = 2 * EW;
  localparam int DIFF_W = PRODUCT_W + 1;
  localparam int TRUNC_W = DIFF_W - EF;

  localparam logic signed [TRUNC_W-1:0] E_LIMIT = TRUNC_W'((64'sd1 <<< (EW - 1)) - 1);

  typedef logic signed [NORM_W-1:0] norm_value_t;
  typedef logic [AMOUNT_W-1:0] norm_amount_t;

  // ==========================================================================
  // Schedule (sequence steps, step 0 is the cycle after snap_valid)
  // ==========================================================================

  // Pass 1 issues lanes at steps 0 to LANES-1 and pass 2 at PASS2_STEP on.
  // The pass 2 gap keeps both multipliers free for the pass 1 products.
  localparam int GAP = 5;
  localparam int PASS2_STEP = LANES + GAP;
  localparam int SPREAD_STEP = LANES + 4;
  localparam int SUMS_STEP = LANES + 5;
  localparam int FIGURE_STEP = SUMS_STEP + 1;
  localparam int LEVEL_STEP = SUMS_STEP + 1;
  localparam int COHERENT_STEP = SUMS_STEP + 2;
  localparam int NORMED_STEP = FIGURE_STEP + 4;
  localparam int MULT_STEP = NORMED_STEP + 1;
  localparam int SQUARE_STEP = MULT_STEP + 1;
  localparam int PRODUCT_STEP = MULT_STEP + 2;
  localparam int D_STEP = PRODUCT_STEP + 1;
  localparam int JOIN_STEP = PRODUCT_STEP + 2;
  localparam int FLOOR_STEP = PRODUCT_STEP + 3;
  localparam int VERDICT_STEP = PRODUCT_STEP + 4;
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
  localparam int ERR_STAGE = 16;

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
  logic at_mult;
  logic at_square;
  logic at_product;
  logic at_d;
  logic at_join;
  logic at_floor;
  logic at_verdict;

  assign at_spread   = busy_q && step_q == STEP_W'(SPREAD_STEP);
  assign at_sums     = busy_q && step_q == STEP_W'(SUMS_STEP);
  assign at_figures  = busy_q && step_q == STEP_W'(FIGURE_STEP);
  assign at_level    = busy_q && step_q == STEP_W'(LEVEL_STEP);
  assign at_coherent = busy_q && step_q == STEP_W'(COHERENT_STEP);
  assign at_normed   = busy_q && step_q == STEP_W'(NORMED_STEP);
  assign at_mult     = busy_q && step_q == STEP_W'(MULT_STEP);
  assign at_square   = busy_q && step_q == STEP_W'(SQUARE_STEP);
  assign at_product  = busy_q && step_q == STEP_W'(PRODUCT_STEP);
  assign at_d        = busy_q && step_q == STEP_W'(D_STEP);
  assign at_join     = busy_q && step_q == STEP_W'(JOIN_STEP);
  assign at_floor    = busy_q && step_q == STEP_W'(FLOOR_STEP);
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
  sum_t                         sum_mean;
  sum_t                         sum_power;
  sum_t                         sum_lag;
  sum_t                         sum_pw;
  sum_t                         sum_lg;
  sum_t                         sum_pr;
  cross_t                       x_sum;
  logic                         alt_found;
  logic         [ALT_POS_W-1:0] alt_top;
  raw_t                         raw_max;
  raw_t                         raw_min;
  front_value_t                 f5_pw;
  front_value_t                 f5_lg;
  front_value_t                 f5_pr;
  logic signed  [   MEAN_W-1:0] f5_mean;
  front_value_t                 pr_prev;
  front_value_t                 pw_ahead;
  front_value_t                 pw_back2;

  assign block_log2 = snap.info.block_log2;

  chg_error_front #(
    .CFG    (CFG),
    .bank_t (bank_t),
    .value_t(front_value_t),
    .sum_t  (sum_t),
    .cross_t(cross_t),
    .raw_t  (raw_t)
  ) u_front (
    .clk        (clk),
    .rst_n      (rst_n),
    .mean       (snap.mean),
    .power      (snap.power),
    .pair       (snap.pair),
    .lag        (snap.lag),
    .alt        (snap.alt),
    .cross_minus(snap.near_sum),
    .cross_plus (snap.wide_sum),
    .block_log2 (block_log2),
    .active     (active),
    .start      (start),
    .issue_lane (issue_lane),
    .ahead_lane (ahead_lane),
    .pass1_f1   (pass1_f1),
    .pass1_f2   (pass1_f2),
    .pass1_f3   (pass1_f3),
    .pass1_f4   (pass1_f4),
    .f3_lane    (stage_tag[F3].lane),
    .f5_valid   (stage_tag[F5].valid),
    .f5_lane    (stage_tag[F5].lane),
    .f6_lane    (stage_tag[F6].lane),
    .sum_mean   (sum_mean),
    .sum_power  (sum_power),
    .sum_lag    (sum_lag),
    .sum_pw     (sum_pw),
    .sum_lg     (sum_lg),
    .sum_pr     (sum_pr),
    .x_sum      (x_sum),
    .alt_found  (alt_found),
    .alt_top    (alt_top),
    .raw_max    (raw_max),
    .raw_min    (raw_min),
    .f5_pw      (f5_pw),
    .f5_lg      (f5_lg),
    .f5_pr      (f5_pr),
    .f5_mean    (f5_mean),
    .pr_prev    (pr_prev),
    .pw_ahead   (pw_ahead),
    .pw_back2   (pw_back2)
  );

  // block figures
  logic signed [FRONT_W-1:0] p_value;
  logic signed [FRONT_W-1:0] a_lag;
  logic signed [FRONT_W-1:0] a_pair;
  logic signed [ MEAN_W-1:0] a_mean;
  logic                      p_positive_q;
  logic        [P_POS_W-1:0] p_top_q;

  assign p_value = FRONT_W'(sum_pw >>> LB);
  assign a_lag   = FRONT_W'(sum_lg >>> LB);
  assign a_pair  = FRONT_W'(sum_pr >>> LB);
  assign a_mean  = MEAN_W'(sum_mean >>> LB);

  // ==========================================================================
  // Normalizers
  // ==========================================================================

  // 0: P, then pw - P (e_g)
  // 1: A_lag, then lg - A_lag (a)
  // 2: A_pair, then pr - pr[m-1] (s)
  // 3: X >>> LB, then mean - A_mean (e_k)
  // 4: pass 2 only, pw[m+1] - pw[m-1] (h), one step later
  localparam int NORMS = 5;
  localparam int NORM_G = 0;
  localparam int NORM_A = 1;
  localparam int NORM_S = 2;
  localparam int NORM_K = 3;
  localparam int NORM_H = 4;
  localparam int HALF_W = NORM_W / 2;
  localparam int UPPER_W = NORM_W - HALF_W;

  norm_value_t                 norm_minuend   [NORMS];
  norm_value_t                 norm_subtrahend[NORMS];
  logic         [    HALF_W:0] norm_low_q     [NORMS];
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
      norm_in_valid[NORM_H] <= pass2_f7;
    end
  end

  // pass 2 differences
  always_comb begin
    norm_minuend[NORM_G]    = NORM_W'(f5_pw);
    norm_subtrahend[NORM_G] = NORM_W'(p_value);
    norm_minuend[NORM_A]    = NORM_W'(f5_lg);
    norm_subtrahend[NORM_A] = NORM_W'(a_lag);
    norm_minuend[NORM_S]    = NORM_W'(f5_pr);
    norm_subtrahend[NORM_S] = NORM_W'(pr_prev);
    norm_minuend[NORM_K]    = NORM_W'(f5_mean);
    norm_subtrahend[NORM_K] = NORM_W'(a_mean);
    norm_minuend[NORM_H]    = NORM_W'(pw_ahead);
    norm_subtrahend[NORM_H] = NORM_W'(pw_back2);
  end

  // The differences are formed in halves over two steps, with the borrow of
  // the low half registered, to keep the carry chains within one clock.
  always_ff @(posedge clk) begin
    for (int index = 0; index < NORMS; index++) begin
      norm_low_q[index] <= {1'b0, norm_minuend[index][HALF_W-1:0]}
          - {1'b0, norm_subtrahend[index][HALF_W-1:0]};
      norm_high_q[index] <= norm_minuend[index][NORM_W-1:HALF_W]
          - norm_subtrahend[index][NORM_W-1:HALF_W];
    end
  end

  always_comb begin
    for (int index = 0; index < NORMS; index++) begin
      norm_joined[index] = {
        norm_high_q[index] - UPPER_W'(norm_low_q[index][HALF_W]), norm_low_q[index][HALF_W-1:0]
      };
    end
  end

  // The e_k path uses the shift n - KF, fed to the normalizer as n + WIDTH.
  always_ff @(posedge clk) begin
    if (at_figures) begin
      norm_value[NORM_G] <= NORM_W'(p_value);
      norm_value[NORM_A] <= NORM_W'(a_lag);
      norm_value[NORM_S] <= NORM_W'(a_pair);
      norm_value[NORM_K] <= NORM_W'(x_sum >>> LB);
      k_amount_q         <= AMOUNT_W'(p_top_q);
      k_zero_q           <= !p_positive_q;
    end else begin
      norm_value[NORM_G] <= norm_joined[NORM_G];
      norm_value[NORM_A] <= norm_joined[NORM_A];
      norm_value[NORM_S] <= norm_joined[NORM_S];
      norm_value[NORM_K] <= norm_joined[NORM_K];
      k_amount_q         <= AMOUNT_W'(block_log2) + AMOUNT_W'(WIDTH);
      k_zero_q           <= 1'b0;
    end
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

  // pass 1 normalized figures
  logic signed [EW-1:0] norm_p_q;
  logic signed [EW-1:0] norm_lag_q;
  logic signed [EW-1:0] norm_pair_q;
  logic signed [EW-1:0] norm_x_q;

  always_ff @(posedge clk) begin
    if (at_normed) begin
      norm_p_q    <= norm_result[NORM_G];
      norm_lag_q  <= norm_result[NORM_A];
      norm_pair_q <= norm_result[NORM_S];
      norm_x_q    <= norm_result[NORM_K];
    end
  end

  // ==========================================================================
  // Multipliers
  // ==========================================================================

  // P side: nP*nX, then nP*nP, then nP*a per lane
  // lag side: nL*nR, then nL*e_g per lane
  // skew side: nP*s per lane
  // neighbor side: nR*h per lane
  logic signed [       EW-1:0] a_q;
  logic signed [       EW-1:0] s_q;
  logic signed [       EW-1:0] e_g_q;
  logic signed [       EW-1:0] p_operand;
  logic signed [       EW-1:0] lag_operand;
  logic                        p_in_valid;
  logic                        lag_in_valid;
  logic                        p_out_valid;
  logic                        lag_out_valid;
  logic                        skew_out_valid;
  logic                        neighbor_out_valid;
  logic signed [PRODUCT_W-1:0] p_product;
  logic signed [PRODUCT_W-1:0] lag_product;
  logic signed [PRODUCT_W-1:0] skew_product;
  logic signed [PRODUCT_W-1:0] neighbor_product;

  // a, s and e_g wait a step for h
  always_ff @(posedge clk) begin
    a_q   <= norm_result[NORM_A];
    s_q   <= norm_result[NORM_S];
    e_g_q <= norm_result[NORM_G];
  end

  assign p_operand    = at_mult ? norm_x_q : at_square ? norm_p_q : a_q;
  assign lag_operand  = at_mult ? norm_pair_q : e_g_q;
  assign p_in_valid   = at_mult || at_square || pass2_mult;
  assign lag_in_valid = at_mult || pass2_mult;

  chg_error_mult #(
    .CFG(CFG)
  ) u_p_mult (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (p_in_valid),
    .a        (norm_p_q),
    .b        (p_operand),
    .out_valid(p_out_valid),
    .product  (p_product)
  );

  chg_error_mult #(
    .CFG(CFG)
  ) u_lag_mult (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (lag_in_valid),
    .a        (norm_lag_q),
    .b        (lag_operand),
    .out_valid(lag_out_valid),
    .product  (lag_product)
  );

  chg_error_mult #(
    .CFG(CFG)
  ) u_skew_mult (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (pass2_mult),
    .a        (norm_p_q),
    .b        (s_q),
    .out_valid(skew_out_valid),
    .product  (skew_product)
  );

  chg_error_mult #(
    .CFG(CFG)
  ) u_neighbor_mult (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (pass2_mult),
    .a        (norm_pair_q),
    .b        (norm_result[NORM_H]),
    .out_valid(neighbor_out_valid),
    .product  (neighbor_product)
  );

  // ==========================================================================
  // Qualifier
  // ==========================================================================

  chg_error_qual #(
    .CFG      (CFG),
    .verdict_t(verdict_t),
    .value_t  (front_value_t),
    .sum_t    (sum_t),
    .raw_t    (raw_t)
  ) u_qual (
    .clk          (clk),
    .rst_n        (rst_n),
    .low_power    (qual.low_power),
    .degen_shift  (qual.degen_shift),
    .coh_shift    (qual.coh_shift),
    .mean_shift   (qual.mean_shift),
    .bfreeze_shift(qual.bfreeze_shift),
    .clip_limit   (qual.clip_limit),
    .block_log2   (block_log2),
    .enabled      (snap.info.enabled),
    .aborted      (snap.aborted),
    .clip_count   (snap.clip_count),
    .at_spread    (at_spread),
    .at_sums      (at_sums),
    .at_level     (at_level),
    .at_coherent  (at_coherent),
    .at_product   (at_product),
    .at_d         (at_d),
    .at_join      (at_join),
    .at_floor     (at_floor),
    .at_verdict   (at_verdict),
    .p_value      (p_value),
    .sum_power    (sum_power),
    .sum_lag      (sum_lag),
    .sum_pw       (sum_pw),
    .sum_lg       (sum_lg),
    .alt_found    (alt_found),
    .alt_top      (alt_top),
    .raw_max      (raw_max),
    .raw_min      (raw_min),
    .p_product    (p_product),
    .lag_product  (lag_product),
    .p_positive   (p_positive_q),
    .p_top        (p_top_q),
    .verdict      (verdict)
  );

  // ==========================================================================
  // Pass 2 errors
  // ==========================================================================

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

  // e_s = nP*s - (nR*h >>> 1) and e_b = nP*a - nL*e_g, truncated by EF
  localparam int ERRORS = 2;
  localparam int ERROR_S = 0;
  localparam int ERROR_B = 1;

  logic signed [PRODUCT_W-1:0] error_minuend   [ERRORS];
  logic signed [PRODUCT_W-1:0] error_subtrahend[ERRORS];
  logic        [         EF:0] error_low_q     [ERRORS];
  logic signed [  TRUNC_W-1:0] error_high_q    [ERRORS];
  logic signed [  TRUNC_W-1:0] floor_q         [ERRORS];
  logic                        sticky_q        [ERRORS];
  logic                        round_up        [ERRORS];
  logic signed [       EW-1:0] error_value     [ERRORS];

  assign error_minuend[ERROR_S]    = skew_product;
  assign error_subtrahend[ERROR_S] = neighbor_product >>> 1;
  assign error_minuend[ERROR_B]    = p_product;
  assign error_subtrahend[ERROR_B] = lag_product;

  // The difference is split at EF, where it is also truncated. The high part
  // less the borrow of the low part is the floor of the quotient, and a
  // negative quotient with nonzero low bits is rounded up toward zero.
  always_ff @(posedge clk) begin
    for (int index = 0; index < ERRORS; index++) begin
      error_low_q[index] <= {1'b0, error_minuend[index][EF-1:0]}
          - {1'b0, error_subtrahend[index][EF-1:0]};
      error_high_q[index] <= TRUNC_W'(error_minuend[index] >>> EF)
          - TRUNC_W'(error_subtrahend[index] >>> EF);
      floor_q[index] <= error_high_q[index] - TRUNC_W'(error_low_q[index][EF]);
      sticky_q[index] <= |error_low_q[index][EF-1:0];
    end
  end

  // Saturation is decided on the floor, so it runs beside the rounding. A
  // floor of -E_LIMIT - 1 rounds up at most to -E_LIMIT, the saturated value.
  always_comb begin
    for (int index = 0; index < ERRORS; index++) begin
      round_up[index] = floor_q[index][TRUNC_W-1] && sticky_q[index];
      if (floor_q[index] > E_LIMIT) begin
        error_value[index] = EW'(E_LIMIT);
      end else if (floor_q[index] < -E_LIMIT) begin
        error_value[index] = EW'(-E_LIMIT);
      end else begin
        error_value[index] = EW'(floor_q[index]) + EW'(round_up[index]);
      end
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
        err_q.e_s  <= error_value[ERROR_S];
        err_q.e_b  <= error_value[ERROR_B];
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
      LAST_STEP - 8
  ))
  else $error("chg_error: error too late for the adaptation engine");

  a_all_errors :
  assert property (@(posedge clk) disable iff (check_off) decide |-> verdict_seen
      && err_count == (LB + 1)'(LANES))
  else $error("chg_error: sequence ended without a verdict and LANES errors");

  a_shared_slots :
  assert property (@(posedge clk) disable iff (check_off)
      !(at_figures && pass2_f6) && !((at_mult || at_square) && pass2_mult))
  else $error("chg_error: pass 1 and pass 2 meet on a shared normalizer or multiplier");

  localparam int F8 = F7 + 1;
  localparam int PRODUCT_STAGE = MULT_IN + 2;

  logic pass2_f8;
  logic pass2_norm;
  logic pass2_product;

  assign pass2_f8      = stage_tag[F8].valid && stage_tag[F8].pass2;
  assign pass2_norm    = stage_tag[NORM_OUT].valid && stage_tag[NORM_OUT].pass2;
  assign pass2_product = stage_tag[PRODUCT_STAGE].valid && stage_tag[PRODUCT_STAGE].pass2;

  for (genvar index = 0; index < NORM_H; index++) begin : g_norm_check
    a_norm_valid :
    assert property (@(posedge clk) disable iff (check_off) norm_out_valid[index]
        == (at_normed || pass2_norm))
    else $error("chg_error: normalizer out of step with the schedule");

    norm_value_t difference;
    norm_value_t difference_q;
    norm_value_t difference_qq;

    assign difference = norm_minuend[index] - norm_subtrahend[index];

    // The second simulator mishandles $past inside a generate loop, so the
    // check keeps its own two-stage copy.
    always_ff @(posedge clk) begin
      difference_q  <= difference;
      difference_qq <= difference_q;
    end

    a_norm_input :
    assert property (@(posedge clk) disable iff (check_off) pass2_f7 |-> norm_value[index] == difference_qq)
    else $error("chg_error: split difference of a normalizer input is wrong");
  end

  a_neighbor_valid :
  assert property (@(posedge clk) disable iff (check_off) norm_out_valid[NORM_H] == pass2_mult)
  else $error("chg_error: h normalizer out of step with the schedule");

  norm_value_t neighbor_difference;

  assign neighbor_difference = norm_minuend[NORM_H] - norm_subtrahend[NORM_H];

  a_neighbor_input :
  assert property (@(posedge clk) disable iff (check_off) pass2_f8 |-> norm_value[NORM_H] == $past(
      neighbor_difference, 2
  ))
  else $error("chg_error: split difference of the h input is wrong");

  // lanes behind the neighbor powers
  logic [LB-1:0] back1_lane;
  logic [LB-1:0] back2_lane;
  logic          first_seen;
  logic          ahead_lane_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      back1_lane <= '0;
      back2_lane <= '0;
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
      end
    end
  end

  assign ahead_lane_ok = (stage_tag[F6].lane == LB'(LANES - 1)) ? first_seen
      : stage_tag[F5].valid && stage_tag[F5].pass2 && stage_tag[F5].lane == stage_tag[F6].lane + 1'b1;

  a_neighbor_lanes :
  assert property (@(posedge clk) disable iff (check_off) pass2_f6 |-> ahead_lane_ok
      && back2_lane == stage_tag[F6].lane - 1'b1)
  else $error("chg_error: h formed from the wrong lanes");

  if (LANES == 2) begin : g_two_lanes
    a_neighbor_zero :
    assert property (@(posedge clk) disable iff (check_off) pass2_mult |-> norm_result[NORM_H]
        == '0)
    else $error("chg_error: h nonzero with two lanes");
  end

  a_mult_valid :
  assert property (@(posedge clk) disable iff (check_off) p_out_valid == (at_product
      || at_d || pass2_product) && lag_out_valid == (at_product
      || pass2_product) && skew_out_valid == pass2_product
      && neighbor_out_valid == pass2_product)
  else $error("chg_error: multiplier out of step with the schedule");

  // sat(trunc(value, EF)) written out
  function automatic logic signed [EW-1:0] toward_zero(logic signed [DIFF_W:0] value);
    logic signed [DIFF_W:0] magnitude;
    logic signed [DIFF_W:0] quotient;
    magnitude = (value < 0) ? -value : value;
    quotient  = magnitude >>> EF;
    quotient  = (value < 0) ? -quotient : quotient;
    if (quotient > (DIFF_W + 1)'(E_LIMIT)) begin
      return EW'(E_LIMIT);
    end else if (quotient < -(DIFF_W + 1)'(E_LIMIT)) begin
      return EW'(-E_LIMIT);
    end
    return EW'(quotient);
  endfunction

  for (genvar index = 0; index < ERRORS; index++) begin : g_error_check
    logic signed [DIFF_W:0] difference;
    logic signed [DIFF_W:0] difference_q;
    logic signed [DIFF_W:0] difference_qq;

    assign difference = (DIFF_W + 1)'(error_minuend[index])
        - (DIFF_W + 1)'(error_subtrahend[index]);

    // registered copy in place of $past, as for the normalizer inputs
    always_ff @(posedge clk) begin
      difference_q  <= difference;
      difference_qq <= difference_q;
    end

    a_error_value :
    assert property (@(posedge clk) disable iff (check_off) pass2_err |-> error_value[index]
        == toward_zero(difference_qq))
    else $error("chg_error: split truncation of an error is wrong");
  end

`endif

endmodule
