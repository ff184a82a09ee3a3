// ============================================================================
// chg_error_normalizers.sv : block averages, normalizers and their inputs
// ============================================================================

module chg_error_normalizers #(
    parameter chg_pkg::chg_cfg_t CFG           = chg_pkg::CFG_DEFAULT,
    parameter type               value_t       = logic,
    parameter type               sum_t         = logic,
    parameter type               cross_t       = logic,
    parameter type               norm_value_t  = logic,
    parameter type               norm_amount_t = logic
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    // loads
    input  logic                                     at_figures,
    input  logic                                     pass2_f6,
    input  logic                                     pass2_f7,
    // shift of the block
    input  logic        [$clog2($bits(value_t))-1:0] p_top_q,
    input  logic                                     p_positive_q,
    input  logic        [      chg_pkg::SHIFT_W-1:0] block_log2,
    // pass 1 sums
    input  sum_t                                     sum_mean,
    input  sum_t                                     sum_pw,
    input  sum_t                                     sum_pr,
    input  sum_t                                     sum_fr,
    input  cross_t                                   near_total,
    input  cross_t                                   wide_total,
    // pass 2 lane values
    input  value_t                                   f5_pw,
    input  value_t                                   f5_pr,
    input  value_t                                   f5_fr,
    input  logic signed [  chg_pkg::mean_w(CFG)-1:0] f5_mean,
    input  value_t                                   pr_prev,
    input  value_t                                   fr_behind,
    input  value_t                                   pw_ahead,
    input  value_t                                   pw_back2,
    // stages the checks compare with
    input  logic                                     at_normed,
    input  logic                                     pass2_f8,
    input  logic                                     pass2_norm,
    input  logic                                     pass2_mult,
    // block power, and the normalized pass 1 figures or pass 2 lane values
    output value_t                                   p_value,
    output logic signed [   chg_pkg::err_w(CFG)-1:0] result_g,
    output logic signed [   chg_pkg::err_w(CFG)-1:0] result_s,
    output logic signed [   chg_pkg::err_w(CFG)-1:0] result_u,
    output logic signed [   chg_pkg::err_w(CFG)-1:0] result_v,
    output logic signed [   chg_pkg::err_w(CFG)-1:0] result_k,
    output logic signed [   chg_pkg::err_w(CFG)-1:0] result_f,
    output logic signed [   chg_pkg::err_w(CFG)-1:0] result_h
);

  localparam int WIDTH = CFG.width;
  localparam int LB = chg_pkg::lane_bits(CFG);
  localparam int EW = chg_pkg::err_w(CFG);
  localparam int MEAN_W = chg_pkg::mean_w(CFG);
  localparam int FRONT_W = $bits(value_t);
  localparam int NORM_W = $bits(norm_value_t);
  localparam int AMOUNT_W = $bits(norm_amount_t);

  // ==========================================================================
  // Block averages
  // ==========================================================================

  logic signed [FRONT_W-1:0] a_pair;
  logic signed [FRONT_W-1:0] a_far;
  logic signed [ MEAN_W-1:0] a_mean;
  norm_value_t               a_near;
  norm_value_t               a_wide;

  assign p_value = FRONT_W'(sum_pw >>> LB);
  assign a_pair  = FRONT_W'(sum_pr >>> LB);
  assign a_far   = FRONT_W'(sum_fr >>> LB);
  assign a_mean  = MEAN_W'(sum_mean >>> LB);
  assign a_near  = NORM_W'(near_total >>> LB);
  assign a_wide  = NORM_W'(wide_total >>> LB);

  // ==========================================================================
  // Slots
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

  norm_value_t                 norm_first    [NORMS];
  norm_value_t                 norm_second   [NORMS];
  norm_value_t                 norm_less     [NORMS];
  logic         [  NORM_W-1:0] norm_inverse  [NORMS];
  logic         [  HALF_W+1:0] norm_low_q    [NORMS];
  logic         [ UPPER_W-1:0] norm_high_q   [NORMS];
  norm_value_t                 norm_joined   [NORMS];
  norm_value_t                 norm_value    [NORMS];
  norm_amount_t                norm_amount   [NORMS];
  logic                        norm_zero     [NORMS];
  logic         [   NORMS-1:0] norm_in_valid;
  logic                        norm_out_valid[NORMS];
  logic signed  [      EW-1:0] norm_result   [NORMS];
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

  // ==========================================================================
  // Inputs
  // ==========================================================================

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

  // ==========================================================================
  // Normalizers
  // ==========================================================================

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

  assign result_g = norm_result[NORM_G];
  assign result_s = norm_result[NORM_S];
  assign result_u = norm_result[NORM_U];
  assign result_v = norm_result[NORM_V];
  assign result_k = norm_result[NORM_K];
  assign result_f = norm_result[NORM_F];
  assign result_h = norm_result[NORM_H];

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // The Verilator lint takes a reset named in disable iff as a synchronous use
  // of it, so the checks are disabled through a copy.
  logic check_off;

  assign check_off = !rst_n;

  a_shared_slots :
  assert property (@(posedge clk) disable iff (check_off) !(at_figures && pass2_f6))
  else $error("chg_error: pass 1 and pass 2 meet on a shared normalizer");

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
`endif

endmodule
