// ============================================================================
// chg_guard.sv : guard metric, good and revert decisions
// ============================================================================

module chg_guard #(
    parameter chg_pkg::chg_cfg_t CFG        = chg_pkg::CFG_DEFAULT,
    parameter type               verdict_t  = logic,
    parameter type               err_t      = logic,
    parameter type               decision_t = logic
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  verdict_t                 verdict,
    input  err_t                     err,
    input  logic                     adapt_done,
    input  logic                     decide,        // decision cycle; decision.valid is high in it
    input  logic                     gear,
    input  chg_pkg::gear_cfg_t [1:0] gear_cfg,
    input  logic               [3:0] revert_count,
    input  logic                     commit_done,
    output decision_t                decision,
    output logic                     armed,
    output logic               [3:0] bad_run
);

  localparam int ERR_W = chg_pkg::err_w(CFG);
  localparam int GRAD_W = chg_pkg::grad_w(CFG);
  localparam int LANE_SUM_W = GRAD_W;
  localparam int METRIC_W = chg_pkg::metric_w(CFG);
  localparam int BOUND_W = chg_pkg::BOUND_W;
  localparam int COMPARE_W = ((METRIC_W > BOUND_W) ? METRIC_W : BOUND_W) + 1;
  localparam int RUN_W = 4;

  localparam logic [RUN_W-1:0] RUN_FULL = '1;

  typedef logic signed [GRAD_W-1:0] grad_t;

  // every error is sign-extended to the widest, e_b
  function automatic logic [GRAD_W-1:0] absolute(grad_t value);
    return value[GRAD_W-1] ? GRAD_W'(-value) : GRAD_W'(value);
  endfunction

  // fields that only other units use
  logic unused_fields;

  assign unused_fields = ^{verdict.reasons, verdict.b_alt_hold, verdict.shift_g, verdict.shift_s,
                           verdict.shift_b, err.last, err.lane};

  // ==========================================================================
  // Verdict of the block in sequence
  // ==========================================================================

  logic block_qualified;
  logic block_b_freeze;
  logic block_s_freeze;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_qualified <= 1'b0;
      block_b_freeze  <= 1'b0;
      block_s_freeze  <= 1'b0;
    end else if (verdict.valid) begin
      block_qualified <= verdict.qualified;
      block_b_freeze  <= verdict.b_freeze;
      block_s_freeze  <= verdict.s_freeze;
    end
  end

  // ==========================================================================
  // Metric accumulation
  // ==========================================================================

  logic                  size_valid;
  logic [     ERR_W-1:0] size_k;
  logic [     ERR_W-1:0] size_g;
  logic [     ERR_W-1:0] size_s;
  logic [    GRAD_W-1:0] size_b;

  logic                  sum_valid;
  logic [LANE_SUM_W-1:0] lane_sum;

  logic [  METRIC_W-1:0] metric;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      size_valid <= 1'b0;
      sum_valid  <= 1'b0;
      metric     <= '0;
    end else begin
      size_valid <= err.valid;
      sum_valid  <= size_valid;
      if (verdict.valid) begin
        metric <= '0;
      end else if (sum_valid) begin
        metric <= metric + METRIC_W'(lane_sum);
      end
    end
  end

  // e_s and e_b leave the metric in blocks where their field is frozen. The
  // errors are saturated symmetrically, so one lane's sum fits GW bits.
  always_ff @(posedge clk) begin
    size_k <= ERR_W'(absolute(GRAD_W'(err.e_k)));
    size_g <= ERR_W'(absolute(GRAD_W'(err.e_g)));
    size_s <= block_s_freeze ? '0 : ERR_W'(absolute(GRAD_W'(err.e_s)));
    size_b <= block_b_freeze ? '0 : absolute(err.e_b);
    lane_sum <= (LANE_SUM_W'(size_k) + LANE_SUM_W'(size_g))
        + (LANE_SUM_W'(size_s) + LANE_SUM_W'(size_b));
  end

  // ==========================================================================
  // Bound comparisons
  // ==========================================================================

  // The metric settles well before the decision cycle, so both comparisons
  // are registered to keep them off the decision path.
  logic [BOUND_W-1:0] good_bound;
  logic [BOUND_W-1:0] revert_bound;
  logic               within_good;
  logic               above_revert;

  assign good_bound   = gear_cfg[gear].good_bound;
  assign revert_bound = gear_cfg[gear].revert_bound;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      within_good  <= 1'b0;
      above_revert <= 1'b0;
    end else begin
      within_good  <= COMPARE_W'(metric) <= COMPARE_W'(good_bound);
      above_revert <= COMPARE_W'(metric) > COMPARE_W'(revert_bound);
    end
  end

  // ==========================================================================
  // Decision
  // ==========================================================================

  logic             good;
  logic             revert;
  logic [RUN_W-1:0] run_bumped;
  logic [RUN_W-1:0] run_after;
  logic [RUN_W-1:0] revert_limit;

  assign good               = block_qualified && within_good;
  assign run_bumped         = (bad_run == RUN_FULL) ? RUN_FULL : bad_run + RUN_W'(1);
  assign run_after          = (!good && above_revert) ? run_bumped : '0;
  assign revert_limit       = (revert_count == '0) ? RUN_W'(1) : revert_count;
  assign revert             = block_qualified && !good && armed && (run_after >= revert_limit);

  assign decision.valid     = decide;
  assign decision.qualified = decide && block_qualified;
  assign decision.good      = decide && good;
  assign decision.revert    = decide && revert;
  assign decision.metric    = metric;

  // ==========================================================================
  // Armed and bad run
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed   <= 1'b0;
      bad_run <= '0;
    end else if (commit_done) begin
      armed   <= 1'b0;
      bad_run <= '0;
    end else if (decide && revert) begin
      bad_run <= '0;
    end else if (decide && block_qualified) begin
      armed   <= armed || good;
      bad_run <= run_after;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic check_off;

  assign check_off = !rst_n;

  // sequence order since the last decision
  logic verdict_seen;
  logic done_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_seen <= 1'b0;
      done_seen    <= 1'b0;
    end else if (decide) begin
      verdict_seen <= 1'b0;
      done_seen    <= 1'b0;
    end else begin
      if (verdict.valid) begin
        verdict_seen <= 1'b1;
        done_seen    <= 1'b0;
      end
      if (adapt_done) begin
        done_seen <= 1'b1;
      end
    end
  end

  a_done_before_decide :
  assert property (@(posedge clk) disable iff (check_off) decide |-> verdict_seen && done_seen)
  else $error("chg_guard: decision before the adaptation finished");

  a_errors_after_verdict :
  assert property (@(posedge clk) disable iff (check_off) err.valid |-> verdict_seen && !done_seen)
  else $error("chg_guard: error outside its sequence");

  a_commit_apart :
  assert property (@(posedge clk) disable iff (check_off) !(decide && commit_done))
  else $error("chg_guard: commit landed in a decision cycle");

  a_verdict_alone :
  assert property (@(posedge clk) disable iff (check_off)
                   verdict.valid |-> !err.valid && !size_valid && !sum_valid && !decide)
  else $error("chg_guard: verdict while a block is in flight");

  a_metric_settled :
  assert property (@(posedge clk) disable iff (check_off) decide |-> !sum_valid && $stable(
      metric
  ) && $stable(
      gear
  ) && $stable(
      gear_cfg
  ))
  else $error("chg_guard: metric or bounds moved just before the decision");

  a_metric_fits :
  assert property (@(posedge clk) disable iff (check_off)
                   sum_valid |-> (METRIC_W + 1)'(metric) + (METRIC_W + 1)'(lane_sum)
                              < ((METRIC_W + 1)'(1) << METRIC_W))
  else $error("chg_guard: metric beyond its width");

  a_decision_valid :
  assert property (@(posedge clk) disable iff (check_off) decision.valid == decide)
  else $error("chg_guard: decision valid outside the decision cycle");

  a_decision_quiet :
  assert property (@(posedge clk) disable iff (check_off)
                   !decide |-> !decision.qualified && !decision.good && !decision.revert)
  else $error("chg_guard: decision flags outside the decision cycle");

  a_revert_cause :
  assert property (@(posedge clk) disable iff (check_off)
                   decision.revert |-> decision.qualified && !decision.good && armed)
  else $error("chg_guard: revert without an armed bad block");

  a_good_qualified :
  assert property (@(posedge clk) disable iff (check_off) decision.good |-> decision.qualified)
  else $error("chg_guard: frozen block marked good");

  a_frozen_still :
  assert property (@(posedge clk) disable iff (check_off)
                   decide && !block_qualified && !commit_done |=> $stable(
      armed
  ) && $stable(
      bad_run
  ))
  else $error("chg_guard: frozen block changed the guard state");

  a_armed_held :
  assert property (@(posedge clk) disable iff (check_off) armed && !commit_done |=> armed)
  else $error("chg_guard: disarmed without a commit");

  a_armed_by_good :
  assert property (@(posedge clk) disable iff (check_off) !armed && !decision.good |=> !armed)
  else $error("chg_guard: armed without a good block");

  a_revert_clears_run :
  assert property (@(posedge clk) disable iff (check_off) decision.revert |=> bad_run == '0)
  else $error("chg_guard: bad run kept across a revert");
`endif

endmodule
