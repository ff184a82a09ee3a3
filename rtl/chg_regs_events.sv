// ============================================================================
// chg_regs_events.sv : verdict, counters and interrupt causes
// ============================================================================

module chg_regs_events #(
    parameter chg_pkg::chg_cfg_t CFG        = chg_pkg::CFG_DEFAULT,
    parameter type               verdict_t  = logic,
    parameter type               decision_t = logic
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    // events
    input  verdict_t                                                  verdict,
    input  decision_t                                                 decision,
    input  logic                                                      swap_done,
    input  logic                                                      commit_done,
    input  logic                                                      gear_change,
    input  logic                                                      ovr_event,
    input  logic                                                      gap_event,
    input  logic                                                      out_valid,
    input  logic      [            CFG.lanes-1:0]                     out_sat,
    // software actions
    input  logic                                                      clear_counters,
    input  logic      [  chg_pkg::NUM_CAUSES-1:0]                     irq_clear,
    // register contents
    output logic      [       chg_pkg::REG_W-1:0]                     verdict_word,
    output logic      [       chg_pkg::REG_W-1:0]                     metric_word,
    output logic      [chg_pkg::NUM_COUNTERS-1:0][chg_pkg::REG_W-1:0] counters,
    output logic      [  chg_pkg::NUM_CAUSES-1:0]                     irq_status
);

  import chg_pkg::*;

  // ==========================================================================
  // Layout
  // ==========================================================================

  localparam int METRIC_W = metric_w(CFG);

  // VERDICT fields
  localparam int VERDICT_REASONS_LSB = 0;
  localparam int VERDICT_QUALIFIED = 6;
  localparam int VERDICT_B_FREEZE = 7;
  localparam int VERDICT_S_FREEZE = 8;
  localparam int VERDICT_GOOD = 9;
  localparam int VERDICT_REVERT = 10;
  localparam int VERDICT_VALID = 11;
  localparam int VERDICT_B_ALT_HOLD = 12;

  // counter order
  localparam int COUNT_BLOCKS = 0;
  localparam int COUNT_UPDATES = 1;
  localparam int COUNT_REVERTS = 2;
  localparam int COUNT_FROZEN = 3;  // first of NUM_REASONS
  localparam int COUNT_B_FROZEN = 9;
  localparam int COUNT_STREAM_GAPS = 10;
  localparam int COUNT_SAT_WORDS = 11;

  // fields that only other units use
  logic unused_fields;

  assign unused_fields = ^{verdict.shift_g, verdict.shift_s, verdict.shift_b};

  // ==========================================================================
  // Verdict and metric
  // ==========================================================================

  logic                   verdict_qualified_q;
  logic [NUM_REASONS-1:0] verdict_reasons_q;
  logic                   verdict_b_freeze_q;
  logic                   verdict_s_freeze_q;
  logic                   verdict_alt_hold_q;

  logic [NUM_REASONS-1:0] shown_reasons_q;
  logic                   shown_qualified_q;
  logic                   shown_b_freeze_q;
  logic                   shown_s_freeze_q;
  logic                   shown_alt_hold_q;
  logic                   shown_good_q;
  logic                   shown_revert_q;
  logic                   shown_valid_q;
  logic [      REG_W-1:0] metric_q;
  logic [      REG_W-1:0] metric_clipped;

  // metric saturated to one word
  if (METRIC_W > REG_W) begin : g_metric_saturate
    assign metric_clipped = |decision.metric[METRIC_W-1:REG_W] ? '1 : decision.metric[REG_W-1:0];
  end else begin : g_metric_extend
    assign metric_clipped = REG_W'(decision.metric);
  end

  // latest verdict
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_qualified_q <= 1'b0;
      verdict_reasons_q   <= '0;
      verdict_b_freeze_q  <= 1'b0;
      verdict_s_freeze_q  <= 1'b0;
      verdict_alt_hold_q  <= 1'b0;
    end else if (verdict.valid) begin
      verdict_qualified_q <= verdict.qualified;
      verdict_reasons_q   <= verdict.reasons;
      verdict_b_freeze_q  <= verdict.b_freeze;
      verdict_s_freeze_q  <= verdict.s_freeze;
      verdict_alt_hold_q  <= verdict.b_alt_hold;
    end
  end

  // decided block
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shown_reasons_q   <= '0;
      shown_qualified_q <= 1'b0;
      shown_b_freeze_q  <= 1'b0;
      shown_s_freeze_q  <= 1'b0;
      shown_alt_hold_q  <= 1'b0;
      shown_good_q      <= 1'b0;
      shown_revert_q    <= 1'b0;
      shown_valid_q     <= 1'b0;
      metric_q          <= '0;
    end else if (decision.valid) begin
      shown_reasons_q   <= verdict_reasons_q;
      shown_qualified_q <= verdict_qualified_q;
      shown_b_freeze_q  <= verdict_b_freeze_q;
      shown_s_freeze_q  <= verdict_s_freeze_q;
      shown_alt_hold_q  <= verdict_alt_hold_q;
      shown_good_q      <= decision.good;
      shown_revert_q    <= decision.revert;
      shown_valid_q     <= 1'b1;
      metric_q          <= metric_clipped;
    end
  end

  always_comb begin
    verdict_word = '0;
    verdict_word[VERDICT_REASONS_LSB+:NUM_REASONS] = shown_reasons_q;
    verdict_word[VERDICT_QUALIFIED] = shown_qualified_q;
    verdict_word[VERDICT_B_FREEZE] = shown_b_freeze_q;
    verdict_word[VERDICT_S_FREEZE] = shown_s_freeze_q;
    verdict_word[VERDICT_B_ALT_HOLD] = shown_alt_hold_q;
    verdict_word[VERDICT_GOOD] = shown_good_q;
    verdict_word[VERDICT_REVERT] = shown_revert_q;
    verdict_word[VERDICT_VALID] = shown_valid_q;
  end

  assign metric_word = metric_q;

  // ==========================================================================
  // Counters
  // ==========================================================================

  logic [NUM_COUNTERS-1:0] count_event;
  logic                    sat_word;

  assign sat_word = out_valid && |out_sat;

  always_comb begin
    count_event = '0;
    count_event[COUNT_BLOCKS] = decision.valid;
    count_event[COUNT_UPDATES] = decision.valid && decision.qualified && !decision.revert;
    count_event[COUNT_REVERTS] = decision.valid && decision.revert;
    for (int reason = 0; reason < NUM_REASONS; reason++) begin
      count_event[COUNT_FROZEN+reason] = decision.valid && verdict_reasons_q[reason];
    end
    count_event[COUNT_B_FROZEN] = decision.valid && decision.qualified && verdict_b_freeze_q;
    count_event[COUNT_STREAM_GAPS] = gap_event;
    count_event[COUNT_SAT_WORDS] = sat_word;
  end

  // saturating, clear wins
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counters <= '0;
    end else begin
      for (int index = 0; index < NUM_COUNTERS; index++) begin
        if (clear_counters) begin
          counters[index] <= '0;
        end else if (count_event[index] && !(&counters[index])) begin
          counters[index] <= counters[index] + REG_W'(1);
        end
      end
    end
  end

  // ==========================================================================
  // Interrupt causes
  // ==========================================================================

  logic [NUM_CAUSES-1:0] cause;

  always_comb begin
    cause = '0;
    cause[CAUSE_BLOCK_DONE] = decision.valid;
    cause[CAUSE_SWAP] = swap_done;
    cause[CAUSE_COMMIT_DONE] = commit_done;
    cause[CAUSE_GEAR_CHANGE] = gear_change;
    cause[CAUSE_FREEZE] = decision.valid && !decision.qualified;
    cause[CAUSE_REVERT] = decision.valid && decision.revert;
    cause[CAUSE_OVERRANGE] = ovr_event;
    cause[CAUSE_STREAM_GAP] = gap_event;
    cause[CAUSE_OUT_SAT] = sat_word;
  end

  // a cause wins over its clear
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status <= '0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | cause;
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
  logic [NUM_COUNTERS-1:0][REG_W-1:0] counters_past;
  logic [NUM_COUNTERS-1:0]            counting;

  always_ff @(posedge clk) begin
    counters_past <= counters;
  end

  for (genvar index = 0; index < NUM_COUNTERS; index++) begin : g_counter_checks
    assign counting[index] = !clear_counters && count_event[index] && !(&counters[index]);

    assert property (@(posedge clk) disable iff (check_off)
      !clear_counters |=> counters[index] >= counters_past[index])
    else $error("chg_regs_events: counter %0d went down without a clear", index);

    assert property (@(posedge clk) disable iff (check_off) clear_counters |=> counters[index] == '0)
    else $error("chg_regs_events: counter %0d not cleared", index);

    assert property (@(posedge clk) disable iff (check_off)
      counting[index] |=> counters[index] == counters_past[index] + 1'b1)
    else $error("chg_regs_events: counter %0d missed an event", index);
  end

  for (genvar bit_index = 0; bit_index < NUM_CAUSES; bit_index++) begin : g_cause_checks
    assert property (@(posedge clk) disable iff (check_off) cause[bit_index] |=> irq_status[bit_index])
    else $error("chg_regs_events: cause %0d lost", bit_index);

    assert property (@(posedge clk) disable iff (check_off)
      !cause[bit_index] && !irq_status[bit_index] |=> !irq_status[bit_index])
    else $error("chg_regs_events: cause %0d set without an event", bit_index);
  end

  assert property (@(posedge clk) disable iff (check_off)
    decision.valid |=> verdict_word[VERDICT_VALID])
  else $error("chg_regs_events: decided block not shown");

  assert property (@(posedge clk) disable iff (check_off) decision.valid |-> !verdict.valid)
  else $error("chg_regs_events: verdict and decision in one cycle");
`endif

endmodule
