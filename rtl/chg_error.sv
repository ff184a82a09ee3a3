// ============================================================================
// chg_error.sv : error former and block qualifier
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
  output logic               busy,        // seq_busy: cycles T+5 to T+4+SEQ_LEN
  output logic               decide       // pulse in cycle T+4+SEQ_LEN, the guard's decision cycle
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
  localparam int KF = chg_pkg::k_frac(CFG);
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
  localparam int MEAN_SUM_W = MEAN_W + LB;
  localparam int POWER_SUM_W = POWER_W + LB;
  localparam int LAG_SUM_W = PAIR_W + LB;
  localparam int SUM_W = FRONT_W + LB;
  localparam int X_W = max_of(CROSS_W + 1, C2_W + LB + 1) + 1;
  localparam int DEGEN_W = SUM_W + 2;
  localparam int LEVEL_W = 10;

  // normalized values and products
  localparam int NORM_W = max_of(max_of(FRONT_W + 1, X_W), MEAN_W + 1);
  localparam int AMOUNT_W = $clog2(NORM_W + EF + 1);
  localparam int PRODUCT_W = 2 * EW;
  localparam int D_W = PRODUCT_W + LB + 2;
  localparam int DIFF_W = PRODUCT_W + 1;
  localparam int TRUNC_W = DIFF_W - EF;

  localparam logic signed [TRUNC_W-1:0] E_LIMIT = TRUNC_W'((64'sd1 <<< (EW - 1)) - 1);
  localparam logic signed [DIFF_W-1:0] TRUNC_BIAS = DIFF_W'((64'sd1 <<< EF) - 1);

  typedef logic signed [NORM_W-1:0] norm_value_t;
  typedef logic [AMOUNT_W-1:0] norm_amount_t;

  // ==========================================================================
  // Schedule (sequence steps, step 0 is cycle T+5)
  // ==========================================================================

  // Pass 1 issues lanes at steps 0 to LANES-1 and pass 2 at PASS2_STEP on.
  // The pass 2 gap keeps both multipliers free for the pass 1 products.
  localparam int GAP = 5;
  localparam int PASS2_STEP = LANES + GAP;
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
  localparam int F4 = 4;
  localparam int F5 = 5;
  localparam int NORM_OUT = 9;
  localparam int ERR_STAGE = 14;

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
  logic [LB-1:0] next_lane;

  assign issue_pass2 = busy_q && step_q >= STEP_W'(PASS2_STEP)
      && step_q < STEP_W'(PASS2_STEP + LANES);
  assign issue_valid = issue_pass2 || (busy_q && step_q < STEP_W'(LANES));
  assign issue_lane = issue_pass2 ? LB'(step_q - STEP_W'(PASS2_STEP)) : LB'(step_q);
  assign next_lane = issue_lane + 1'b1;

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
  logic pass1_f4;
  logic pass1_f5;
  logic pass2_f5;
  logic pass2_norm;
  logic pass2_err;

  assign pass1_f1   = stage_tag[F1].valid && !stage_tag[F1].pass2;
  assign pass1_f2   = stage_tag[F2].valid && !stage_tag[F2].pass2;
  assign pass1_f4   = stage_tag[F4].valid && !stage_tag[F4].pass2;
  assign pass1_f5   = stage_tag[F5].valid && !stage_tag[F5].pass2;
  assign pass2_f5   = stage_tag[F5].valid && stage_tag[F5].pass2;
  assign pass2_norm = stage_tag[NORM_OUT].valid && stage_tag[NORM_OUT].pass2;
  assign pass2_err  = stage_tag[ERR_STAGE-1].valid && stage_tag[ERR_STAGE-1].pass2;

  // ==========================================================================
  // Front end
  // ==========================================================================

  logic [LOG2_W-1:0] block_log2;
  logic [LOG2_W-1:0] mu_shift;
  logic [LOG2_W-1:0] c2_shift;

  assign block_log2 = snap.info.block_log2;
  assign mu_shift   = block_log2 - LOG2_W'(MF);
  assign c2_shift   = block_log2 - LOG2_W'(2 * MF);

  // F1 lane read
  logic signed [ MEAN_W-1:0] f1_mean;
  logic signed [ MEAN_W-1:0] f1_mean_next;
  logic        [POWER_W-1:0] f1_power;
  logic signed [ PAIR_W-1:0] f1_lag;
  logic signed [ PAIR_W-1:0] f1_pair;
  logic signed [ MEAN_W-1:0] f1_alt;
  logic signed [ COEF_W-1:0] f1_k;

  always_ff @(posedge clk) begin
    f1_mean      <= snap.mean[issue_lane];
    f1_mean_next <= snap.mean[next_lane];
    f1_power     <= snap.power[issue_lane];
    f1_lag       <= snap.lag[issue_lane];
    f1_pair      <= snap.pair[issue_lane];
    f1_alt       <= snap.alt[issue_lane];
    f1_k         <= active[issue_lane].k;
  end

  // F2 mean, raw mean and alt magnitude
  logic signed [K_TERM_W-1:0] k_term;

  assign k_term = (K_TERM_W'(f1_k) <<< block_log2) >>> KF;

  logic signed [   MU_W-1:0] f2_mu;
  logic signed [   MU_W-1:0] f2_mu_next;
  logic        [ MEAN_W-1:0] f2_alt_magnitude;
  logic signed [  RAW_W-1:0] f2_raw;
  logic signed [ MEAN_W-1:0] f2_mean;
  logic        [POWER_W-1:0] f2_power;
  logic signed [ PAIR_W-1:0] f2_lag;
  logic signed [ PAIR_W-1:0] f2_pair;

  always_ff @(posedge clk) begin
    f2_mu            <= MU_W'(f1_mean >>> mu_shift);
    f2_mu_next       <= MU_W'(f1_mean_next >>> mu_shift);
    f2_alt_magnitude <= f1_alt[MEAN_W-1] ? MEAN_W'(-f1_alt) : MEAN_W'(f1_alt);
    f2_raw           <= RAW_W'(f1_mean) + RAW_W'(k_term);
    f2_mean          <= f1_mean;
    f2_power         <= f1_power;
    f2_lag           <= f1_lag;
    f2_pair          <= f1_pair;
  end

  // F3 products
  logic signed [SQUARE_W-1:0] f3_square;
  logic signed [SQUARE_W-1:0] f3_cross;
  logic signed [  MEAN_W-1:0] f3_mean;
  logic        [ POWER_W-1:0] f3_power;
  logic signed [  PAIR_W-1:0] f3_lag;
  logic signed [  PAIR_W-1:0] f3_pair;

  always_ff @(posedge clk) begin
    f3_square <= f2_mu * f2_mu;
    f3_cross  <= f2_mu * f2_mu_next;
    f3_mean   <= f2_mean;
    f3_power  <= f2_power;
    f3_lag    <= f2_lag;
    f3_pair   <= f2_pair;
  end

  // F4 c2 and cp
  logic signed [   C2_W-1:0] f4_c2;
  logic signed [   C2_W-1:0] f4_cp;
  logic signed [ MEAN_W-1:0] f4_mean;
  logic        [POWER_W-1:0] f4_power;
  logic signed [ PAIR_W-1:0] f4_lag;
  logic signed [ PAIR_W-1:0] f4_pair;

  always_ff @(posedge clk) begin
    f4_c2    <= C2_W'(f3_square) <<< c2_shift;
    f4_cp    <= C2_W'(f3_cross) <<< c2_shift;
    f4_mean  <= f3_mean;
    f4_power <= f3_power;
    f4_lag   <= f3_lag;
    f4_pair  <= f3_pair;
  end

  // F5 mean-removed sums
  logic signed [FRONT_W-1:0] f5_pw;
  logic signed [FRONT_W-1:0] f5_lg;
  logic signed [FRONT_W-1:0] f5_pr;
  logic signed [ MEAN_W-1:0] f5_mean;

  always_ff @(posedge clk) begin
    f5_pw   <= $signed(FRONT_W'(f4_power)) - FRONT_W'(f4_c2);
    f5_lg   <= FRONT_W'(f4_lag) - FRONT_W'(f4_c2);
    f5_pr   <= FRONT_W'(f4_pair) - FRONT_W'(f4_cp);
    f5_mean <= f4_mean;
  end

  // ==========================================================================
  // Pass 1 sums
  // ==========================================================================

  logic signed [ MEAN_SUM_W-1:0] sum_mean;
  logic        [POWER_SUM_W-1:0] sum_power;
  logic signed [  LAG_SUM_W-1:0] sum_lag;
  logic signed [      SUM_W-1:0] sum_pw;
  logic signed [      SUM_W-1:0] sum_lg;
  logic signed [      SUM_W-1:0] sum_pr;
  logic signed [        X_W-1:0] x_sum;
  logic signed [    FRONT_W-1:0] pr_prev;

  // raw sums at F1
  always_ff @(posedge clk) begin
    if (start) begin
      sum_mean  <= '0;
      sum_power <= '0;
      sum_lag   <= '0;
    end else if (pass1_f1) begin
      sum_mean  <= sum_mean + MEAN_SUM_W'(f1_mean);
      sum_power <= sum_power + POWER_SUM_W'(f1_power);
      sum_lag   <= sum_lag + LAG_SUM_W'(f1_lag);
    end
  end

  // X at F4, cp of lanes 0 to LANES-2
  always_ff @(posedge clk) begin
    if (start) begin
      x_sum <= X_W'($signed(snap.cross_minus)) + X_W'($signed(snap.cross_plus));
    end else if (pass1_f4 && stage_tag[F4].lane != LB'(LANES - 1)) begin
      x_sum <= x_sum - (X_W'(f4_cp) <<< 1);
    end
  end

  // mean-removed sums at F5
  always_ff @(posedge clk) begin
    if (start) begin
      sum_pw <= '0;
      sum_lg <= '0;
      sum_pr <= '0;
    end else if (pass1_f5) begin
      sum_pw <= sum_pw + SUM_W'(f5_pw);
      sum_lg <= sum_lg + SUM_W'(f5_lg);
      sum_pr <= sum_pr + SUM_W'(f5_pr);
    end
  end

  // Pass 1 leaves pr of lane LANES-1 here, the predecessor of lane 0.
  always_ff @(posedge clk) begin
    if (stage_tag[F5].valid) begin
      pr_prev <= f5_pr;
    end
  end

  // block figures
  logic signed [FRONT_W-1:0] p_value;
  logic signed [FRONT_W-1:0] a_lag;
  logic signed [FRONT_W-1:0] a_pair;
  logic signed [ MEAN_W-1:0] a_mean;
  logic        [POWER_W-1:0] p_raw;

  assign p_value = FRONT_W'(sum_pw >>> LB);
  assign a_lag   = FRONT_W'(sum_lg >>> LB);
  assign a_pair  = FRONT_W'(sum_pr >>> LB);
  assign a_mean  = MEAN_W'(sum_mean >>> LB);
  assign p_raw   = POWER_W'(sum_power >> LB);

  // ==========================================================================
  // Coherent trackers (pass 1, F2)
  // ==========================================================================

  localparam int ALT_POS_W = $clog2(MEAN_W);

  logic                        alt_nonzero;
  logic        [ALT_POS_W-1:0] alt_position;
  logic                        alt_found;
  logic        [ALT_POS_W-1:0] alt_top;
  logic signed [    RAW_W-1:0] raw_max;
  logic signed [    RAW_W-1:0] raw_min;

  chg_lead_one #(
    .WIDTH(MEAN_W)
  ) u_alt_lead (
    .value   (f2_alt_magnitude),
    .found   (alt_nonzero),
    .position(alt_position)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alt_found <= 1'b0;
      alt_top   <= '0;
    end else if (start) begin
      alt_found <= 1'b0;
      alt_top   <= '0;
    end else if (pass1_f2 && alt_nonzero && (!alt_found || alt_position > alt_top)) begin
      alt_found <= 1'b1;
      alt_top   <= alt_position;
    end
  end

  always_ff @(posedge clk) begin
    if (pass1_f2) begin
      if (stage_tag[F2].lane == '0 || f2_raw > raw_max) begin
        raw_max <= f2_raw;
      end
      if (stage_tag[F2].lane == '0 || f2_raw < raw_min) begin
        raw_min <= f2_raw;
      end
    end
  end

  // ==========================================================================
  // Qualifier
  // ==========================================================================

  localparam int P_POS_W = $clog2(FRONT_W);
  localparam int RAW_POWER_POS_W = $clog2(POWER_W);
  localparam int SPREAD_POS_W = $clog2(RAW_W);

  // leading ones
  logic                       p_found;
  logic [        P_POS_W-1:0] p_position;
  logic                       raw_power_found;
  logic [RAW_POWER_POS_W-1:0] raw_power_position;
  logic                       spread_found;
  logic [   SPREAD_POS_W-1:0] spread_position;
  logic [          RAW_W-1:0] spread_q;

  chg_lead_one #(
    .WIDTH(FRONT_W)
  ) u_power_lead (
    .value   (p_value),
    .found   (p_found),
    .position(p_position)
  );

  chg_lead_one #(
    .WIDTH(POWER_W)
  ) u_raw_power_lead (
    .value   (p_raw),
    .found   (raw_power_found),
    .position(raw_power_position)
  );

  chg_lead_one #(
    .WIDTH(RAW_W)
  ) u_spread_lead (
    .value   (spread_q),
    .found   (spread_found),
    .position(spread_position)
  );

  // degenerate totals
  logic signed [DEGEN_W-1:0] power_total;
  logic signed [DEGEN_W-1:0] lag_total;
  logic signed [DEGEN_W-1:0] pw_total;
  logic signed [DEGEN_W-1:0] lg_total;

  assign power_total = $signed(DEGEN_W'(sum_power));
  assign lag_total   = DEGEN_W'(sum_lag);
  assign pw_total    = DEGEN_W'(sum_pw);
  assign lg_total    = DEGEN_W'(sum_lg);

  // figures at the end of the lane sums
  logic                              p_positive_q;
  logic        [        P_POS_W-1:0] p_top_q;
  logic                              raw_power_nonzero_q;
  logic        [RAW_POWER_POS_W-1:0] raw_power_top_q;
  logic signed [        DEGEN_W-1:0] lag_magnitude_q;
  logic signed [        DEGEN_W-1:0] lg_magnitude_q;
  logic signed [        DEGEN_W-1:0] power_floor_q;
  logic signed [        DEGEN_W-1:0] pw_floor_q;

  always_ff @(posedge clk) begin
    if (at_sums) begin
      p_positive_q        <= p_found && !p_value[FRONT_W-1];
      p_top_q             <= p_position;
      raw_power_nonzero_q <= raw_power_found;
      raw_power_top_q     <= raw_power_position;
      spread_q            <= RAW_W'(raw_max - raw_min);
      lag_magnitude_q     <= lag_total[DEGEN_W-1] ? -lag_total : lag_total;
      lg_magnitude_q      <= lg_total[DEGEN_W-1] ? -lg_total : lg_total;
      power_floor_q       <= power_total >>> qual.degen_shift;
      pw_floor_q          <= pw_total >>> qual.degen_shift;
    end
  end

  // low power and degenerate
  logic signed [     LEVEL_W-1:0] power_level;
  logic signed [     DEGEN_W-1:0] raw_margin;
  logic signed [     DEGEN_W-1:0] removed_margin;
  logic                           low_power_q;
  logic                           degenerate_q;
  logic                           spread_nonzero_q;
  logic        [SPREAD_POS_W-1:0] spread_top_q;

  assign power_level    = LEVEL_W'(p_top_q) - LEVEL_W'(block_log2);
  assign raw_margin     = power_total - lag_magnitude_q - power_floor_q;
  assign removed_margin = pw_total - lg_magnitude_q - pw_floor_q;

  always_ff @(posedge clk) begin
    if (at_level) begin
      low_power_q      <= !p_positive_q || power_level < LEVEL_W'(qual.low_power);
      degenerate_q     <= raw_margin[DEGEN_W-1] || removed_margin[DEGEN_W-1];
      spread_nonzero_q <= spread_found;
      spread_top_q     <= spread_position;
    end
  end

  // coherent
  logic signed [LEVEL_W-1:0] coherent_base;
  logic signed [LEVEL_W-1:0] alt_floor;
  logic signed [LEVEL_W-1:0] spread_floor;
  logic signed [LEVEL_W-1:0] alt_level;
  logic signed [LEVEL_W-1:0] spread_level;
  logic                      coherent_q;

  assign coherent_base = LEVEL_W'(block_log2) + LEVEL_W'(raw_power_top_q);
  assign alt_floor     = coherent_base - LEVEL_W'(qual.coh_shift);
  assign spread_floor  = coherent_base - LEVEL_W'(qual.mean_shift);
  assign alt_level     = LEVEL_W'({alt_top, 1'b0});
  assign spread_level  = LEVEL_W'({spread_top_q, 1'b0});

  always_ff @(posedge clk) begin
    if (at_coherent) begin
      coherent_q <= raw_power_nonzero_q
          && ((alt_found && alt_level >= alt_floor)
          || (spread_nonzero_q && spread_level >= spread_floor));
    end
  end

  logic [chg_pkg::NUM_REASONS-1:0] reasons;

  always_comb begin
    reasons                             = '0;
    reasons[chg_pkg::REASON_DISABLED]   = !snap.info.enabled;
    reasons[chg_pkg::REASON_ABORTED]    = snap.aborted;
    reasons[chg_pkg::REASON_LOW_POWER]  = low_power_q;
    reasons[chg_pkg::REASON_CLIPPING]   = snap.clip_count > qual.clip_limit;
    reasons[chg_pkg::REASON_DEGENERATE] = degenerate_q;
    reasons[chg_pkg::REASON_COHERENT]   = coherent_q;
  end

  // ==========================================================================
  // Normalizers
  // ==========================================================================

  // 0: P, then pw - P (e_g)
  // 1: A_lag, then lg - A_lag (a)
  // 2: A_pair, then pr - pr[m-1] (e_s)
  // 3: X, then mean - A_mean (e_k)
  localparam int NORMS = 4;
  localparam int NORM_G = 0;
  localparam int NORM_A = 1;
  localparam int NORM_S = 2;
  localparam int NORM_K = 3;

  norm_value_t                 norm_value    [NORMS];
  norm_amount_t                norm_amount   [NORMS];
  logic                        norm_zero     [NORMS];
  logic                        norm_in_valid;
  logic                        norm_out_valid[NORMS];
  logic signed  [      EW-1:0] norm_result   [NORMS];
  logic         [AMOUNT_W-1:0] k_amount_q;
  logic                        k_zero_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_in_valid <= 1'b0;
    end else begin
      norm_in_valid <= at_figures || pass2_f5;
    end
  end

  // The e_k path uses the shift n - KF, fed to the normalizer as n + WIDTH.
  always_ff @(posedge clk) begin
    if (at_figures) begin
      norm_value[NORM_G] <= NORM_W'(p_value);
      norm_value[NORM_A] <= NORM_W'(a_lag);
      norm_value[NORM_S] <= NORM_W'(a_pair);
      norm_value[NORM_K] <= NORM_W'(x_sum);
      k_amount_q         <= AMOUNT_W'(p_top_q);
      k_zero_q           <= !p_positive_q;
    end else begin
      norm_value[NORM_G] <= NORM_W'(f5_pw) - NORM_W'(p_value);
      norm_value[NORM_A] <= NORM_W'(f5_lg) - NORM_W'(a_lag);
      norm_value[NORM_S] <= NORM_W'(f5_pr) - NORM_W'(pr_prev);
      norm_value[NORM_K] <= NORM_W'(f5_mean) - NORM_W'(a_mean);
      k_amount_q         <= AMOUNT_W'(block_log2) + AMOUNT_W'(WIDTH);
      k_zero_q           <= 1'b0;
    end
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
      .in_valid (norm_in_valid),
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
  logic signed [       EW-1:0] p_operand;
  logic signed [       EW-1:0] lag_operand;
  logic                        p_in_valid;
  logic                        lag_in_valid;
  logic                        p_out_valid;
  logic                        lag_out_valid;
  logic signed [PRODUCT_W-1:0] p_product;
  logic signed [PRODUCT_W-1:0] lag_product;

  assign p_operand    = at_mult ? norm_x_q : at_square ? norm_p_q : norm_result[NORM_A];
  assign lag_operand  = at_mult ? norm_pair_q : norm_result[NORM_G];
  assign p_in_valid   = at_mult || at_square || pass2_norm;
  assign lag_in_valid = at_mult || pass2_norm;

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

  // ==========================================================================
  // Pass 1 D and B freeze
  // ==========================================================================

  localparam int D_LOW_W = D_W / 2;
  localparam int D_HIGH_W = D_W - D_LOW_W;

  logic signed [     D_W-1:0] cross_product_q;
  logic signed [     D_W-1:0] pair_term_q;
  logic        [   D_LOW_W:0] d_low_q;
  logic        [D_HIGH_W-1:0] d_high_q;
  logic signed [     D_W-1:0] d_q;
  logic signed [     D_W-1:0] square_term_q;
  logic        [     D_W-1:0] d_magnitude_q;
  logic                       d_negative_q;
  logic        [     D_W-1:0] freeze_floor_q;

  // 2*(LANES-1)*x and (LANES-1)*x as shifts and a subtract
  always_ff @(posedge clk) begin
    if (at_product) begin
      cross_product_q <= D_W'(p_product);
      pair_term_q     <= (D_W'(lag_product) <<< (LB + 1)) - (D_W'(lag_product) <<< 1);
    end
    // The wide difference is split over two steps, with the borrow of the
    // low half registered, to keep the carry chain within one clock.
    if (at_d) begin
      d_low_q       <= {1'b0, cross_product_q[D_LOW_W-1:0]} - {1'b0, pair_term_q[D_LOW_W-1:0]};
      d_high_q      <= cross_product_q[D_W-1:D_LOW_W] - pair_term_q[D_W-1:D_LOW_W];
      square_term_q <= (D_W'(p_product) <<< LB) - D_W'(p_product);
    end
    if (at_join) begin
      d_q <= {d_high_q - D_HIGH_W'(d_low_q[D_LOW_W]), d_low_q[D_LOW_W-1:0]};
    end
    if (at_floor) begin
      d_magnitude_q  <= d_q[D_W-1] ? D_W'(-d_q) : D_W'(d_q);
      d_negative_q   <= d_q[D_W-1];
      freeze_floor_q <= D_W'(square_term_q >>> qual.bfreeze_shift);
    end
  end

  // ==========================================================================
  // Verdict
  // ==========================================================================

  verdict_t verdict_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_q <= '0;
    end else begin
      verdict_q.valid <= at_verdict;
      if (at_verdict) begin
        verdict_q.qualified  <= ~|reasons;
        verdict_q.reasons    <= reasons;
        verdict_q.b_freeze   <= d_magnitude_q < freeze_floor_q;
        verdict_q.d_negative <= d_negative_q;
      end
    end
  end

  assign verdict = verdict_q;

  // ==========================================================================
  // Pass 2 errors
  // ==========================================================================

  // e_k, e_g and e_s wait for e_b
  logic signed [     EW-1:0] e_k_delay   [NORM_OUT+1:ERR_STAGE-1];
  logic signed [     EW-1:0] e_g_delay   [NORM_OUT+1:ERR_STAGE-1];
  logic signed [     EW-1:0] e_s_delay   [NORM_OUT+1:ERR_STAGE-1];
  logic signed [ DIFF_W-1:0] diff_q;
  logic signed [ DIFF_W-1:0] diff_biased;
  logic signed [TRUNC_W-1:0] trunc_q;
  logic signed [     EW-1:0] e_b;

  always_ff @(posedge clk) begin
    e_k_delay[NORM_OUT+1] <= norm_result[NORM_K];
    e_g_delay[NORM_OUT+1] <= norm_result[NORM_G];
    e_s_delay[NORM_OUT+1] <= norm_result[NORM_S];
    for (int stage = NORM_OUT + 2; stage < ERR_STAGE; stage++) begin
      e_k_delay[stage] <= e_k_delay[stage-1];
      e_g_delay[stage] <= e_g_delay[stage-1];
      e_s_delay[stage] <= e_s_delay[stage-1];
    end
  end

  // nP*a - nL*e_g, truncated toward zero by EF
  assign diff_biased = diff_q[DIFF_W-1] ? diff_q + TRUNC_BIAS : diff_q;

  always_ff @(posedge clk) begin
    diff_q  <= DIFF_W'(p_product) - DIFF_W'(lag_product);
    trunc_q <= TRUNC_W'(diff_biased >>> EF);
  end

  always_comb begin
    if (trunc_q > E_LIMIT) begin
      e_b = EW'(E_LIMIT);
    end else if (trunc_q < -E_LIMIT) begin
      e_b = EW'(-E_LIMIT);
    end else begin
      e_b = EW'(trunc_q);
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
        err_q.e_s  <= e_s_delay[ERR_STAGE-1];
        err_q.e_b  <= e_b;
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
      if (verdict_q.valid) begin
        verdict_seen <= 1'b1;
      end
      if (err_q.valid) begin
        err_count <= err_count + 1'b1;
      end
    end
  end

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
  assert property (@(posedge clk) disable iff (check_off) verdict_q.valid |-> busy && !verdict_seen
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
      !(at_figures && pass2_f5) && !((at_mult || at_square) && pass2_norm))
  else $error("chg_error: pass 1 and pass 2 meet on a shared normalizer or multiplier");

  for (genvar index = 0; index < NORMS; index++) begin : g_norm_check
    a_norm_valid :
    assert property (@(posedge clk) disable iff (check_off) norm_out_valid[index]
        == (at_normed || pass2_norm))
    else $error("chg_error: normalizer out of step with the schedule");
  end

  localparam int PRODUCT_STAGE = NORM_OUT + 2;

  logic pass2_product;

  assign pass2_product = stage_tag[PRODUCT_STAGE].valid && stage_tag[PRODUCT_STAGE].pass2;

  a_mult_valid :
  assert property (@(posedge clk) disable iff (check_off) p_out_valid == (at_product
      || at_d || pass2_product) && lag_out_valid == (at_product
      || pass2_product))
  else $error("chg_error: multiplier out of step with the schedule");
`endif

endmodule
