// ============================================================================
// chg_error.sv : error former, stage tags and pass 2 errors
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
    input  logic               magnitude,
    output verdict_t           verdict,
    output err_t               err,
    output logic               busy,        // SEQ_LEN cycles after snap_valid
    output logic               decide       // last busy cycle, guard decision
);

  // ==========================================================================
  // Formats
  // ==========================================================================

  function automatic int max_of(int left, int right);
    return (left > right) ? left : right;
  endfunction

  localparam int LANES = CFG.lanes;
  localparam int COEF_W = CFG.coef_w;
  localparam int LB = chg_pkg::lane_bits(CFG);
  localparam int MF = chg_pkg::MEAN_FRAC;
  localparam int EF = chg_pkg::err_frac(CFG);
  localparam int EW = chg_pkg::err_w(CFG);
  localparam int WW = EW + 1;
  localparam int GW = chg_pkg::grad_w(CFG);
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

  `include "chg_error_schedule.svh"

  // ==========================================================================
  // Sequence
  // ==========================================================================

  logic              start;
  logic [STEP_W-1:0] step;
  logic              at_spread;
  logic              at_sums;
  logic              at_figures;
  logic              at_level;
  logic              at_coherent;
  logic              at_normed;
  logic              at_verdict;
  logic              issue_valid;
  logic              issue_pass2;
  logic [    LB-1:0] issue_lane;
  logic [    LB-1:0] ahead_lane;

  chg_error_sequence #(
      .CFG(CFG)
  ) u_sequence (
      .clk        (clk),
      .rst_n      (rst_n),
      .snap_valid (snap_valid),
      .start      (start),
      .busy       (busy),
      .decide     (decide),
      .step       (step),
      .at_spread  (at_spread),
      .at_sums    (at_sums),
      .at_figures (at_figures),
      .at_level   (at_level),
      .at_coherent(at_coherent),
      .at_normed  (at_normed),
      .at_verdict (at_verdict),
      .issue_valid(issue_valid),
      .issue_pass2(issue_pass2),
      .issue_lane (issue_lane),
      .ahead_lane (ahead_lane)
  );

  // ==========================================================================
  // Stage tags
  // ==========================================================================

  typedef struct packed {
    logic          valid;
    logic          pass2;
    logic [LB-1:0] lane;
  } tag_t;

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
  logic pass2_f8;
  logic pass2_norm;
  logic pass2_mult;
  logic pass2_err;

  assign pass1_f1   = stage_tag[F1].valid && !stage_tag[F1].pass2;
  assign pass1_f2   = stage_tag[F2].valid && !stage_tag[F2].pass2;
  assign pass1_f3   = stage_tag[F3].valid && !stage_tag[F3].pass2;
  assign pass1_f4   = stage_tag[F4].valid && !stage_tag[F4].pass2;
  assign pass2_f6   = stage_tag[F6].valid && stage_tag[F6].pass2;
  assign pass2_f7   = stage_tag[F7].valid && stage_tag[F7].pass2;
  assign pass2_f8   = stage_tag[F8].valid && stage_tag[F8].pass2;
  assign pass2_norm = stage_tag[NORM_OUT].valid && stage_tag[NORM_OUT].pass2;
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

  // ==========================================================================
  // Block averages and normalizers
  // ==========================================================================

  front_value_t               p_value;
  logic                       p_positive_q;
  logic         [P_POS_W-1:0] p_top_q;
  logic signed  [     EW-1:0] result_g;
  logic signed  [     EW-1:0] result_s;
  logic signed  [     EW-1:0] result_u;
  logic signed  [     EW-1:0] result_v;
  logic signed  [     EW-1:0] result_k;
  logic signed  [     EW-1:0] result_f;
  logic signed  [     EW-1:0] result_h;

  chg_error_normalizers #(
      .CFG          (CFG),
      .value_t      (front_value_t),
      .sum_t        (sum_t),
      .cross_t      (cross_t),
      .norm_value_t (norm_value_t),
      .norm_amount_t(norm_amount_t)
  ) u_normalizers (
      .clk         (clk),
      .rst_n       (rst_n),
      .at_figures  (at_figures),
      .pass2_f6    (pass2_f6),
      .pass2_f7    (pass2_f7),
      .p_top_q     (p_top_q),
      .p_positive_q(p_positive_q),
      .block_log2  (block_log2),
      .sum_mean    (sum_mean),
      .sum_pw      (sum_pw),
      .sum_pr      (sum_pr),
      .sum_fr      (sum_fr),
      .near_total  (near_total),
      .wide_total  (wide_total),
      .f5_pw       (f5_pw),
      .f5_pr       (f5_pr),
      .f5_fr       (f5_fr),
      .f5_mean     (f5_mean),
      .pr_prev     (pr_prev),
      .fr_behind   (fr_behind),
      .pw_ahead    (pw_ahead),
      .pw_back2    (pw_back2),
      .at_normed   (at_normed),
      .pass2_f8    (pass2_f8),
      .pass2_norm  (pass2_norm),
      .pass2_mult  (pass2_mult),
      .p_value     (p_value),
      .result_g    (result_g),
      .result_s    (result_s),
      .result_u    (result_u),
      .result_v    (result_v),
      .result_k    (result_k),
      .result_f    (result_f),
      .result_h    (result_h)
  );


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
      qual_q <= chg_pkg::qual_reset(CFG);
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
  logic signed [                   WW-1:0] w_sf;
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
      .magnitude   (magnitude),
      .load        (at_normed),
      .r0_in       (result_g),
      .r1_in       (result_s),
      .rd_in       (result_v),
      .rn_in       (result_u),
      .rw_in       (result_k),
      .r0          (r0),
      .r1          (r1),
      .w_s1        (w_s1),
      .w_sf        (w_sf),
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
    e_g_q <= result_g;
    s_q   <= result_s;
    f_q   <= result_f;
    u_q   <= result_u;
    v_q   <= result_v;
  end

  chg_error_pass2 #(
      .CFG(CFG)
  ) u_pass2 (
      .clk     (clk),
      .rst_n   (rst_n),
      .r0      (r0),
      .r1      (r1),
      .w_s1    (w_s1),
      .w_sf    (w_sf),
      .b_power (b_power),
      .b_pair  (b_pair),
      .b_far   (b_far),
      .in_valid(pass2_mult),
      .s       (s_q),
      .h       (result_h),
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
    e_k_delay[MULT_IN]   <= result_k;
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
  assert property (@(posedge clk) disable iff (check_off) err_q.valid |-> step <= STEP_W'(
      LAST_STEP - HOLD_MARGIN
  ))
  else $error("chg_error: error too late for the adaptation engine");

  a_all_errors :
  assert property (@(posedge clk) disable iff (check_off) decide |-> verdict_seen
      && err_count == (LB + 1)'(LANES))
  else $error("chg_error: sequence ended without a verdict and LANES errors");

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
    assert property (@(posedge clk) disable iff (check_off) pass2_mult |-> result_h == '0)
    else $error("chg_error: h nonzero with two lanes");
  end
`endif

endmodule
