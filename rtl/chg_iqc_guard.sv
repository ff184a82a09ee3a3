// ============================================================================
// chg_iqc_guard.sv : block decision, gear and revert guard
// ============================================================================

module chg_iqc_guard #(
    parameter chg_iqc_pkg::chg_iqc_cfg_t CFG        = chg_iqc_pkg::CFG_SELECTED,
    parameter type                       figures_t  = logic,
    parameter type                       decision_t = logic
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  figures_t                    figures,
    input  chg_iqc_pkg::blk_cfg_t       win_cfg,
    input  logic                        done,
    input  logic                        commit,    // accepted commit: disarm
    output decision_t                   decision,  // valid from the cycle after the figures to done
    output logic                        gear,
    output logic                        armed,
    output logic                  [3:0] bad_run
);

  import chg_iqc_pkg::*;

  localparam int BAD_RUN_W = 4;
  localparam int UPDATE_W = 16;  // ACQ_UPDATES

  localparam logic [BAD_RUN_W-1:0] RUN_FULL = '1;

  typedef logic [UPDATE_W:0] update_count_t;

  // the guard serves every build alike
  logic unused_build;

  assign unused_build = ^{CFG, win_cfg.enabled, win_cfg.magnitude, win_cfg.gear,
                          win_cfg.qual.low_power, win_cfg.qual.improper_shift,
                          win_cfg.qual.clip_limit};

  // ==========================================================================
  // Block verdict
  // ==========================================================================

  logic          [UPDATE_W-1:0] updates;

  logic                         disabled;
  logic                         clipping;
  logic                         qualified;
  logic                         judged;
  logic                         bad;
  logic                         revert;
  logic                         good;
  logic                         taps_move;
  logic                         offsets_move;
  logic                         acq_done;
  logic                         next_gear;
  logic          [ BAD_RUN_W:0] run_ahead;
  update_count_t                updates_ahead;
  logic          [ BOUND_W-1:0] good_bound;
  logic          [ BOUND_W-1:0] bad_bound;

  // bounds of the gear in force, not of the block start
  assign good_bound = win_cfg.gears[gear].good_bound;
  assign bad_bound = win_cfg.gears[gear].bad_bound;

  assign disabled = figures.reasons[REASON_DISABLED];
  assign clipping = figures.reasons[REASON_CLIPPING];
  assign qualified = figures.reasons == '0;
  // A block frozen only as improper still counts for the revert, because a
  // bank that has run away makes its own output improper.
  assign judged = qualified || figures.reasons == NUM_REASONS'(1 << REASON_IMPROPER);
  assign bad = judged && figures.metric > bad_bound;
  assign run_ahead = (BAD_RUN_W + 1)'(bad_run) + 1'b1;
  assign revert       = armed && bad && win_cfg.qual.revert_count != '0
      && run_ahead >= (BAD_RUN_W + 1)'(win_cfg.qual.revert_count);
  assign good = qualified && !revert && figures.metric <= good_bound;
  assign taps_move = qualified && !revert;
  assign offsets_move = !disabled && !clipping;

  // ACQ_UPDATES of zero or below the count moves at the next update
  assign updates_ahead = update_count_t'(updates) + 1'b1;
  assign acq_done      = taps_move && gear == 1'(GEAR_ACQ)
      && updates_ahead >= update_count_t'(win_cfg.qual.acq_updates);
  assign next_gear = revert ? 1'(GEAR_ACQ) : (acq_done ? 1'(GEAR_TRK) : gear);

  // ==========================================================================
  // Decision
  // ==========================================================================

  decision_t decision_q;
  logic      block_qualified_q;
  logic      block_judged_q;
  logic      block_bad_q;
  logic      block_count_q;
  logic      block_acq_done_q;
  logic      apply;

  assign apply = done && decision_q.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decision_q        <= '0;
      block_qualified_q <= 1'b0;
      block_judged_q    <= 1'b0;
      block_bad_q       <= 1'b0;
      block_count_q     <= 1'b0;
      block_acq_done_q  <= 1'b0;
    end else if (figures.valid) begin
      decision_q.valid    <= 1'b1;
      decision_q.taps     <= taps_move;
      decision_q.offsets  <= offsets_move;
      decision_q.revert   <= revert;
      decision_q.good     <= good;
      decision_q.gear     <= gear;
      decision_q.new_gear <= next_gear;
      block_qualified_q   <= qualified;
      block_judged_q      <= judged;
      block_bad_q         <= bad;
      block_count_q       <= taps_move && gear == 1'(GEAR_ACQ);
      block_acq_done_q    <= acq_done;
    end else if (done) begin
      decision_q        <= '0;
      block_qualified_q <= 1'b0;
      block_judged_q    <= 1'b0;
      block_bad_q       <= 1'b0;
      block_count_q     <= 1'b0;
      block_acq_done_q  <= 1'b0;
    end
  end

  assign decision = decision_q;

  // ==========================================================================
  // Gear and update count
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gear    <= 1'(GEAR_ACQ);
      updates <= '0;
    end else if (apply) begin
      gear <= decision_q.new_gear;
      if (decision_q.revert || block_acq_done_q) begin
        updates <= '0;
      end else if (block_count_q) begin
        updates <= updates + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Armed flag and bad run
  // ==========================================================================

  // A commit never meets the end of a qualified block, because the engine
  // owns the shadow bank then; it takes priority all the same.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed   <= 1'b0;
      bad_run <= '0;
    end else if (commit) begin
      armed   <= 1'b0;
      bad_run <= '0;
    end else if (apply && decision_q.revert) begin
      bad_run <= '0;
    end else if (apply && block_judged_q) begin
      armed <= armed || decision_q.good;
      if (!block_bad_q) begin
        bad_run <= '0;
      end else if (bad_run != RUN_FULL) begin
        bad_run <= bad_run + 1'b1;
      end
    end
  end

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

  default disable iff (check_off); a_figures_apart :
  assert property (figures.valid |-> !decision_q.valid && !done)
  else $error("chg_iqc_guard: figures while a decision is held");

  a_decision_after_figures :
  assert property ($rose(decision_q.valid) |-> $past(figures.valid))
  else $error("chg_iqc_guard: decision without figures");

  a_done_with_decision :
  assert property (done |-> decision_q.valid)
  else $error("chg_iqc_guard: done without a decision");

  a_decision_held :
  assert property (decision_q.valid && !done |=> decision_q.valid && $stable(decision_q))
  else $error("chg_iqc_guard: decision changed before done");

  a_decision_cleared :
  assert property (done |=> !decision_q.valid)
  else $error("chg_iqc_guard: decision held past done");

  // a judged block is neither disabled nor clipping, so its offsets move
  a_revert_alone :
  assert property (decision_q.valid && decision_q.revert |-> !decision_q.good && !decision_q.taps
      && decision_q.offsets && decision_q.new_gear == 1'(GEAR_ACQ) && block_judged_q)
  else $error("chg_iqc_guard: revert with a tap move, a good block, frozen offsets or tracking");

  // offsets move through a revert
  a_offsets_by_reasons :
  assert property (figures.valid |=> decision_q.offsets == $past(!disabled && !clipping))
  else $error("chg_iqc_guard: offsets move flag differs from the disabled and clipping reasons");

  a_taps_qualified :
  assert property (decision_q.valid && (decision_q.taps || decision_q.good) |-> block_qualified_q
      && decision_q.offsets)
  else $error("chg_iqc_guard: taps moved or good on a frozen block");

  a_gear_change :
  assert property (decision_q.valid && decision_q.new_gear != decision_q.gear |->
      decision_q.revert || (decision_q.gear == 1'(GEAR_ACQ) && decision_q.taps))
  else $error("chg_iqc_guard: gear change without a revert or an acquisition update");

  a_decision_gear :
  assert property (decision_q.valid |-> decision_q.gear == gear)
  else $error("chg_iqc_guard: gear moved while a decision is held");

  a_commit_apart :
  assert property (commit |-> !(decision_q.valid && block_qualified_q))
  else $error("chg_iqc_guard: commit during the sequence of a qualified block");

  a_state_still :
  assert property (!apply && !commit |=> $stable(
      armed
  ) && $stable(
      bad_run
  ) && $stable(
      gear
  ) && $stable(
      updates
  ))
  else $error("chg_iqc_guard: guard state changed outside a block end or commit");

  a_commit_clears :
  assert property (commit |=> !armed && bad_run == '0)
  else $error("chg_iqc_guard: commit did not disarm");

  a_armed_held :
  assert property (armed && !commit |=> armed)
  else $error("chg_iqc_guard: disarmed without a commit");

  a_armed_by_good :
  assert property (!armed && !(apply && decision_q.good) |=> !armed)
  else $error("chg_iqc_guard: armed without a good block");

  a_revert_clears_run :
  assert property (apply && decision_q.revert |=> bad_run == '0)
  else $error("chg_iqc_guard: bad run kept across a revert");

  a_tracking_count :
  assert property (gear == 1'(GEAR_TRK) |-> updates == '0)
  else $error("chg_iqc_guard: update count nonzero in tracking");
`endif

endmodule
