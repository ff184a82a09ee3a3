// ============================================================================
// chg_iqc_regs.sv : I/Q corrector APB4 register file and interrupt
// ============================================================================

module chg_iqc_regs #(
    parameter chg_iqc_pkg::chg_iqc_cfg_t CFG        = chg_iqc_pkg::CFG_SELECTED,
    parameter type                       ctrl_t     = logic,
    parameter type                       beat_t     = logic,
    parameter type                       out_t      = logic,
    parameter type                       snap_t     = logic,
    parameter type                       bank_t     = logic,
    parameter type                       econst_t   = logic,
    parameter type                       clamp_t    = logic,
    parameter type                       field_wr_t = logic,
    parameter type                       figures_t  = logic,
    parameter type                       decision_t = logic
) (
    input logic clk,
    input logic rst_n,
    // APB4 slave
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [chg_iqc_pkg::APB_ADDR_W-1:0] paddr,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic [2:0] pprot,
    output logic [31:0] prdata,
    output logic pready,
    output logic pslverr,
    output logic irq,
    // settings and requests
    output ctrl_t ctrl,
    output logic commit,  // accepted, this cycle
    output logic restart,  // accepted, this cycle
    output field_wr_t sw_wr,  // accepted shadow write, this cycle
    // block state
    input chg_iqc_pkg::blk_cfg_t blk_cfg,
    input chg_iqc_pkg::blk_cfg_t win_cfg,
    input logic seq_busy,
    input logic aborted,
    input logic swap_load,
    input logic swap_pending,
    input logic commit_pending,
    input logic gear,
    input logic armed,
    input logic [3:0] bad_run,
    // events and figures
    input beat_t beat,  // R0, overrange
    input out_t out,  // R6, saturation
    input figures_t figures,
    input decision_t decision,
    input logic done,
    // readback
    input snap_t snap,
    input bank_t active,
    input econst_t active_e,
    input bank_t shadow,
    input bank_t last_good,
    input clamp_t clamp_force
);

  import chg_iqc_pkg::*;
  import chg_iqc_regs_pkg::*;

  // ==========================================================================
  // Widths and resets
  // ==========================================================================

  localparam int SAMPLES = CFG.samples;
  localparam int COEF_W = CFG.coef_w;
  localparam int FIELD_BITS = field_bits(CFG);
  localparam int Q_LIMIT = CFG.coef_w - 2;

  localparam logic signed [COEF_W-1:0] COEF_MIN = {1'b1, {(COEF_W - 1) {1'b0}}};
  localparam logic signed [COEF_W-1:0] COEF_MAX = {1'b0, {(COEF_W - 1) {1'b1}}};

  function automatic clamp_t full_range();
    clamp_t clamp;
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      clamp[cls].min = COEF_MIN;
      clamp[cls].max = COEF_MAX;
    end
    return clamp;
  endfunction

  localparam clamp_t CLAMP_RESET = full_range();
  localparam gear_cfg_t GEAR_ACQ_RESET = gear_reset(CFG, 1'b0);
  localparam gear_cfg_t GEAR_TRK_RESET = gear_reset(CFG, 1'b1);
  localparam qual_cfg_t QUAL_RESET = qual_reset(CFG);

  function automatic logic [SHIFT_W-1:0] block_log2_limit(logic [SHIFT_W-1:0] value);
    if (value < SHIFT_W'(BLOCK_LOG2_MIN)) return SHIFT_W'(BLOCK_LOG2_MIN);
    if (value > SHIFT_W'(BLOCK_LOG2_MAX)) return SHIFT_W'(BLOCK_LOG2_MAX);
    return value;
  endfunction

  function automatic logic [Q_W-1:0] q_written(logic [Q_W-1:0] value);
    return (value > Q_W'(Q_LIMIT)) ? Q_W'(Q_LIMIT) : value;
  endfunction

  // ==========================================================================
  // Address decode
  // ==========================================================================

  decode_t decode_q;

  chg_iqc_regs_decode #(
      .CFG(CFG)
  ) u_decode (
      .clk     (clk),
      .paddr   (paddr),
      .decode_q(decode_q)
  );

  // ==========================================================================
  // Access and errors
  // ==========================================================================

  logic             pready_q;
  logic [REG_W-1:0] prdata_q;
  logic             refused_q;
  logic             guarded_q;
  logic             commit_q;
  logic             clamp_inverted;
  logic             access_first;
  logic             engine_owns;
  logic             shadow_locked;
  logic             fault;
  logic             write_ok;
  logic [REG_W-1:0] read_data;

  assign access_first = psel && penable && !pready_q;

  // The enable of the block whose sequence runs is taken from the current
  // block in the sequence's first cycle, because the snapshot's settings
  // arrive only SNAP_DELAY cycles later and no later block can start sooner.
  logic seq_busy_q;
  logic seq_start;
  logic seq_enabled_q;
  logic seq_enabled;

  assign seq_start   = seq_busy && !seq_busy_q;
  assign seq_enabled = seq_start ? blk_cfg.enabled : seq_enabled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_busy_q    <= 1'b0;
      seq_enabled_q <= 1'b0;
    end else begin
      seq_busy_q    <= seq_busy;
      seq_enabled_q <= seq_enabled;
    end
  end

  assign engine_owns   = blk_cfg.enabled || (seq_busy && seq_enabled);
  assign shadow_locked = engine_owns || swap_pending;

  // The bus holds its request through the access phase, so the part of the
  // error that depends on the request alone is registered from the first
  // cycle. The ownership part is taken in the completing cycle, which keeps
  // pslverr free of any path from the bus inputs.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refused_q <= 1'b0;
      guarded_q <= 1'b0;
      commit_q  <= 1'b0;
    end else begin
      refused_q <= decode_q.sel == SEL_NONE || (pwrite && (!decode_q.writable || pstrb != 4'hF));
      guarded_q <= pwrite && (decode_q.sel inside {SEL_BANK_SHADOW, SEL_CLAMP} ||
                              (decode_q.sel == SEL_CTRL && pwdata[CTRL_COMMIT]));
      commit_q <= pwrite && decode_q.sel == SEL_CTRL && pwdata[CTRL_COMMIT];
    end
  end

  assign fault    = refused_q || (guarded_q && shadow_locked) || (commit_q && clamp_inverted);
  assign write_ok = pready_q && psel && penable && pwrite && !fault;

  // read data from the first access cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready_q <= 1'b0;
      prdata_q <= '0;
    end else begin
      pready_q <= access_first;
      prdata_q <= (access_first && !pwrite) ? read_data : '0;
    end
  end

  assign pready  = pready_q;
  assign pslverr = pready_q && fault;
  assign prdata  = prdata_q;

  // ==========================================================================
  // Settings
  // ==========================================================================

  logic                       enable_q;
  logic                       magnitude_q;
  gear_cfg_t [           1:0] gear_q;
  qual_cfg_t                  qual_q;
  clamp_t                     clamp_q;
  logic      [NUM_CAUSES-1:0] irq_enable_q;
  logic      [    WORD_W-1:0] step_index;
  logic                       step_class;
  logic                       step_magnitude;
  step_cfg_t                  step_word;
  logic                       clamp_class;

  assign step_index     = decode_q.word - WORD_W'(GEAR_WORD_STEP);
  assign step_class     = step_index[STEP_INDEX_CLASS];
  assign step_magnitude = step_index[STEP_INDEX_MAGNITUDE];
  assign clamp_class    = decode_q.word[CLAMP_INDEX_CLASS];

  always_comb begin
    step_word.q_min  = q_written(pwdata[STEP_Q_MIN_LSB+:Q_W]);
    step_word.q_max  = q_written(pwdata[STEP_Q_MAX_LSB+:Q_W]);
    step_word.q_init = q_written(pwdata[STEP_Q_INIT_LSB+:Q_W]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q     <= 1'b0;
      magnitude_q  <= MAGNITUDE_RESET;
      gear_q[0]    <= GEAR_ACQ_RESET;
      gear_q[1]    <= GEAR_TRK_RESET;
      qual_q       <= QUAL_RESET;
      clamp_q      <= CLAMP_RESET;
      irq_enable_q <= '0;
    end else if (write_ok) begin
      unique case (decode_q.sel)
        SEL_CTRL: begin
          enable_q    <= pwdata[CTRL_ENABLE];
          magnitude_q <= pwdata[CTRL_MAGNITUDE];
        end
        SEL_IRQ_ENABLE: irq_enable_q <= pwdata[NUM_CAUSES-1:0];
        SEL_QUAL: begin
          qual_q.low_power      <= pwdata[QUAL_LOW_POWER_LSB+:$bits(qual_q.low_power)];
          qual_q.improper_shift <= pwdata[QUAL_IMPROPER_SHIFT_LSB+:$bits(qual_q.improper_shift)];
          qual_q.revert_count   <= pwdata[QUAL_REVERT_COUNT_LSB+:$bits(qual_q.revert_count)];
          qual_q.acq_updates    <= pwdata[QUAL_ACQ_UPDATES_LSB+:$bits(qual_q.acq_updates)];
        end
        SEL_CLIP_LIMIT: qual_q.clip_limit <= pwdata[COUNT_W-1:0];
        SEL_GEAR: begin
          unique case (decode_q.word)
            WORD_W'(GEAR_WORD_BLOCK): begin
              gear_q[decode_q.gear].block_log2 <= block_log2_limit(
                  pwdata[GEAR_BLOCK_LOG2_LSB+:SHIFT_W]
              );
              gear_q[decode_q.gear].up_run <= pwdata[GEAR_UP_RUN_LSB+:RUN_W];
              gear_q[decode_q.gear].leak_shift <= pwdata[GEAR_LEAK_SHIFT_LSB+:SHIFT_W];
            end
            WORD_W'(GEAR_WORD_GOOD): gear_q[decode_q.gear].good_bound <= pwdata[BOUND_W-1:0];
            WORD_W'(GEAR_WORD_BAD):  gear_q[decode_q.gear].bad_bound <= pwdata[BOUND_W-1:0];
            default: begin
              if (step_magnitude) begin
                gear_q[decode_q.gear].mag_step[step_class] <= step_word;
              end else begin
                gear_q[decode_q.gear].sign_step[step_class] <= step_word;
              end
            end
          endcase
        end
        SEL_CLAMP: begin
          // Whole entries are written, because the formatter cannot parse a
          // nonblocking write to a member named min or max.
          if (decode_q.word[CLAMP_INDEX_MAX]) begin
            clamp_q[clamp_class] <= '{min: clamp_q[clamp_class].min, max: pwdata[COEF_W-1:0]};
          end else begin
            clamp_q[clamp_class] <= '{min: pwdata[COEF_W-1:0], max: clamp_q[clamp_class].max};
          end
        end
        default:        ;
      endcase
    end
  end

  always_comb begin
    ctrl           = '0;
    ctrl.enable    = enable_q;
    ctrl.magnitude = magnitude_q;
    ctrl.gear      = gear_q;
    ctrl.qual      = qual_q;
    ctrl.clamp     = clamp_q;
  end

  // staged minimum above its maximum
  always_comb begin
    clamp_inverted = 1'b0;
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      if ($signed(clamp_q[cls].min) > $signed(clamp_q[cls].max)) clamp_inverted = 1'b1;
    end
  end

  // ==========================================================================
  // Software requests
  // ==========================================================================

  logic                  clear_counters;
  logic [NUM_CAUSES-1:0] irq_clear;
  logic [   SAMPLES-1:0] ovr_clear;
  logic                  ctrl_write;

  assign ctrl_write = write_ok && decode_q.sel == SEL_CTRL;

  assign commit = ctrl_write && pwdata[CTRL_COMMIT];
  assign restart = ctrl_write && pwdata[CTRL_RESTART];
  assign clear_counters = ctrl_write && pwdata[CTRL_CLEAR_COUNTERS];

  assign irq_clear = (write_ok && decode_q.sel == SEL_IRQ_STATUS) ? pwdata[NUM_CAUSES-1:0] : '0;
  assign ovr_clear = (write_ok && decode_q.sel == SEL_OVR_STICKY) ? pwdata[SAMPLES-1:0] : '0;

  always_comb begin
    sw_wr       = '0;
    sw_wr.valid = write_ok && decode_q.sel == SEL_BANK_SHADOW;
    sw_wr.field = decode_q.word[FIELD_BITS-1:0];
    sw_wr.value = pwdata[COEF_W-1:0];
  end

  // ==========================================================================
  // Events, counters and interrupt
  // ==========================================================================

  logic [       REG_W-1:0]            verdict_word;
  logic [       REG_W-1:0]            metric_word;
  logic [NUM_COUNTERS-1:0][REG_W-1:0] counters;
  logic [  NUM_CAUSES-1:0]            irq_status;
  logic [     SAMPLES-1:0]            ovr_sticky;

  chg_iqc_regs_events #(
      .CFG       (CFG),
      .beat_t    (beat_t),
      .out_t     (out_t),
      .figures_t (figures_t),
      .decision_t(decision_t)
  ) u_events (
      .clk           (clk),
      .rst_n         (rst_n),
      .beat          (beat),
      .out           (out),
      .figures       (figures),
      .decision      (decision),
      .done          (done),
      .swap_load     (swap_load),
      .aborted       (aborted),
      .clear_counters(clear_counters),
      .irq_clear     (irq_clear),
      .ovr_clear     (ovr_clear),
      .verdict_word  (verdict_word),
      .metric_word   (metric_word),
      .counters      (counters),
      .irq_status    (irq_status),
      .ovr_sticky    (ovr_sticky)
  );

  assign irq = |(irq_status & irq_enable_q);

  // ==========================================================================
  // Read data
  // ==========================================================================

  logic [REG_W-1:0] status_word;

  always_comb begin
    status_word                                     = '0;
    status_word[STATUS_ENGINE_OWNS]                 = engine_owns;
    status_word[STATUS_SWAP_PENDING]                = swap_pending;
    status_word[STATUS_COMMIT_PENDING]              = commit_pending;
    status_word[STATUS_GEAR]                        = gear;
    status_word[STATUS_ARMED]                       = armed;
    status_word[STATUS_BLOCK_ENABLED]               = blk_cfg.enabled;
    status_word[STATUS_SEQ_BUSY]                    = seq_busy;
    status_word[STATUS_BAD_RUN_LSB+:$bits(bad_run)] = bad_run;
    status_word[STATUS_BLOCK_LOG2_LSB+:SHIFT_W]     = blk_cfg.gears[blk_cfg.gear].block_log2;
  end

  chg_iqc_regs_read #(
      .CFG     (CFG),
      .ctrl_t  (ctrl_t),
      .snap_t  (snap_t),
      .bank_t  (bank_t),
      .econst_t(econst_t),
      .clamp_t (clamp_t)
  ) u_read (
      .decode_q    (decode_q),
      .ctrl        (ctrl),
      .irq_enable  (irq_enable_q),
      .status_word (status_word),
      .win_cfg     (win_cfg),
      .snap        (snap),
      .active      (active),
      .active_e    (active_e),
      .shadow      (shadow),
      .last_good   (last_good),
      .clamp_force (clamp_force),
      .ovr_sticky  (ovr_sticky),
      .verdict_word(verdict_word),
      .metric_word (metric_word),
      .counters    (counters),
      .irq_status  (irq_status),
      .read_data   (read_data)
  );

  // pprot, the samples and tags of the beats, and the block settings that
  // only the input unit and the sequence read
  logic unused_inputs;

  assign unused_inputs = ^{pprot, beat, out, blk_cfg, win_cfg};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // The Verilator lint takes a reset named in a property as a synchronous use
  // of it, so the checks read a copy.
  logic check_off;
  logic check_reset_low;

  assign check_off       = !rst_n;
  assign check_reset_low = !rst_n;

  // The reset check starts at the first edge that sees the reset low, because
  // a random start state holds no reset values before that edge.
  /* verilator lint_off PROCASSINIT */
  logic check_reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) begin
    if (check_reset_low) begin
      check_reset_seen <= 1'b1;
    end
  end

  logic check_settings_legal;

  always_comb begin
    check_settings_legal = 1'b1;
    for (int index = 0; index < 2; index++) begin
      if (gear_q[index].block_log2 < SHIFT_W'(BLOCK_LOG2_MIN)) check_settings_legal = 1'b0;
      if (gear_q[index].block_log2 > SHIFT_W'(BLOCK_LOG2_MAX)) check_settings_legal = 1'b0;
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        if (gear_q[index].sign_step[cls].q_min > Q_W'(Q_LIMIT) ||
            gear_q[index].sign_step[cls].q_max > Q_W'(Q_LIMIT) ||
            gear_q[index].sign_step[cls].q_init > Q_W'(Q_LIMIT) ||
            gear_q[index].mag_step[cls].q_min > Q_W'(Q_LIMIT) ||
            gear_q[index].mag_step[cls].q_max > Q_W'(Q_LIMIT) ||
            gear_q[index].mag_step[cls].q_init > Q_W'(Q_LIMIT)) begin
          check_settings_legal = 1'b0;
        end
      end
    end
  end

  default clocking @(posedge clk);
  endclocking

  // reset
  a_quiet_in_reset :
  assert property (check_reset_seen && check_off |-> !pready && !pslverr && prdata == '0 && !irq)
  else $error("chg_iqc_regs: response or interrupt in reset");

  // APB4 protocol
  a_setup_before_access :
  assert property (disable iff (check_off) psel && penable |-> $past(psel))
  else $error("chg_iqc_regs: access phase without a setup phase");

  a_request_held :
  assert property (disable iff (check_off) psel && penable |-> $stable(paddr) && $stable(pwrite))
  else $error("chg_iqc_regs: address or direction changed within a transfer");

  a_write_data_held :
  assert property (disable iff (check_off) psel && penable && pwrite |-> $stable(
      pwdata
  ) && $stable(
      pstrb
  ))
  else $error("chg_iqc_regs: write data or strobes changed within a transfer");

  a_ready_in_access :
  assert property (disable iff (check_off) pready |-> psel && penable)
  else $error("chg_iqc_regs: pready outside an access phase");

  a_one_wait_state :
  assert property (disable iff (check_off) access_first |=> pready)
  else $error("chg_iqc_regs: access not completed in its second cycle");

  a_ready_one_cycle :
  assert property (disable iff (check_off) pready |=> !pready)
  else $error("chg_iqc_regs: pready held for two cycles");

  a_ready_after_wait :
  assert property (disable iff (check_off) pready |-> $past(access_first))
  else $error("chg_iqc_regs: pready without a wait state");

  a_error_with_ready :
  assert property (disable iff (check_off) pslverr |-> pready)
  else $error("chg_iqc_regs: pslverr outside a completing cycle");

  a_data_only_on_read :
  assert property (disable iff (check_off) !(pready && !pwrite) |-> prdata == '0)
  else $error("chg_iqc_regs: prdata outside a read response");

  // requests
  a_requests_accepted :
  assert property (disable iff (check_off)
    commit || restart || sw_wr.valid || clear_counters || |irq_clear || |ovr_clear
      |-> pready && pwrite && !pslverr && pstrb == 4'hF)
  else $error("chg_iqc_regs: request outside an accepted write");

  a_shadow_owned_by_software :
  assert property (disable iff (check_off) commit || sw_wr.valid |-> !engine_owns && !swap_pending)
  else $error("chg_iqc_regs: shadow bank changed while the engine owns it or a swap waits");

  a_commit_with_ordered_clamps :
  assert property (disable iff (check_off) commit |-> !clamp_inverted)
  else $error("chg_iqc_regs: commit with a staged minimum above its maximum");

  a_refused_ctrl_unchanged :
  assert property (disable iff (check_off) pready && pwrite && pslverr |=> $stable(
      ctrl
  ) && $stable(
      irq_enable_q
  ))
  else $error("chg_iqc_regs: refused write changed a setting");

  a_settings_legal :
  assert property (disable iff (check_off) check_settings_legal)
  else $error("chg_iqc_regs: block length or step bound outside its range");

  // Once the snapshot has landed, its settings name the same block.
  localparam int CHECK_AGE_W = $clog2(SNAP_DELAY + 1);

  logic [CHECK_AGE_W-1:0] check_seq_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_seq_age <= '0;
    end else if (!seq_busy) begin
      check_seq_age <= '0;
    end else if (check_seq_age != CHECK_AGE_W'(SNAP_DELAY)) begin
      check_seq_age <= check_seq_age + CHECK_AGE_W'(1);
    end
  end

  a_sequence_enable_known :
  assert property (disable iff (check_off)
    seq_busy && check_seq_age >= CHECK_AGE_W'(SNAP_DELAY - 1) |-> seq_enabled == win_cfg.enabled)
  else $error("chg_iqc_regs: sequence enable differs from the snapshot's block");

  a_irq_follows_causes :
  assert property (disable iff (check_off) irq == |(irq_status & irq_enable_q))
  else $error("chg_iqc_regs: irq does not follow the enabled causes");
`endif

endmodule
