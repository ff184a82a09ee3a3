// ============================================================================
// chg_cover.sv : cover points of the verification plan
// ============================================================================

// Compiled into the Verilator coverage builds only. Each cover is named
// cp_ and the plan's cover-point name, so the coverage summary can match them.

// ============================================================================
// Top level
// ============================================================================

module chg_tiadc_cover #(
    parameter int LANES = 2
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          core_rst_n,
    // APB
    input logic                          psel,
    input logic                          pwrite,
    input logic [chg_pkg::APB_ADDR_W-1:0] paddr,
    input logic [31:0]                   pwdata,
    input logic                          pready,
    input logic                          access,
    input logic                          fault,
    // bank and block
    input logic                          commit,
    input logic                          swap_point,
    input logic                          blk_issue,
    input logic                          engine_owns,
    input logic                          swap_pending,
    input logic                          commit_pending,
    input logic                          clamp_inverted,
    // stream
    input logic                          win_valid,
    input logic                          win_acc,
    input logic                          win_nonzero_neighbors,
    input logic                          out_valid,
    input logic [LANES-1:0]              out_ovr,
    input logic [LANES-1:0]              out_sat,
    // events
    input logic [chg_pkg::NUM_CAUSES-1:0] irq_status,
    input logic [chg_pkg::NUM_CAUSES-1:0] irq_clear,
    input logic [chg_pkg::NUM_CAUSES-1:0] cause
);

  import chg_pkg::*;

  localparam logic [31:0] CTRL_COMMIT = 32'h0000_0100;

  // ==========================================================================
  // Register accesses
  // ==========================================================================

  logic refused;
  logic to_shadow;
  logic to_clamp;
  logic to_gear_block;
  logic commit_write;

  assign refused       = access && pwrite && fault;
  assign to_shadow     = paddr >= ADDR_BANK_SHADOW && paddr < ADDR_BANK_GOOD;
  assign to_clamp      = paddr >= ADDR_CLAMP && paddr < ADDR_CLAMP_FORCE;
  assign to_gear_block = paddr == ADDR_GEAR_ACQ || paddr == ADDR_GEAR_TRK;
  assign commit_write  = paddr == ADDR_CTRL && (pwdata & CTRL_COMMIT) != '0;

  // ==========================================================================
  // Sticky helpers
  // ==========================================================================

  logic [LANES-1:0] ovr_seen;
  logic [      2:0] swap_point_past;
  logic             acc_past;
  logic             setup_in_reset;
  logic             core_rst_past;
  logic             out_valid_past;

  always_ff @(posedge clk) begin
    swap_point_past <= {swap_point_past[1:0], swap_point};
    acc_past        <= win_acc;
    core_rst_past   <= core_rst_n;
    out_valid_past  <= out_valid;
    if (!rst_n) begin
      ovr_seen <= '0;
    end else if (out_valid) begin
      ovr_seen <= ovr_seen | out_ovr;
    end
    if (!psel) begin
      setup_in_reset <= 1'b0;
    end else if (!core_rst_n) begin
      setup_in_reset <= 1'b1;
    end
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================

  cp_commit_on_swap_point : cover property (@(posedge clk) core_rst_n && commit && swap_point);

  cp_commit_off_swap_point :
  cover property (@(posedge clk) core_rst_n && commit && !swap_point && (|swap_point_past));

  cp_shadow_refused_owned :
  cover property (@(posedge clk) core_rst_n && refused && to_shadow && engine_owns && !swap_pending);

  cp_shadow_refused_pending :
  cover property (@(posedge clk) core_rst_n && refused && (to_shadow || commit_write) && swap_pending);

  cp_clamp_refused_pending :
  cover property (@(posedge clk) core_rst_n && refused && to_clamp && commit_pending);

  cp_commit_refused_clamps :
  cover property (@(posedge clk) core_rst_n && refused && commit_write && clamp_inverted && !swap_pending
                  && !engine_owns);

  cp_log2_at_start_edge :
  cover property (@(posedge clk) core_rst_n && access && pwrite && !fault && to_gear_block && blk_issue);

  cp_irq_block_done : cover property (@(posedge clk) core_rst_n && cause[CAUSE_BLOCK_DONE]);
  cp_irq_swap : cover property (@(posedge clk) core_rst_n && cause[CAUSE_SWAP]);
  cp_irq_commit_done : cover property (@(posedge clk) core_rst_n && cause[CAUSE_COMMIT_DONE]);
  cp_irq_gear_change : cover property (@(posedge clk) core_rst_n && cause[CAUSE_GEAR_CHANGE]);
  cp_irq_freeze : cover property (@(posedge clk) core_rst_n && cause[CAUSE_FREEZE]);
  cp_irq_revert : cover property (@(posedge clk) core_rst_n && cause[CAUSE_REVERT]);
  cp_irq_overrange : cover property (@(posedge clk) core_rst_n && cause[CAUSE_OVERRANGE]);
  cp_irq_stream_gap : cover property (@(posedge clk) core_rst_n && cause[CAUSE_STREAM_GAP]);
  cp_irq_out_sat : cover property (@(posedge clk) core_rst_n && cause[CAUSE_OUT_SAT]);

  cp_w1c_with_set : cover property (@(posedge clk) core_rst_n && (irq_clear & cause) != '0);

  cp_overrange_every_lane : cover property (@(posedge clk) core_rst_n && (&ovr_seen));

  cp_gap_in_window : cover property (@(posedge clk) core_rst_n && win_acc && !win_valid);

  cp_gap_after_window : cover property (@(posedge clk) core_rst_n && acc_past && !win_acc && !win_valid);

  cp_output_saturation : cover property (@(posedge clk) core_rst_n && out_valid && (|out_sat));

  cp_reset_mid_block : cover property (@(posedge clk) !core_rst_n && core_rst_past && out_valid_past);

  cp_apb_first_cycle : cover property (@(posedge clk) core_rst_n && !core_rst_past && psel);

  cp_apb_held_in_reset : cover property (@(posedge clk) core_rst_n && setup_in_reset && pready);

  cp_two_lane_neighbors :
  cover property (@(posedge clk) core_rst_n && LANES == 2 && win_valid && win_nonzero_neighbors);

endmodule

// ============================================================================
// Error former
// ============================================================================

module chg_error_cover #(
    parameter int LANES = 2,
    parameter int W = 8,
    parameter int EW = 21,
    parameter int GW = 25
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               verdict_valid,
    input logic                               qualified,
    input logic [chg_pkg::NUM_REASONS-1:0]    reasons,
    input logic                               b_freeze,
    input logic                               s_freeze,
    input logic                               b_alt_hold,
    input logic                               snap_valid,
    input logic [chg_pkg::FAR_LAG_W-1:0]      far_lag,
    input logic [chg_pkg::COUNT_W-1:0]        clip_count,
    input logic [chg_pkg::COUNT_W-1:0]        clip_limit,
    input logic [chg_pkg::SHIFT_W-1:0]        block_log2,
    input logic [LANES-1:0][W+24:0]           mean,
    input logic [LANES-1:0][W+24:0]           alt,
    input logic                               err_valid,
    input logic [2:0][EW-1:0]                 errors,
    input logic [GW-1:0]                      e_b
);

  import chg_pkg::*;

  localparam int MEAN_W = W + 25;
  localparam logic signed [EW-1:0] E_LIMIT = EW'((64'sd1 <<< (EW - 1)) - 1);
  localparam logic signed [GW-1:0] B_LIMIT = GW'((64'sd1 <<< (GW - 1)) - 1);

  // ==========================================================================
  // Tones at k fs / (2 LANES)
  // ==========================================================================

  // An odd k alternates every lane from word to word and leaves the lane
  // means near zero. An even k holds a fixed level of both signs across the
  // lanes, which plain DC does not.
  logic signed [MEAN_W+1:0] level;
  logic                     alt_strong;
  logic                     mean_strong;
  logic                     alt_weak;
  logic                     mean_weak;
  logic                     mean_positive;
  logic                     mean_negative;

  always_comb begin
    level         = (MEAN_W + 2)'(1) <<< (block_log2 + 5'(W) - 5'd4);
    alt_strong    = 1'b0;
    mean_strong   = 1'b0;
    alt_weak      = 1'b1;
    mean_weak     = 1'b1;
    mean_positive = 1'b0;
    mean_negative = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      alt_strong |= signed'(alt[lane]) >= level || signed'(alt[lane]) <= -level;
      mean_strong |= signed'(mean[lane]) >= level || signed'(mean[lane]) <= -level;
      alt_weak &= signed'(alt[lane]) < level && signed'(alt[lane]) > -level;
      mean_weak &= signed'(mean[lane]) < level && signed'(mean[lane]) > -level;
      mean_positive |= signed'(mean[lane]) >= level;
      mean_negative |= signed'(mean[lane]) <= -level;
    end
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================

  logic frozen;
  logic saturated;

  assign frozen = verdict_valid && !qualified;

  always_comb begin
    saturated = 1'b0;
    for (int index = 0; index < 3; index++) begin
      saturated |= signed'(errors[index]) == E_LIMIT || signed'(errors[index]) == -E_LIMIT;
    end
    saturated |= signed'(e_b) == B_LIMIT || signed'(e_b) == -B_LIMIT;
  end

  logic verdict_live;

  assign verdict_live = verdict_valid && qualified;

  cp_freeze_disabled : cover property (@(posedge clk) rst_n && frozen && reasons[REASON_DISABLED]);
  cp_freeze_aborted : cover property (@(posedge clk) rst_n && frozen && reasons[REASON_ABORTED]);
  cp_freeze_low_power : cover property (@(posedge clk) rst_n && frozen && reasons[REASON_LOW_POWER]);
  cp_freeze_clipping : cover property (@(posedge clk) rst_n && frozen && reasons[REASON_CLIPPING]);
  cp_freeze_degenerate : cover property (@(posedge clk) rst_n && frozen && reasons[REASON_DEGENERATE]);
  cp_freeze_coherent : cover property (@(posedge clk) rst_n && frozen && reasons[REASON_COHERENT]);

  cp_clip_at_limit : cover property (@(posedge clk) rst_n && snap_valid && clip_count == clip_limit);

  cp_clip_above_limit :
  cover property (@(posedge clk) rst_n && snap_valid && clip_count == clip_limit + 1'b1);

  cp_b_frozen : cover property (@(posedge clk) rst_n && verdict_live && b_freeze);
  cp_s_frozen : cover property (@(posedge clk) rst_n && verdict_live && s_freeze);
  cp_b_alt_hold : cover property (@(posedge clk) rst_n && verdict_live && b_alt_hold);

  cp_far_lag_2 : cover property (@(posedge clk) rst_n && snap_valid && far_lag == 2'd2);
  cp_far_lag_3 : cover property (@(posedge clk) rst_n && snap_valid && far_lag == 2'd3);

  cp_error_saturation : cover property (@(posedge clk) rst_n && err_valid && saturated);

  cp_tone_odd : cover property (@(posedge clk) rst_n && snap_valid && alt_strong && mean_weak);

  cp_tone_even :
  cover property (@(posedge clk) rst_n && snap_valid && mean_positive && mean_negative && alt_weak);

endmodule

// ============================================================================
// Adaptation engine
// ============================================================================

module chg_adapt_cover (
    input logic clk,
    input logic rst_n,
    input logic gear,
    input logic revert,
    input logic update,
    input logic magnitude,
    input logic leaking,
    input logic cap_binding,
    input logic shift_negative,
    input logic shift_positive,
    input logic alt_correction
);

  logic gear_past;

  always_ff @(posedge clk) begin
    gear_past <= gear;
  end

  cp_revert_acquisition : cover property (@(posedge clk) rst_n && revert && !gear);

  cp_revert_tracking : cover property (@(posedge clk) rst_n && revert && gear);

  cp_gear_change : cover property (@(posedge clk) rst_n && gear && !gear_past);

  cp_leakage_update : cover property (@(posedge clk) rst_n && update && leaking);

  cp_magnitude_update : cover property (@(posedge clk) rst_n && update && magnitude);

  cp_step_cap_binding : cover property (@(posedge clk) rst_n && cap_binding);

  cp_shift_negative_update : cover property (@(posedge clk) rst_n && shift_negative);
  cp_shift_positive_update : cover property (@(posedge clk) rst_n && shift_positive);

  cp_alt_hold_correction : cover property (@(posedge clk) rst_n && alt_correction);

endmodule

// ============================================================================
// Bindings
// ============================================================================

bind chg_tiadc chg_tiadc_cover #(
    .LANES(CFG.lanes)
) u_cover (
    .clk                  (clk),
    .rst_n                (rst_n),
    .core_rst_n           (core_rst_n),
    .psel                 (psel),
    .pwrite               (pwrite),
    .paddr                (paddr),
    .pwdata               (pwdata),
    .pready               (pready),
    .access               (u_regs.access),
    .fault                (u_regs.fault),
    .commit               (commit),
    .swap_point           (swap_point),
    .blk_issue            (blk_issue),
    .engine_owns          (status.engine_owns),
    .swap_pending         (swap_pending),
    .commit_pending       (commit_pending),
    .clamp_inverted       (u_regs.clamp_inverted),
    .win_valid            (win.valid),
    .win_acc              (win.acc),
    .win_nonzero_neighbors(win.prev != '0 && win.next != '0),
    .out_valid            (out.valid),
    .out_ovr              (out.ovr),
    .out_sat              (out.sat),
    .irq_status           (u_regs.irq_status),
    .irq_clear            (u_regs.irq_clear),
    .cause                (u_regs.u_events.cause)
);

bind chg_error chg_error_cover #(
    .LANES(CFG.lanes),
    .W    (CFG.width),
    .EW   (chg_pkg::err_w(CFG)),
    .GW   (chg_pkg::grad_w(CFG))
) u_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .verdict_valid(verdict.valid),
    .qualified    (verdict.qualified),
    .reasons      (verdict.reasons),
    .b_freeze     (verdict.b_freeze),
    .s_freeze     (verdict.s_freeze),
    .b_alt_hold   (verdict.b_alt_hold),
    .snap_valid   (snap_valid),
    .far_lag      (snap.far_lag),
    .clip_count   (snap.clip_count),
    .clip_limit   (qual.clip_limit),
    .block_log2   (snap.info.block_log2),
    .mean         (snap.mean),
    .alt          (snap.alt),
    .err_valid    (err.valid),
    .errors       ({err.e_k, err.e_g, err.e_s}),
    .e_b          (err.e_b)
);

