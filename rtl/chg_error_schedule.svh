// ============================================================================
// chg_error_schedule.svh : sequence steps and lane stages of the error former
// ============================================================================

// Included inside a module body that has the parameter CFG. Every unit that
// includes it reads only its own steps or stages, so the lint of unused
// constants is off here.

// verilator lint_off UNUSEDPARAM

// ----------------------------------------------------------------------------
// Sequence steps (step 0 is the cycle after snap_valid)
// ----------------------------------------------------------------------------

// Pass 1 issues lanes at steps 0 to LANES-1. The figures take the
// normalized correlations at NORMED_STEP and are done FIGURES_DONE steps
// later, and pass 2 starts so that its first error follows the verdict.
localparam int FIGURES_DONE = 29;
localparam int SPREAD_STEP = CFG.lanes + 4;
localparam int SUMS_STEP = CFG.lanes + 5;
localparam int FIGURE_STEP = SUMS_STEP + 1;
localparam int LEVEL_STEP = SUMS_STEP + 1;
localparam int COHERENT_STEP = SUMS_STEP + 2;
localparam int NORMED_STEP = FIGURE_STEP + 4;
localparam int VERDICT_STEP = NORMED_STEP + FIGURES_DONE;
localparam int LAST_STEP = chg_pkg::seq_len(CFG) - 1;
localparam int STEP_W = $clog2(chg_pkg::seq_len(CFG));

// ----------------------------------------------------------------------------
// Lane pipeline stages, counted from the issue step
// ----------------------------------------------------------------------------

localparam int F1 = 1;
localparam int F2 = 2;
localparam int F3 = 3;
localparam int F4 = 4;
localparam int F5 = 5;
localparam int F6 = 6;
localparam int F7 = 7;
localparam int F8 = 8;
localparam int NORM_OUT = 10;
localparam int MULT_IN = 11;
localparam int PASS2_LATENCY = 9;
localparam int ERR_STAGE = MULT_IN + PASS2_LATENCY + 1;

localparam int PASS2_STEP = VERDICT_STEP + 2 - ERR_STAGE;

// verilator lint_on UNUSEDPARAM
