// ============================================================================
// chg_error_sequence.sv : step counter and lane issue of the error former
// ============================================================================

module chg_error_sequence #(
    parameter chg_pkg::chg_cfg_t CFG = chg_pkg::CFG_DEFAULT
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     snap_valid,
    // sequence
    output logic                                     start,
    output logic                                     busy,
    output logic                                     decide,
    output logic [$clog2(chg_pkg::seq_len(CFG))-1:0] step,
    // pass 1 steps
    output logic                                     at_spread,
    output logic                                     at_sums,
    output logic                                     at_figures,
    output logic                                     at_level,
    output logic                                     at_coherent,
    output logic                                     at_normed,
    output logic                                     at_verdict,
    // lane issue
    output logic                                     issue_valid,
    output logic                                     issue_pass2,
    output logic [      chg_pkg::lane_bits(CFG)-1:0] issue_lane,
    output logic [      chg_pkg::lane_bits(CFG)-1:0] ahead_lane
);

  localparam int LANES = CFG.lanes;
  localparam int LB = chg_pkg::lane_bits(CFG);
  localparam int SEQ_LEN = chg_pkg::seq_len(CFG);

  `include "chg_error_schedule.svh"

  // ==========================================================================
  // Sequence counter
  // ==========================================================================

  logic              busy_q;
  logic [STEP_W-1:0] step_q;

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

  assign busy = busy_q;
  assign decide = busy_q && step_q == STEP_W'(LAST_STEP);
  assign step = step_q;

  // pass 1 steps
  assign at_spread = busy_q && step_q == STEP_W'(SPREAD_STEP);
  assign at_sums = busy_q && step_q == STEP_W'(SUMS_STEP);
  assign at_figures = busy_q && step_q == STEP_W'(FIGURE_STEP);
  assign at_level = busy_q && step_q == STEP_W'(LEVEL_STEP);
  assign at_coherent = busy_q && step_q == STEP_W'(COHERENT_STEP);
  assign at_normed = busy_q && step_q == STEP_W'(NORMED_STEP);
  assign at_verdict = busy_q && step_q == STEP_W'(VERDICT_STEP);

  // ==========================================================================
  // Lane issue
  // ==========================================================================

  assign issue_pass2 = busy_q && step_q >= STEP_W'(PASS2_STEP)
      && step_q < STEP_W'(PASS2_STEP + LANES);
  assign issue_valid = issue_pass2 || (busy_q && step_q < STEP_W'(LANES));
  assign issue_lane = issue_pass2 ? LB'(step_q - STEP_W'(PASS2_STEP)) : LB'(step_q);

  // lane issued in the next cycle, lane 0 while idle
  logic [STEP_W-1:0] ahead_step;

  assign ahead_step = busy_q ? step_q + 1'b1 : '0;
  assign ahead_lane = (ahead_step >= STEP_W'(PASS2_STEP)) ? LB'(ahead_step - STEP_W'(PASS2_STEP))
                                                          : LB'(ahead_step);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // The Verilator lint takes a reset named in disable iff as a synchronous use
  // of it, so the checks are disabled through a copy.
  logic check_off;

  assign check_off = !rst_n;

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
  assert property (@(posedge clk) disable iff (check_off) $rose(
      busy
  ) |-> busy [* SEQ_LEN] ##1 !busy)
  else $error("chg_error: busy length differs from SEQ_LEN");

  a_decide_last :
  assert property (@(posedge clk) disable iff (check_off) decide |-> busy ##1 !busy)
  else $error("chg_error: decide outside the last busy cycle");

  a_decide_once :
  assert property (@(posedge clk) disable iff (check_off) $fell(busy) |-> $past(decide))
  else $error("chg_error: busy ended without decide");
`endif

endmodule