// The step points look at G, S and B in stage 2 of chg_adapt_step, where the
// capped exponent and the block's shift are formed.
bind chg_adapt chg_adapt_cover u_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .gear          (gear),
    .revert        (decision.valid && decision.revert),
    .update        (eng_wr.valid),
    .magnitude     (magnitude),
    .leaking       (gear_cfg[gear].leak_shift != '0),
    .cap_binding   (u_step.s1_write && !magnitude && (
        (!u_step.s1_skip[chg_pkg::FIELD_G] && u_step.cap[chg_pkg::FIELD_G] < u_step.q[chg_pkg::FIELD_G])
        || (!u_step.s1_skip[chg_pkg::FIELD_S] && u_step.cap[chg_pkg::FIELD_S] < u_step.q[chg_pkg::FIELD_S])
        || (!u_step.s1_skip[chg_pkg::FIELD_B] && u_step.cap[chg_pkg::FIELD_B] < u_step.q[chg_pkg::FIELD_B]))),
    .shift_negative(u_step.s1_write && (
        (!u_step.s1_skip[chg_pkg::FIELD_G] && u_step.cap_shift[chg_pkg::FIELD_G] < 0)
        || (!u_step.s1_skip[chg_pkg::FIELD_S] && u_step.cap_shift[chg_pkg::FIELD_S] < 0)
        || (!u_step.s1_skip[chg_pkg::FIELD_B] && u_step.cap_shift[chg_pkg::FIELD_B] < 0))),
    .shift_positive(u_step.s1_write && (
        (!u_step.s1_skip[chg_pkg::FIELD_G] && u_step.cap_shift[chg_pkg::FIELD_G] > 0)
        || (!u_step.s1_skip[chg_pkg::FIELD_S] && u_step.cap_shift[chg_pkg::FIELD_S] > 0)
        || (!u_step.s1_skip[chg_pkg::FIELD_B] && u_step.cap_shift[chg_pkg::FIELD_B] > 0))),
    .alt_correction(u_hold.held_valid && u_hold.held_write && u_hold.alt_corr != '0)
);
