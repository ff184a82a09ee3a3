// ============================================================================
// chg_tiadc.sv : time-interleaved ADC calibration engine top
// ============================================================================

module chg_tiadc #(
    parameter chg_pkg::chg_cfg_t CFG = chg_pkg::CFG_SELECTED
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    // converter
    input  logic                                      adc_valid,
    input  logic [           CFG.lanes*CFG.width-1:0] adc_data,
    input  logic [                     CFG.lanes-1:0] adc_ovr,
    // AXI4-Stream master
    output logic                                      m_axis_tvalid,
    output logic [CFG.lanes*chg_pkg::slot_w(CFG)-1:0] m_axis_tdata,
    output logic [                     CFG.lanes-1:0] m_axis_tuser,
    // APB4 slave
    input  logic                                      psel,
    input  logic                                      penable,
    input  logic                                      pwrite,
    input  logic [           chg_pkg::APB_ADDR_W-1:0] paddr,
    input  logic [                              31:0] pwdata,
    input  logic [                               3:0] pstrb,
    input  logic [                               2:0] pprot,
    output logic [                              31:0] prdata,
    output logic                                      pready,
    output logic                                      pslverr,
    output logic                                      irq
);

  import chg_pkg::*;

  `include "chg_types.svh"

  localparam int LANES = CFG.lanes;
  localparam int SLOT = slot_w(CFG);

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic core_rst_n;

  chg_reset_sync u_reset_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n_sync (core_rst_n)
  );

  // ==========================================================================
  // Datapath
  // ==========================================================================

  chg_ctrl_t                 ctrl;
  chg_win_t                  win;
  chg_out_t                  out;
  chg_blk_info_t             blk_info;
  logic                      blk_issue;
  logic          [LANES-1:0] ovr_clear;
  logic          [LANES-1:0] ovr_sticky;
  logic                      ovr_event;
  logic                      gap_event;
  logic                      swap_point;
  logic                      gear;

  chg_framer #(
      .CFG       (CFG),
      .win_t     (chg_win_t),
      .blk_info_t(chg_blk_info_t)
  ) u_framer (
      .clk       (clk),
      .rst_n     (core_rst_n),
      .adc_valid (adc_valid),
      .adc_data  (adc_data),
      .adc_ovr   (adc_ovr),
      .enable    (ctrl.enable),
      .block_log2(ctrl.gear[gear].block_log2),
      .ovr_clear (ovr_clear),
      .win       (win),
      .blk_issue (blk_issue),
      .blk_info  (blk_info),
      .ovr_sticky(ovr_sticky),
      .ovr_event (ovr_event),
      .gap_event (gap_event)
  );

  chg_bank_t active;

  chg_correct #(
      .CFG   (CFG),
      .win_t (chg_win_t),
      .out_t (chg_out_t),
      .bank_t(chg_bank_t)
  ) u_correct (
      .clk       (clk),
      .rst_n     (core_rst_n),
      .win       (win),
      .active    (active),
      .swap_point(swap_point),
      .out       (out),
      .user      (m_axis_tuser)
  );

  // ==========================================================================
  // Stream output
  // ==========================================================================

  // D7 already clears the samples and flags of an invalid word, and tuser
  // comes from the lane filters' own D7 flops
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      m_axis_tdata[lane*SLOT+:SLOT] = SLOT'(signed'(out.y[lane]));
    end
  end

  assign m_axis_tvalid = out.valid;

  // ==========================================================================
  // Banks
  // ==========================================================================

  chg_field_wr_t sw_wr;
  logic          commit;
  chg_lane_wr_t  eng_wr;
  chg_decision_t decision;
  chg_bank_t     shadow;
  chg_bank_t     last_good;
  chg_clamp_t    clamp_force;
  logic          swap_pending;
  logic          commit_pending;
  logic          swap_done;
  logic          commit_done;

  chg_bank #(
      .CFG       (CFG),
      .bank_t    (chg_bank_t),
      .clamp_t   (chg_clamp_t),
      .lane_wr_t (chg_lane_wr_t),
      .field_wr_t(chg_field_wr_t)
  ) u_bank (
      .clk           (clk),
      .rst_n         (core_rst_n),
      .swap_point    (swap_point),
      .sw_wr         (sw_wr),
      .commit        (commit),
      .clamp_staged  (ctrl.clamp),
      .eng_wr        (eng_wr),
      .eng_swap_req  (decision.valid && decision.qualified),
      .copy_good     (decision.valid && decision.good),
      .revert        (decision.valid && decision.revert),
      .active        (active),
      .shadow        (shadow),
      .last_good     (last_good),
      .clamp_force   (clamp_force),
      .swap_pending  (swap_pending),
      .commit_pending(commit_pending),
      .swap_done     (swap_done),
      .commit_done   (commit_done)
  );

  // ==========================================================================
  // Statistics
  // ==========================================================================

  chg_snap_t snap;
  logic      snap_valid;

  chg_stats #(
      .CFG       (CFG),
      .out_t     (chg_out_t),
      .snap_t    (chg_snap_t),
      .blk_info_t(chg_blk_info_t)
  ) u_stats (
      .clk       (clk),
      .rst_n     (core_rst_n),
      .out       (out),
      .blk_info  (blk_info),
      .snap      (snap),
      .snap_valid(snap_valid)
  );

  // ==========================================================================
  // Per-block sequence
  // ==========================================================================

  chg_verdict_t       verdict;
  chg_err_t           err;
  logic               seq_busy;
  logic               decide;
  logic               adapt_done;
  logic               gear_change;
  logic               armed;
  logic         [3:0] bad_run;

  chg_error #(
      .CFG      (CFG),
      .snap_t   (chg_snap_t),
      .bank_t   (chg_bank_t),
      .verdict_t(chg_verdict_t),
      .err_t    (chg_err_t)
  ) u_error (
      .clk       (clk),
      .rst_n     (core_rst_n),
      .snap      (snap),
      .snap_valid(snap_valid),
      .active    (active),
      .qual      (ctrl.qual),
      .magnitude (ctrl.magnitude),
      .verdict   (verdict),
      .err       (err),
      .busy      (seq_busy),
      .decide    (decide)
  );

  chg_adapt #(
      .CFG       (CFG),
      .verdict_t (chg_verdict_t),
      .err_t     (chg_err_t),
      .bank_t    (chg_bank_t),
      .clamp_t   (chg_clamp_t),
      .lane_wr_t (chg_lane_wr_t),
      .decision_t(chg_decision_t)
  ) u_adapt (
      .clk        (clk),
      .rst_n      (core_rst_n),
      .verdict    (verdict),
      .err        (err),
      .active     (active),
      .shadow     (shadow),
      .clamp_force(clamp_force),
      .gear_cfg   (ctrl.gear),
      .magnitude  (ctrl.magnitude),
      .acq_updates(ctrl.qual.acq_updates),
      .decision   (decision),
      .commit_done(commit_done),
      .eng_wr     (eng_wr),
      .done       (adapt_done),
      .gear       (gear),
      .gear_change(gear_change)
  );

  chg_guard #(
      .CFG       (CFG),
      .verdict_t (chg_verdict_t),
      .err_t     (chg_err_t),
      .decision_t(chg_decision_t)
  ) u_guard (
      .clk         (clk),
      .rst_n       (core_rst_n),
      .verdict     (verdict),
      .err         (err),
      .adapt_done  (adapt_done),
      .decide      (decide),
      .gear        (gear),
      .gear_cfg    (ctrl.gear),
      .revert_count(ctrl.qual.revert_count),
      .commit_done (commit_done),
      .decision    (decision),
      .armed       (armed),
      .bad_run     (bad_run)
  );

  // ==========================================================================
  // Registers
  // ==========================================================================

  chg_status_t status;

  assign status.gear = gear;
  assign status.armed = armed;
  assign status.swap_pending = swap_pending;
  assign status.commit_pending = commit_pending;
  assign status.engine_owns = blk_info.enabled || (seq_busy && snap.info.enabled) || swap_pending;
  assign status.seq_busy = seq_busy;
  assign status.bad_run = bad_run;

  chg_regs #(
      .CFG       (CFG),
      .ctrl_t    (chg_ctrl_t),
      .status_t  (chg_status_t),
      .snap_t    (chg_snap_t),
      .bank_t    (chg_bank_t),
      .clamp_t   (chg_clamp_t),
      .field_wr_t(chg_field_wr_t),
      .verdict_t (chg_verdict_t),
      .decision_t(chg_decision_t),
      .blk_info_t(chg_blk_info_t)
  ) u_regs (
      .clk        (clk),
      .rst_n      (core_rst_n),
      .psel       (psel),
      .penable    (penable),
      .pwrite     (pwrite),
      .paddr      (paddr),
      .pwdata     (pwdata),
      .pstrb      (pstrb),
      .pprot      (pprot),
      .prdata     (prdata),
      .pready     (pready),
      .pslverr    (pslverr),
      .ctrl       (ctrl),
      .sw_wr      (sw_wr),
      .commit     (commit),
      .ovr_clear  (ovr_clear),
      .status     (status),
      .blk_info   (blk_info),
      .snap       (snap),
      .snap_valid (snap_valid),
      .active     (active),
      .shadow     (shadow),
      .last_good  (last_good),
      .clamp_force(clamp_force),
      .ovr_sticky (ovr_sticky),
      .verdict    (verdict),
      .decision   (decision),
      .swap_done  (swap_done),
      .commit_done(commit_done),
      .gear_change(gear_change),
      .ovr_event  (ovr_event),
      .gap_event  (gap_event),
      .out_valid  (out.valid),
      .out_sat    (out.sat),
      .irq        (irq)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // The Verilator lint takes a reset named in a property as a synchronous use
  // of it, so the checks read a copy.
  logic check_off;
  logic check_reset_low;
  logic check_quiet;

  assign check_off = !core_rst_n;
  assign check_reset_low = !rst_n;

  // The reset checks start at the first edge that sees the reset input low,
  // because a random start state holds no reset values before that edge.
  /* verilator lint_off PROCASSINIT */
  logic check_reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) begin
    if (check_reset_low) begin
      check_reset_seen <= 1'b1;
    end
  end

  assign check_quiet = !pready && !pslverr && (prdata == '0) && !irq && !m_axis_tvalid
      && (m_axis_tdata == '0) && (m_axis_tuser == '0);

  default clocking @(posedge clk);
  endclocking

  a_sequence_before_block_start :
  assert property (disable iff (check_off) blk_issue |-> !seq_busy)
  else $error("chg_tiadc: per-block sequence still running at a block start");

  a_commit_when_software_owns :
  assert property (disable iff (check_off) commit |-> !status.engine_owns && !commit_pending)
  else $error("chg_tiadc: commit accepted while the engine owns the shadow bank");

  a_write_when_software_owns :
  assert property (disable iff (check_off) sw_wr.valid |-> !status.engine_owns)
  else $error("chg_tiadc: shadow write accepted while the engine owns the shadow bank");

  // reset
  a_quiet_in_reset :
  assert property (check_reset_seen && check_off |-> check_quiet)
  else $error("chg_tiadc: output active in reset");

  a_no_apb_transfer_in_reset :
  assert property (check_reset_seen && check_off |=> !pready)
  else $error("chg_tiadc: APB transfer accepted in reset");

  a_no_word_taken_in_reset :
  assert property (check_reset_seen && check_off |-> ##(LATENCY) !m_axis_tvalid)
  else $error("chg_tiadc: converter word accepted in reset");
`endif

endmodule
