// ============================================================================
// chg_error_qual.sv : qualifier and verdict of the error former
// ============================================================================

module chg_error_qual #(
    parameter chg_pkg::chg_cfg_t CFG       = chg_pkg::CFG_DEFAULT,
    parameter type               verdict_t = logic,
    parameter type               value_t   = logic,
    parameter type               sum_t     = logic,
    parameter type               raw_t     = logic
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    // settings and snapshot flags
    input  logic signed [                             5:0] low_power,
    input  logic        [            chg_pkg::SHIFT_W-1:0] degen_shift,
    input  logic        [            chg_pkg::SHIFT_W-1:0] coh_shift,
    input  logic        [            chg_pkg::SHIFT_W-1:0] mean_shift,
    input  logic        [            chg_pkg::COUNT_W-1:0] clip_limit,
    input  logic        [            chg_pkg::SHIFT_W-1:0] block_log2,
    input  logic                                           enabled,
    input  logic                                           aborted,
    input  logic        [            chg_pkg::COUNT_W-1:0] clip_count,
    // sequence steps
    input  logic                                           at_spread,
    input  logic                                           at_sums,
    input  logic                                           at_level,
    input  logic                                           at_coherent,
    input  logic                                           at_verdict,
    // pass 1 sums and figures
    input  value_t                                         p_value,
    input  sum_t                                           sum_power,
    input  sum_t                                           sum_lag,
    input  sum_t                                           sum_pw,
    input  sum_t                                           sum_lg,
    input  logic                                           alt_found,
    input  logic        [$clog2(chg_pkg::mean_w(CFG))-1:0] alt_top,
    input  raw_t                                           raw_max,
    input  raw_t                                           raw_min,
    input  logic                                           b_freeze,
    input  logic                                           s_freeze,
    input  logic                                           b_alt_hold,
    input  logic signed [       chg_pkg::STEP_SHIFT_W-1:0] shift_g,
    input  logic signed [       chg_pkg::STEP_SHIFT_W-1:0] shift_s,
    input  logic signed [       chg_pkg::STEP_SHIFT_W-1:0] shift_b,
    // figures and verdict
    output logic                                           p_positive,
    output logic        [      $clog2($bits(value_t))-1:0] p_top,
    output verdict_t                                       verdict
);

  localparam int LB = chg_pkg::lane_bits(CFG);
  localparam int POWER_W = chg_pkg::power_w(CFG);
  localparam int FRONT_W = $bits(value_t);
  localparam int SUM_W = $bits(sum_t);
  localparam int RAW_W = $bits(raw_t);
  localparam int DEGEN_W = SUM_W + 2;
  localparam int LEVEL_W = 10;
  localparam int P_POS_W = $clog2(FRONT_W);
  localparam int RAW_POWER_POS_W = $clog2(POWER_W);
  localparam int SPREAD_POS_W = $clog2(RAW_W);

  // ==========================================================================
  // Qualifier
  // ==========================================================================

  // leading ones
  logic [        POWER_W-1:0] p_raw;
  logic                       p_found;
  logic [        P_POS_W-1:0] p_position;
  logic                       raw_power_found;
  logic [RAW_POWER_POS_W-1:0] raw_power_position;
  logic                       spread_found;
  logic [   SPREAD_POS_W-1:0] spread_position;
  logic [          RAW_W-1:0] spread_q;

  assign p_raw = POWER_W'(sum_power >> LB);

  chg_lead_one #(
      .WIDTH(FRONT_W)
  ) u_power_lead (
      .value   (p_value),
      .found   (p_found),
      .position(p_position)
  );

  chg_lead_one #(
      .WIDTH(POWER_W)
  ) u_raw_power_lead (
      .value   (p_raw),
      .found   (raw_power_found),
      .position(raw_power_position)
  );

  chg_lead_one #(
      .WIDTH(RAW_W)
  ) u_spread_lead (
      .value   (spread_q),
      .found   (spread_found),
      .position(spread_position)
  );

  // spread of the raw means, in halves over two steps
  localparam int RAW_LOW_W = RAW_W / 2;
  localparam int RAW_HIGH_W = RAW_W - RAW_LOW_W;

  logic [   RAW_LOW_W:0] spread_low_q;
  logic [RAW_HIGH_W-1:0] spread_high_q;
  logic [     RAW_W-1:0] spread_joined;

  always_ff @(posedge clk) begin
    if (at_spread) begin
      spread_low_q  <= {1'b0, raw_max[RAW_LOW_W-1:0]} - {1'b0, raw_min[RAW_LOW_W-1:0]};
      spread_high_q <= raw_max[RAW_W-1:RAW_LOW_W] - raw_min[RAW_W-1:RAW_LOW_W];
    end
  end

  assign spread_joined = {
    spread_high_q - RAW_HIGH_W'(spread_low_q[RAW_LOW_W]), spread_low_q[RAW_LOW_W-1:0]
  };

  // degenerate totals
  logic signed [DEGEN_W-1:0] power_total;
  logic signed [DEGEN_W-1:0] lag_total;
  logic signed [DEGEN_W-1:0] pw_total;
  logic signed [DEGEN_W-1:0] lg_total;
  logic signed [DEGEN_W-1:0] power_floor;
  logic signed [DEGEN_W-1:0] pw_floor;
  logic signed [DEGEN_W-1:0] dc_floor;

  assign power_total = $signed(DEGEN_W'(sum_power));
  assign lag_total   = DEGEN_W'(sum_lag);
  assign pw_total    = DEGEN_W'(sum_pw);
  assign lg_total    = DEGEN_W'(sum_lg);
  assign power_floor = power_total >>> degen_shift;
  assign pw_floor    = pw_total >>> degen_shift;
  assign dc_floor    = power_total >>> chg_pkg::DC_SHIFT;

  // T - abs(Q) - F is the smaller of T - Q - F and T + Q - F, so the test
  // takes the signs of both and never forms abs(Q). Each margin is summed in
  // halves over two steps, with the carry of the low half registered.
  localparam int MARGINS = 4;
  localparam int DEGEN_LOW_W = DEGEN_W / 2;
  localparam int DEGEN_HIGH_W = DEGEN_W - DEGEN_LOW_W;

  logic [     DEGEN_W-1:0] margin_total [MARGINS];
  logic [     DEGEN_W-1:0] margin_lag   [MARGINS];
  logic [     DEGEN_W-1:0] margin_floor [MARGINS];
  logic [             1:0] margin_ones  [MARGINS];
  logic [ DEGEN_LOW_W+1:0] margin_low_q [MARGINS];
  logic [DEGEN_HIGH_W-1:0] margin_high_q[MARGINS];
  logic [DEGEN_HIGH_W-1:0] margin_high  [MARGINS];
  logic [     MARGINS-1:0] margin_sign;

  // margins as T + (~Q or Q) + ~F + (2 or 1)
  always_comb begin
    margin_total[0] = power_total;
    margin_lag[0]   = ~lag_total;
    margin_floor[0] = ~power_floor;
    margin_ones[0]  = 2'd2;
    margin_total[1] = power_total;
    margin_lag[1]   = lag_total;
    margin_floor[1] = ~power_floor;
    margin_ones[1]  = 2'd1;
    margin_total[2] = pw_total;
    margin_lag[2]   = ~lg_total;
    margin_floor[2] = ~pw_floor;
    margin_ones[2]  = 2'd2;
    margin_total[3] = pw_total;
    margin_lag[3]   = lg_total;
    margin_floor[3] = ~pw_floor;
    margin_ones[3]  = 2'd1;
  end

  always_ff @(posedge clk) begin
    if (at_sums) begin
      for (int index = 0; index < MARGINS; index++) begin
        margin_low_q[index] <= (DEGEN_LOW_W + 2)'(margin_total[index][DEGEN_LOW_W-1:0])
            + (DEGEN_LOW_W + 2)'(margin_lag[index][DEGEN_LOW_W-1:0])
            + (DEGEN_LOW_W + 2)'(margin_floor[index][DEGEN_LOW_W-1:0])
            + (DEGEN_LOW_W + 2)'(margin_ones[index]);
        margin_high_q[index] <= margin_total[index][DEGEN_W-1:DEGEN_LOW_W]
            + margin_lag[index][DEGEN_W-1:DEGEN_LOW_W]
            + margin_floor[index][DEGEN_W-1:DEGEN_LOW_W];
      end
    end
  end

  always_comb begin
    for (int index = 0; index < MARGINS; index++) begin
      margin_high[index] = margin_high_q[index]
          + DEGEN_HIGH_W'(margin_low_q[index][DEGEN_LOW_W+1:DEGEN_LOW_W]);
      margin_sign[index] = margin_high[index][DEGEN_HIGH_W-1];
    end
  end

  // DC share of the power
  logic dc_dominant_q;

  // The floor is a fixed shift, so the compare fits in one step unsplit.
  always_ff @(posedge clk) begin
    if (at_sums) begin
      dc_dominant_q <= pw_total < dc_floor;
    end
  end

  // figures at the end of the lane sums
  logic                       p_positive_q;
  logic [        P_POS_W-1:0] p_top_q;
  logic                       raw_power_nonzero_q;
  logic [RAW_POWER_POS_W-1:0] raw_power_top_q;

  always_ff @(posedge clk) begin
    if (at_sums) begin
      p_positive_q        <= p_found && !p_value[FRONT_W-1];
      p_top_q             <= p_position;
      raw_power_nonzero_q <= raw_power_found;
      raw_power_top_q     <= raw_power_position;
      spread_q            <= spread_joined;
    end
  end

  // low power and degenerate
  logic signed [     LEVEL_W-1:0] power_level;
  logic                           low_power_q;
  logic                           degenerate_q;
  logic                           spread_nonzero_q;
  logic        [SPREAD_POS_W-1:0] spread_top_q;

  assign power_level = LEVEL_W'(p_top_q) - LEVEL_W'(block_log2);

  always_ff @(posedge clk) begin
    if (at_level) begin
      low_power_q      <= !p_positive_q || power_level < LEVEL_W'(low_power);
      degenerate_q     <= |margin_sign || dc_dominant_q;
      spread_nonzero_q <= spread_found;
      spread_top_q     <= spread_position;
    end
  end

  // coherent
  localparam int SPREAD_NOISE_SHIFT = 7;

  logic signed [LEVEL_W-1:0] coherent_base;
  logic signed [LEVEL_W-1:0] alt_floor;
  logic signed [LEVEL_W-1:0] spread_floor;
  logic signed [LEVEL_W-1:0] noise_floor;
  logic signed [LEVEL_W-1:0] alt_level;
  logic signed [LEVEL_W-1:0] spread_level;
  logic signed [LEVEL_W-1:0] spread_twice;
  logic                      coherent_q;

  // The spread limit is 2^-mean_shift of full scale, whatever the input level,
  // because the converter's own offsets spread the raw means by a fixed amount.
  // The spread must also stand out of the noise of the mean sums, which on
  // short blocks of a large input passes the limit alone.
  assign coherent_base = LEVEL_W'(block_log2) + LEVEL_W'(raw_power_top_q);
  assign alt_floor     = coherent_base - LEVEL_W'(coh_shift);
  assign spread_floor  = LEVEL_W'(block_log2) + LEVEL_W'(CFG.width) - LEVEL_W'(mean_shift);
  assign noise_floor   = LEVEL_W'(raw_power_top_q) + LEVEL_W'(SPREAD_NOISE_SHIFT);
  assign alt_level     = LEVEL_W'({alt_top, 1'b0});
  assign spread_level  = LEVEL_W'(spread_top_q);
  assign spread_twice  = LEVEL_W'({spread_top_q, 1'b0});

  always_ff @(posedge clk) begin
    if (at_coherent) begin
      coherent_q <= raw_power_nonzero_q
          && ((alt_found && alt_level >= alt_floor)
          || (spread_nonzero_q && spread_level >= spread_floor && spread_twice >= noise_floor));
    end
  end

  logic [chg_pkg::NUM_REASONS-1:0] reasons;

  always_comb begin
    reasons                             = '0;
    reasons[chg_pkg::REASON_DISABLED]   = !enabled;
    reasons[chg_pkg::REASON_ABORTED]    = aborted;
    reasons[chg_pkg::REASON_LOW_POWER]  = low_power_q;
    reasons[chg_pkg::REASON_CLIPPING]   = clip_count > clip_limit;
    reasons[chg_pkg::REASON_DEGENERATE] = degenerate_q;
    reasons[chg_pkg::REASON_COHERENT]   = coherent_q;
  end


  assign p_positive = p_positive_q;
  assign p_top      = p_top_q;

  // ==========================================================================
  // Verdict
  // ==========================================================================

  verdict_t verdict_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_q <= '0;
    end else begin
      verdict_q.valid <= at_verdict;
      if (at_verdict) begin
        verdict_q.qualified  <= ~|reasons;
        verdict_q.reasons    <= reasons;
        verdict_q.b_freeze   <= b_freeze;
        verdict_q.s_freeze   <= s_freeze;
        verdict_q.b_alt_hold <= b_alt_hold;
        verdict_q.shift_g    <= shift_g;
        verdict_q.shift_s    <= shift_s;
        verdict_q.shift_b    <= shift_b;
      end
    end
  end

  assign verdict = verdict_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // The Verilator lint takes a reset named in disable iff as a synchronous use
  // of it, so the checks are disabled through a copy.
  logic check_off;

  assign check_off = !rst_n;

  a_spread :
  assert property (@(posedge clk) disable iff (check_off) at_level |-> spread_q == RAW_W'(
      raw_max - raw_min
  ))
  else $error("chg_error: split spread is wrong");

  // degenerate test written as in the specification
  logic signed [DEGEN_W-1:0] lag_magnitude;
  logic signed [DEGEN_W-1:0] lg_magnitude;
  logic signed [DEGEN_W-1:0] raw_margin;
  logic signed [DEGEN_W-1:0] removed_margin;
  logic                      dc_dominant;

  assign lag_magnitude  = lag_total[DEGEN_W-1] ? -lag_total : lag_total;
  assign lg_magnitude   = lg_total[DEGEN_W-1] ? -lg_total : lg_total;
  assign raw_margin     = power_total - lag_magnitude - power_floor;
  assign removed_margin = pw_total - lg_magnitude - pw_floor;
  assign dc_dominant    = pw_total < (power_total >>> chg_pkg::DC_SHIFT);

  a_degenerate :
  assert property (@(posedge clk) disable iff (check_off) at_level |=> degenerate_q == $past(
      raw_margin[DEGEN_W-1] || removed_margin[DEGEN_W-1] || dc_dominant, 2
  ))
  else $error("chg_error: split degenerate test is wrong");
`endif

endmodule
