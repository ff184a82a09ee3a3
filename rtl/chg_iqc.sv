// ============================================================================
// chg_iqc.sv : I/Q corrector top
// ============================================================================

module chg_iqc #(
    parameter chg_iqc_pkg::chg_iqc_cfg_t CFG = chg_iqc_pkg::CFG_SELECTED
) (
    input  logic                                clk,
    input  logic                                rst_n,
    // AXI4-Stream slave
    input  logic                                s_axis_tvalid,
    input  logic [chg_iqc_pkg::data_w(CFG)-1:0] s_axis_tdata,
    input  logic [             CFG.samples-1:0] s_axis_tuser,
    // AXI4-Stream master
    output logic                                m_axis_tvalid,
    output logic [chg_iqc_pkg::data_w(CFG)-1:0] m_axis_tdata,
    output logic [             CFG.samples-1:0] m_axis_tuser,
    // APB4 slave
    input  logic                                psel,
    input  logic                                penable,
    input  logic                                pwrite,
    input  logic [ chg_iqc_pkg::APB_ADDR_W-1:0] paddr,
    input  logic [                        31:0] pwdata,
    input  logic [                         3:0] pstrb,
    input  logic [                         2:0] pprot,
    output logic [                        31:0] prdata,
    output logic                                pready,
    output logic                                pslverr,
    output logic                                irq
);

  import chg_iqc_pkg::*;

  `include "chg_iqc_types.svh"

  localparam int SAMPLES = CFG.samples;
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
  // Signals between the units
  // ==========================================================================

  // settings and requests
  chg_iqc_ctrl_t           ctrl;
  logic                    commit;
  logic                    restart;
  chg_iqc_field_wr_t       sw_wr;

  // pipeline and block state
  chg_iqc_beat_t           beat;
  chg_iqc_win_t            win;
  chg_iqc_out_t            out;
  logic                    swap_load;
  blk_cfg_t                blk_cfg;
  blk_cfg_t                win_cfg;
  logic                    seq_busy;
  logic                    seq_enabled;
  logic                    aborted;

  // banks
  chg_iqc_bank_t           active;
  chg_iqc_econst_t         active_e;
  chg_iqc_bank_t           shadow;
  chg_iqc_bank_t           last_good;
  chg_iqc_clamp_t          clamp_force;
  logic                    swap_pending;
  logic                    commit_pending;
  logic                    swap_ready;

  // statistics and per-block sequence
  chg_iqc_snap_t           snap;
  logic                    snap_valid;
  chg_iqc_figures_t        figures;
  chg_iqc_err_t            err;
  logic                    done;
  chg_iqc_decision_t       decision;
  logic                    gear;
  logic                    armed;
  logic              [3:0] bad_run;
  chg_iqc_field_wr_t       eng_wr;
  chg_iqc_bank_cmd_t       cmd;

  // ==========================================================================
  // Datapath
  // ==========================================================================

  chg_iqc_input #(
      .CFG   (CFG),
      .beat_t(chg_iqc_beat_t),
      .win_t (chg_iqc_win_t)
  ) u_input (
      .clk          (clk),
      .rst_n        (core_rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .enable       (ctrl.enable),
      .magnitude    (ctrl.magnitude),
      .gear         (gear),
      .gears        (ctrl.gear),
      .qual         (ctrl.qual),
      .restart      (restart),
      .commit       (commit),
      .swap_pending (swap_pending),
      .swap_ready   (swap_ready),
      .beat         (beat),
      .win          (win),
      .swap_load    (swap_load),
      .blk_cfg      (blk_cfg),
      .win_cfg      (win_cfg),
      .seq_busy     (seq_busy),
      .seq_enabled  (seq_enabled),
      .aborted      (aborted)
  );

  chg_iqc_correct #(
      .CFG     (CFG),
      .win_t   (chg_iqc_win_t),
      .out_t   (chg_iqc_out_t),
      .bank_t  (chg_iqc_bank_t),
      .econst_t(chg_iqc_econst_t)
  ) u_correct (
      .clk     (clk),
      .rst_n   (core_rst_n),
      .win     (win),
      .active  (active),
      .active_e(active_e),
      .out     (out)
  );

  // ==========================================================================
  // Stream output
  // ==========================================================================

  // R6 clears the samples and flags of an idle beat
  always_comb begin
    for (int sample = 0; sample < SAMPLES; sample ++) begin
      m_axis_tdata[2*sample*SLOT+:SLOT]     = SLOT'(signed'(out.z[sample].i));
      m_axis_tdata[(2*sample+1)*SLOT+:SLOT] = SLOT'(signed'(out.z[sample].q));
    end
  end

  assign m_axis_tvalid = out.valid;
  assign m_axis_tuser  = out.ovr | out.sat;

  // ==========================================================================
  // Banks
  // ==========================================================================

  chg_iqc_bank #(
      .CFG       (CFG),
      .bank_t    (chg_iqc_bank_t),
      .econst_t  (chg_iqc_econst_t),
      .clamp_t   (chg_iqc_clamp_t),
      .field_wr_t(chg_iqc_field_wr_t),
      .bank_cmd_t(chg_iqc_bank_cmd_t)
  ) u_bank (
      .clk           (clk),
      .rst_n         (core_rst_n),
      .swap_load     (swap_load),
      .sw_wr         (sw_wr),
      .commit        (commit),
      .clamp_staged  (ctrl.clamp),
      .eng_wr        (eng_wr),
      .cmd           (cmd),
      .active        (active),
      .active_e      (active_e),
      .shadow        (shadow),
      .last_good     (last_good),
      .clamp_force   (clamp_force),
      .swap_pending  (swap_pending),
      .commit_pending(commit_pending),
      .swap_ready    (swap_ready)
  );

  // ==========================================================================
  // Statistics
  // ==========================================================================

  chg_iqc_stats #(
      .CFG   (CFG),
      .out_t (chg_iqc_out_t),
      .snap_t(chg_iqc_snap_t)
  ) u_stats (
      .clk       (clk),
      .rst_n     (core_rst_n),
      .out       (out),
      .snap      (snap),
      .snap_valid(snap_valid)
  );

  // ==========================================================================
  // Per-block sequence
  // ==========================================================================

  chg_iqc_error #(
      .CFG      (CFG),
      .snap_t   (chg_iqc_snap_t),
      .figures_t(chg_iqc_figures_t),
      .err_t    (chg_iqc_err_t)
  ) u_error (
      .clk       (clk),
      .rst_n     (core_rst_n),
      .snap      (snap),
      .snap_valid(snap_valid),
      .win_cfg   (win_cfg),
      .figures   (figures),
      .err       (err),
      .done      (done)
  );

  chg_iqc_guard #(
      .CFG       (CFG),
      .figures_t (chg_iqc_figures_t),
      .decision_t(chg_iqc_decision_t)
  ) u_guard (
      .clk     (clk),
      .rst_n   (core_rst_n),
      .figures (figures),
      .win_cfg (win_cfg),
      .done    (done),
      .commit  (commit),
      .decision(decision),
      .gear    (gear),
      .armed   (armed),
      .bad_run (bad_run)
  );

  chg_iqc_adapt #(
      .CFG       (CFG),
      .err_t     (chg_iqc_err_t),
      .decision_t(chg_iqc_decision_t),
      .bank_t    (chg_iqc_bank_t),
      .clamp_t   (chg_iqc_clamp_t),
      .field_wr_t(chg_iqc_field_wr_t),
      .bank_cmd_t(chg_iqc_bank_cmd_t)
  ) u_adapt (
      .clk        (clk),
      .rst_n      (core_rst_n),
      .err        (err),
      .decision   (decision),
      .win_cfg    (win_cfg),
      .done       (done),
      .active     (active),
      .last_good  (last_good),
      .clamp_force(clamp_force),
      .eng_wr     (eng_wr),
      .cmd        (cmd)
  );

  // ==========================================================================
  // Registers
  // ==========================================================================

  chg_iqc_regs #(
      .CFG       (CFG),
      .ctrl_t    (chg_iqc_ctrl_t),
      .beat_t    (chg_iqc_beat_t),
      .out_t     (chg_iqc_out_t),
      .snap_t    (chg_iqc_snap_t),
      .bank_t    (chg_iqc_bank_t),
      .econst_t  (chg_iqc_econst_t),
      .clamp_t   (chg_iqc_clamp_t),
      .field_wr_t(chg_iqc_field_wr_t),
      .figures_t (chg_iqc_figures_t),
      .decision_t(chg_iqc_decision_t)
  ) u_regs (
      .clk           (clk),
      .rst_n         (core_rst_n),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pprot         (pprot),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .irq           (irq),
      .ctrl          (ctrl),
      .commit        (commit),
      .restart       (restart),
      .sw_wr         (sw_wr),
      .blk_cfg       (blk_cfg),
      .win_cfg       (win_cfg),
      .seq_busy      (seq_busy),
      .aborted       (aborted),
      .swap_load     (swap_load),
      .swap_pending  (swap_pending),
      .commit_pending(commit_pending),
      .gear          (gear),
      .armed         (armed),
      .bad_run       (bad_run),
      .beat          (beat),
      .out           (out),
      .figures       (figures),
      .decision      (decision),
      .done          (done),
      .snap          (snap),
      .active        (active),
      .active_e      (active_e),
      .shadow        (shadow),
      .last_good     (last_good),
      .clamp_force   (clamp_force)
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
  logic check_engine_owns;

  // The checks start at the first edge that sees the reset input low,
  // because a random start state holds no reset values before that edge.
  /* verilator lint_off PROCASSINIT */
  logic check_reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  assign check_off         = !core_rst_n || !check_reset_seen;
  assign check_reset_low   = !rst_n;
  assign check_engine_owns = blk_cfg.enabled || seq_enabled;

  always @(posedge clk) begin
    if (check_reset_low) begin
      check_reset_seen <= 1'b1;
    end
  end

  assign check_quiet = !pready && !pslverr && (prdata == '0) && !irq && !m_axis_tvalid
      && (m_axis_tdata == '0) && (m_axis_tuser == '0);

  default clocking @(posedge clk);
  endclocking

  // reset
  a_quiet_in_reset :
  assert property (check_reset_seen && check_off |-> check_quiet)
  else $error("chg_iqc: output active in reset");

  a_no_apb_transfer_in_reset :
  assert property (check_reset_seen && check_off |=> !pready)
  else $error("chg_iqc: APB transfer accepted in reset");

  a_no_beat_taken_in_reset :
  assert property (check_reset_seen && check_off |-> ##(LATENCY) !m_axis_tvalid)
  else $error("chg_iqc: input beat accepted in reset");

  // streams
  // The reset in the antecedent is the sampled one: a beat presented in the
  // cycle that ends the reset is not taken, although disable iff already
  // sees the block out of reset at that edge.
  a_latency :
  assert property (disable iff (check_off)
    core_rst_n && s_axis_tvalid |-> ##(LATENCY) m_axis_tvalid)
  else $error("chg_iqc: input beat not on the output after the latency");

  a_idle_latency :
  assert property (disable iff (check_off) !s_axis_tvalid |-> ##(LATENCY) !m_axis_tvalid)
  else $error("chg_iqc: output beat without an input beat");

  a_idle_output_zero :
  assert property (disable iff (check_off)
    !m_axis_tvalid |-> m_axis_tdata == '0 && m_axis_tuser == '0)
  else $error("chg_iqc: idle output beat with data or user bits");

  // ownership of the shadow bank
  a_commit_when_software_owns :
  assert property (disable iff (check_off) commit |-> !check_engine_owns && !swap_pending)
  else $error("chg_iqc: commit accepted while the engine owns the shadow bank");

  a_write_when_software_owns :
  assert property (disable iff (check_off) sw_wr.valid |-> !check_engine_owns && !swap_pending)
  else $error("chg_iqc: shadow write accepted while the engine owns the shadow bank");

  a_no_meeting_writes :
  assert property (disable iff (check_off) !(sw_wr.valid && eng_wr.valid))
  else $error("chg_iqc: software and engine write the shadow bank in one cycle");

  // per-block sequence
  a_done_in_sequence :
  assert property (disable iff (check_off) done |-> seq_busy)
  else $error("chg_iqc: block results outside the sequence");

  a_commit_pending_swap :
  assert property (disable iff (check_off) commit_pending |-> swap_pending)
  else $error("chg_iqc: pending commit without a pending swap");

  // offsets written by the running sequence
  localparam int FIELD_W = field_bits(CFG);

  logic        [           1:0] check_written;
  logic signed [CFG.coef_w-1:0] check_d_i;
  logic signed [CFG.coef_w-1:0] check_d_q;
  logic                         check_revert_loaded;

  always @(posedge clk) begin
    if (!core_rst_n || cmd.valid) begin
      check_written <= '0;
    end else if (eng_wr.valid && eng_wr.field == FIELD_W'(0)) begin
      check_written[0] <= 1'b1;
      check_d_i        <= eng_wr.value;
    end else if (eng_wr.valid && eng_wr.field == FIELD_W'(1)) begin
      check_written[1] <= 1'b1;
      check_d_q        <= eng_wr.value;
    end
  end

  assign check_revert_loaded = (shadow.w == last_good.w) && (shadow.d_i == check_d_i)
      && (shadow.d_q == check_d_q);

  // revert
  a_revert_offsets_written :
  assert property (disable iff (check_off) cmd.valid && cmd.revert |-> check_written == 2'b11)
  else $error("chg_iqc: revert without new offsets from its sequence");

  a_revert_shadow :
  assert property (disable iff (check_off) cmd.valid && cmd.revert |=> check_revert_loaded)
  else $error("chg_iqc: revert did not load the last-good taps and the new offsets");
`endif

endmodule
