// ============================================================================
// chg_adapt_hold.sv : common-mode hold pass over the shadow bank
// ============================================================================

module chg_adapt_hold #(
    parameter chg_pkg::chg_cfg_t CFG    = chg_pkg::CFG_DEFAULT,
    parameter type               bank_t = logic
) (
    input logic clk,
    input logic rst_n,
    input logic good,
    input logic revert,
    input logic commit,
    input logic alt_hold,
    input logic change_valid,
    input logic change_last,
    input logic change_write,
    input logic change_odd,  // lane of the change is odd
    input logic [chg_pkg::NUM_FIELDS-1:0][CFG.coef_w:0] change,
    input logic [chg_pkg::NUM_FIELDS-1:0] change_limited,
    input bank_t shadow,
    output logic hold_valid,
    output logic hold_write,
    output logic hold_last,
    output logic [chg_pkg::lane_bits(CFG)-1:0] hold_lane,
    output logic [chg_pkg::NUM_FIELDS-1:0][CFG.coef_w+1:0] hold_value,  // before clamps
    output logic busy
);

  localparam int LANES = CFG.lanes;
  localparam int FIELDS = chg_pkg::NUM_FIELDS;
  localparam int C = CFG.coef_w;
  localparam int LB = $clog2(LANES);
  localparam int LANE_W = chg_pkg::lane_bits(CFG);
  localparam int SUM_W = C + LB + 2;
  localparam int CORR_W = SUM_W - LB;
  localparam int CARRY_W = LB + 1;
  localparam int VALUE_W = C + 2;
  localparam logic [LANE_W-1:0] LAST_LANE = LANE_W'(LANES - 1);

  typedef logic signed [C-1:0] coef_t;
  typedef logic signed [C:0] change_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [CORR_W-1:0] corr_t;
  typedef logic signed [CARRY_W-1:0] carry_t;
  typedef logic signed [VALUE_W-1:0] value_t;

  localparam sum_t HALF = sum_t'(LANES / 2);

  // ==========================================================================
  // Sum of the block's changes
  // ==========================================================================

  logic    taken_valid;
  logic    taken_last;
  logic    taken_write;
  logic    taken_odd;
  change_t taken            [FIELDS];
  logic    taken_limited    [FIELDS];
  sum_t    change_sum       [FIELDS];
  sum_t    alt_sum;
  logic    limited          [FIELDS];
  logic    block_end;
  logic    block_write;
  logic    block_alt;
  sum_t    total            [FIELDS];
  sum_t    rounded          [FIELDS];
  sum_t    alt_rounded;
  corr_t   corr             [FIELDS];
  corr_t   alt_corr;
  carry_t  carry            [FIELDS];
  carry_t  active_carry     [FIELDS];
  carry_t  good_carry       [FIELDS];
  carry_t  alt_carry;
  carry_t  active_alt_carry;
  carry_t  good_alt_carry;

  // The changes are registered before the sum, to keep the clamps and the
  // accumulator out of one cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_valid <= 1'b0;
      taken_last  <= 1'b0;
      taken_write <= 1'b0;
    end else begin
      taken_valid <= change_valid;
      taken_last  <= change_valid && change_last;
      taken_write <= change_valid && change_write;
    end
  end

  always_ff @(posedge clk) begin
    taken_odd <= change_odd;
    for (int field = 0; field < FIELDS; field++) begin
      taken[field]         <= change[field];
      taken_limited[field] <= change_limited[field];
    end
  end

  // B's changes are also summed with the weights (-1)^m of the lane
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_end   <= 1'b0;
      block_write <= 1'b0;
      block_alt   <= 1'b0;
      alt_sum     <= '0;
      for (int field = 0; field < FIELDS; field++) begin
        change_sum[field] <= '0;
        limited[field]    <= 1'b0;
      end
    end else begin
      block_end <= taken_last;
      if (taken_last) begin
        block_write <= taken_write;
        block_alt   <= alt_hold;
      end
      if (block_end) begin
        alt_sum <= '0;
      end else if (taken_write) begin
        alt_sum <= taken_odd ? alt_sum - sum_t'(taken[chg_pkg::FIELD_B]) :
            alt_sum + sum_t'(taken[chg_pkg::FIELD_B]);
      end
      for (int field = 0; field < FIELDS; field++) begin
        if (block_end) begin
          change_sum[field] <= '0;
          limited[field]    <= 1'b0;
        end else if (taken_write) begin
          change_sum[field] <= change_sum[field] + sum_t'(taken[field]);
          limited[field]    <= limited[field] || taken_limited[field];
        end
      end
    end
  end

  // Rounding to the nearest multiple of LANES leaves a remainder in
  // -LANES/2 .. LANES/2-1, which is carried into the next block's sum.
  always_comb begin
    for (int field = 0; field < FIELDS; field++) begin
      total[field]   = change_sum[field] + sum_t'(carry[field]);
      rounded[field] = total[field] + HALF;
    end
    alt_rounded = alt_sum + sum_t'(alt_carry) + HALF;
  end

  // A field that a clamp limited in the block is not corrected and keeps its
  // remainder, since the correction would undo the other lanes' moves.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alt_corr  <= '0;
      alt_carry <= '0;
      for (int field = 0; field < FIELDS; field++) begin
        corr[field]  <= '0;
        carry[field] <= '0;
      end
    end else if (commit) begin
      alt_carry <= '0;
      for (int field = 0; field < FIELDS; field++) begin
        carry[field] <= '0;
      end
    end else if (revert) begin
      alt_carry <= good_alt_carry;
      for (int field = 0; field < FIELDS; field++) begin
        carry[field] <= good_carry[field];
      end
    end else if (block_end && block_write) begin
      for (int field = 0; field < FIELDS; field++) begin
        if (limited[field]) begin
          corr[field] <= '0;
        end else begin
          corr[field]  <= corr_t'(rounded[field] >>> LB);
          carry[field] <= carry_t'({1'b0, rounded[field][LB-1:0]}) - carry_t'(LANES / 2);
        end
      end
      if (!block_alt || limited[chg_pkg::FIELD_B]) begin
        alt_corr <= '0;
      end else begin
        alt_corr  <= corr_t'(alt_rounded >>> LB);
        alt_carry <= carry_t'({1'b0, alt_rounded[LB-1:0]}) - carry_t'(LANES / 2);
      end
    end
  end

  // remainders of the active bank and of the last-good copy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_alt_carry <= '0;
      good_alt_carry   <= '0;
      for (int field = 0; field < FIELDS; field++) begin
        active_carry[field] <= '0;
        good_carry[field]   <= '0;
      end
    end else begin
      if (block_end) begin
        active_alt_carry <= alt_carry;
      end
      if (commit) begin
        good_alt_carry <= '0;
      end else if (good) begin
        good_alt_carry <= active_alt_carry;
      end
      for (int field = 0; field < FIELDS; field++) begin
        if (block_end) begin
          active_carry[field] <= carry[field];
        end
        if (commit) begin
          good_carry[field] <= '0;
        end else if (good) begin
          good_carry[field] <= active_carry[field];
        end
      end
    end
  end

  // ==========================================================================
  // Lane issue
  // ==========================================================================

  logic              issue;
  logic              issue_write;
  logic [LANE_W-1:0] issue_lane;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue       <= 1'b0;
      issue_write <= 1'b0;
      issue_lane  <= '0;
    end else if (block_end) begin
      issue       <= 1'b1;
      issue_write <= block_write;
      issue_lane  <= '0;
    end else if (issue) begin
      issue      <= issue_lane != LAST_LANE;
      issue_lane <= issue_lane + 1'b1;
    end
  end

  // ==========================================================================
  // Corrected lane
  // ==========================================================================

  // The result stays within C + 2 bits. abs(corr) + abs(alt_corr) is at
  // most the largest change of one lane plus 2, so below 2^C + 2.
  logic                held_valid;
  logic                held_write;
  logic                held_last;
  logic   [LANE_W-1:0] held_lane;
  value_t              held_value [FIELDS];
  coef_t               shadow_coef[FIELDS];

  assign shadow_coef[chg_pkg::FIELD_K] = shadow[issue_lane].k;
  assign shadow_coef[chg_pkg::FIELD_G] = shadow[issue_lane].g;
  assign shadow_coef[chg_pkg::FIELD_S] = shadow[issue_lane].s;
  assign shadow_coef[chg_pkg::FIELD_B] = shadow[issue_lane].b;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
      held_write <= 1'b0;
      held_last  <= 1'b0;
    end else begin
      held_valid <= issue;
      held_write <= issue && issue_write;
      held_last  <= issue && (issue_lane == LAST_LANE);
    end
  end

  // B also loses the alternating correction, with the sign of its lane
  value_t held_next[FIELDS];

  always_comb begin
    for (int field = 0; field < FIELDS; field++) begin
      held_next[field] = value_t'(shadow_coef[field]) - value_t'(corr[field]);
    end
    if (issue_lane[0]) begin
      held_next[chg_pkg::FIELD_B] = held_next[chg_pkg::FIELD_B] + value_t'(alt_corr);
    end else begin
      held_next[chg_pkg::FIELD_B] = held_next[chg_pkg::FIELD_B] - value_t'(alt_corr);
    end
  end

  always_ff @(posedge clk) begin
    held_lane <= issue_lane;
    for (int field = 0; field < FIELDS; field++) begin
      held_value[field] <= held_next[field];
    end
  end

  assign hold_valid = held_valid;
  assign hold_write = held_write;
  assign hold_last  = held_valid && held_last;
  assign hold_lane  = held_lane;
  assign busy       = taken_valid || block_end || issue || held_valid;

  for (genvar field = 0; field < FIELDS; field++) begin : g_value
    assign hold_value[field] = held_value[field];
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic check_off;

  assign check_off = !rst_n;

  a_change_quiet :
  assert property (@(posedge clk) disable iff (check_off)
                   change_valid |-> !block_end && !issue && !held_valid)
  else $error("chg_adapt_hold: lane update during the hold pass");

  a_restart_quiet :
  assert property (@(posedge clk) disable iff (check_off) (revert || commit || good) |-> !busy)
  else $error("chg_adapt_hold: decision or commit during the hold pass");

  a_pass_length :
  assert property (@(posedge clk) disable iff (check_off)
                   change_valid && change_last |-> ##(chg_pkg::hold_len(
      CFG
  )) hold_last)
  else $error("chg_adapt_hold: hold pass of the wrong length");

  a_alt_carry_range :
  assert property (@(posedge clk) disable iff (check_off)
                   alt_carry >= -carry_t'(LANES / 2) && alt_carry < carry_t'(LANES / 2))
  else $error("chg_adapt_hold: carried alternating remainder beyond LANES/2");

  a_alt_quiet :
  assert property (@(posedge clk) disable iff (check_off)
                   block_end && block_write && !block_alt |=> alt_corr == '0)
  else $error("chg_adapt_hold: alternating correction outside a b_alt_hold block");

  // the corrected B before the clamps, recomputed wide
  logic signed [VALUE_W+1:0] held_wide;

  always_comb begin
    held_wide = (VALUE_W + 2)'(shadow_coef[chg_pkg::FIELD_B]) - (VALUE_W + 2)'(corr[chg_pkg::FIELD_B]);
    held_wide = issue_lane[0] ? held_wide + (VALUE_W + 2)'(alt_corr)
                              : held_wide - (VALUE_W + 2)'(alt_corr);
  end

  a_held_fits :
  assert property (@(posedge clk) disable iff (check_off)
                   issue && issue_write |-> held_wide == (VALUE_W + 2)'(held_next[chg_pkg::FIELD_B]))
  else $error("chg_adapt_hold: corrected B beyond C + 2 bits");

  for (genvar field = 0; field < FIELDS; field++) begin : g_check
    a_carry_range :
    assert property (@(posedge clk) disable iff (check_off)
                     carry[field] >= -carry_t'(LANES / 2) && carry[field] < carry_t'(LANES / 2))
    else $error("chg_adapt_hold: carried remainder beyond LANES/2");
  end
`endif

endmodule
