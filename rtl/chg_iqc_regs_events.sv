// ============================================================================
// chg_iqc_regs_events.sv : I/Q corrector verdict, counters and causes
// ============================================================================

module chg_iqc_regs_events #(
    parameter chg_iqc_pkg::chg_iqc_cfg_t CFG        = chg_iqc_pkg::CFG_SELECTED,
    parameter type                       beat_t     = logic,
    parameter type                       out_t      = logic,
    parameter type                       figures_t  = logic,
    parameter type                       decision_t = logic
) (
    input  logic                                                              clk,
    input  logic                                                              rst_n,
    // events
    input  beat_t                                                             beat,
    input  out_t                                                              out,
    input  figures_t                                                          figures,
    input  decision_t                                                         decision,
    input  logic                                                              done,
    input  logic                                                              swap_load,
    input  logic                                                              aborted,
    // software actions
    input  logic                                                              clear_counters,
    input  logic      [  chg_iqc_pkg::NUM_CAUSES-1:0]                         irq_clear,
    input  logic      [              CFG.samples-1:0]                         ovr_clear,
    // register contents
    output logic      [       chg_iqc_pkg::REG_W-1:0]                         verdict_word,
    output logic      [       chg_iqc_pkg::REG_W-1:0]                         metric_word,
    output logic      [chg_iqc_pkg::NUM_COUNTERS-1:0][chg_iqc_pkg::REG_W-1:0] counters,
    output logic      [  chg_iqc_pkg::NUM_CAUSES-1:0]                         irq_status,
    output logic      [              CFG.samples-1:0]                         ovr_sticky
);

  import chg_iqc_pkg::*;
  import chg_iqc_regs_pkg::*;

  localparam int SAMPLES = CFG.samples;
  localparam int STEP_W = $clog2(SAMPLES + 1);

  function automatic logic [STEP_W-1:0] ones(logic [SAMPLES-1:0] bits);
    logic [STEP_W-1:0] total;
    total = '0;
    for (int sample = 0; sample < SAMPLES; sample ++) begin
      total += STEP_W'(bits[sample]);
    end
    return total;
  endfunction

  // ==========================================================================
  // Verdict and metric
  // ==========================================================================

  logic [NUM_REASONS-1:0] figures_reasons_q;
  logic [    BOUND_W-1:0] figures_metric_q;

  logic [NUM_REASONS-1:0] shown_reasons_q;
  logic                   shown_taps_q;
  logic                   shown_offsets_q;
  logic                   shown_good_q;
  logic                   shown_revert_q;
  logic                   shown_gear_q;
  logic                   shown_done_q;
  logic [    BOUND_W-1:0] metric_q;

  // figures of the running sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      figures_reasons_q <= '0;
      figures_metric_q  <= '0;
    end else if (figures.valid) begin
      figures_reasons_q <= figures.reasons;
      figures_metric_q  <= figures.metric;
    end
  end

  // last ended block
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shown_reasons_q <= '0;
      shown_taps_q    <= 1'b0;
      shown_offsets_q <= 1'b0;
      shown_good_q    <= 1'b0;
      shown_revert_q  <= 1'b0;
      shown_gear_q    <= 1'b0;
      shown_done_q    <= 1'b0;
      metric_q        <= '0;
    end else if (done) begin
      shown_reasons_q <= figures_reasons_q;
      shown_taps_q    <= decision.taps;
      shown_offsets_q <= decision.offsets;
      shown_good_q    <= decision.good;
      shown_revert_q  <= decision.revert;
      shown_gear_q    <= decision.gear;
      shown_done_q    <= 1'b1;
      metric_q        <= figures_metric_q;
    end
  end

  always_comb begin
    verdict_word                                   = '0;
    verdict_word[VERDICT_REASONS_LSB+:NUM_REASONS] = shown_reasons_q;
    verdict_word[VERDICT_TAPS_MOVED]               = shown_taps_q;
    verdict_word[VERDICT_OFFSETS_MOVED]            = shown_offsets_q;
    verdict_word[VERDICT_GOOD]                     = shown_good_q;
    verdict_word[VERDICT_REVERT]                   = shown_revert_q;
    verdict_word[VERDICT_GEAR]                     = shown_gear_q;
    verdict_word[VERDICT_DONE]                     = shown_done_q;
  end

  assign metric_word = REG_W'(metric_q);

  // ==========================================================================
  // Counters
  // ==========================================================================

  logic [NUM_COUNTERS-1:0][STEP_W-1:0] count_step;
  logic [     SAMPLES-1:0]             beat_ovr;

  assign beat_ovr = beat.valid ? beat.ovr : '0;

  // samples and tags, read by other units
  logic unused_stream;

  assign unused_stream = ^{beat, out};

  always_comb begin
    count_step                       = '0;
    count_step[COUNT_BLOCKS]         = STEP_W'(done);
    count_step[COUNT_TAP_UPDATES]    = STEP_W'(done && decision.taps);
    count_step[COUNT_OFFSET_UPDATES] = STEP_W'(done && decision.offsets && !decision.taps);
    count_step[COUNT_DISABLED]       = STEP_W'(done && figures_reasons_q[REASON_DISABLED]);
    count_step[COUNT_LOW_POWER]      = STEP_W'(done && figures_reasons_q[REASON_LOW_POWER]);
    count_step[COUNT_CLIPPING]       = STEP_W'(done && figures_reasons_q[REASON_CLIPPING]);
    count_step[COUNT_IMPROPER]       = STEP_W'(done && figures_reasons_q[REASON_IMPROPER]);
    count_step[COUNT_ABORTED]        = STEP_W'(aborted);
    count_step[COUNT_GOOD]           = STEP_W'(done && decision.good);
    count_step[COUNT_REVERTS]        = STEP_W'(done && decision.revert);
    count_step[COUNT_SWAPS]          = STEP_W'(swap_load);
    count_step[COUNT_OVERRANGE]      = ones(beat_ovr);
  end

  // wrapping, clear wins
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counters <= '0;
    end else begin
      for (int index = 0; index < NUM_COUNTERS; index++) begin
        if (clear_counters) begin
          counters[index] <= '0;
        end else begin
          counters[index] <= counters[index] + REG_W'(count_step[index]);
        end
      end
    end
  end

  // ==========================================================================
  // Interrupt causes and overrange
  // ==========================================================================

  logic [NUM_CAUSES-1:0] cause;
  logic                  freeze;

  assign freeze = figures_reasons_q[REASON_LOW_POWER] || figures_reasons_q[REASON_CLIPPING]
      || figures_reasons_q[REASON_IMPROPER];

  always_comb begin
    cause                   = '0;
    cause[CAUSE_BLOCK_DONE] = done;
    cause[CAUSE_SWAP]       = swap_load;
    cause[CAUSE_GEAR]       = done && (decision.new_gear != decision.gear);
    cause[CAUSE_FREEZE]     = done && freeze;
    cause[CAUSE_REVERT]     = done && decision.revert;
    cause[CAUSE_OVERRANGE]  = |beat_ovr;
    cause[CAUSE_SATURATION] = out.valid && |out.sat;
  end

  // a new cause wins over its clear
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status <= '0;
      ovr_sticky <= '0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | cause;
      ovr_sticky <= (ovr_sticky & ~ovr_clear) | beat_ovr;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // The Verilator lint takes a reset named in a property as a synchronous use
  // of it, so the checks read a copy.
  logic check_off;

  assign check_off = !rst_n;

  // Previous values are registered here because Verilator shares $past state
  // between the iterations of a generate loop.
  logic [NUM_COUNTERS-1:0][ REG_W-1:0] counters_past;
  logic [NUM_COUNTERS-1:0][STEP_W-1:0] count_step_past;

  always_ff @(posedge clk) begin
    counters_past   <= counters;
    count_step_past <= count_step;
  end

  for (genvar index = 0; index < NUM_COUNTERS; index++) begin : g_counter_checks
    a_counter_cleared :
    assert property (@(posedge clk) disable iff (check_off)
      clear_counters |=> counters[index] == '0)
    else $error("chg_iqc_regs_events: counter %0d not cleared", index);

    a_counter_counts :
    assert property (@(posedge clk) disable iff (check_off)
      !clear_counters |=> counters[index] == counters_past[index] + REG_W'(count_step_past[index]))
    else $error("chg_iqc_regs_events: counter %0d does not follow its events", index);
  end

  for (genvar bit_index = 0; bit_index < NUM_CAUSES; bit_index++) begin : g_cause_checks
    a_cause_sets :
    assert property (@(posedge clk) disable iff (check_off)
      cause[bit_index] |=> irq_status[bit_index])
    else $error("chg_iqc_regs_events: cause %0d lost", bit_index);

    a_cause_needed :
    assert property (@(posedge clk) disable iff (check_off)
      !cause[bit_index] && !irq_status[bit_index] |=> !irq_status[bit_index])
    else $error("chg_iqc_regs_events: cause %0d set without an event", bit_index);
  end

  a_overrange_sticky :
  assert property (@(posedge clk) disable iff (check_off) |beat_ovr |=> (ovr_sticky & $past(
      beat_ovr
  )) == $past(
      beat_ovr
  ))
  else $error("chg_iqc_regs_events: overrange not kept");

  a_done_decided :
  assert property (@(posedge clk) disable iff (check_off) done |-> decision.valid)
  else $error("chg_iqc_regs_events: block ended without a decision");

  a_figures_before_done :
  assert property (@(posedge clk) disable iff (check_off) !(figures.valid && done))
  else $error("chg_iqc_regs_events: figures and the end of the block in one cycle");

  a_done_shown :
  assert property (@(posedge clk) disable iff (check_off) done |=> verdict_word[VERDICT_DONE])
  else $error("chg_iqc_regs_events: ended block not shown");
`endif

endmodule
