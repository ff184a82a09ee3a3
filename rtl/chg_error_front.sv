// ============================================================================
// chg_error_front.sv : lane pipeline and pass 1 sums of the error former
// ============================================================================

module chg_error_front #(
    parameter chg_pkg::chg_cfg_t CFG     = chg_pkg::CFG_DEFAULT,
    parameter type               bank_t  = logic,
    parameter type               value_t = logic,
    parameter type               sum_t   = logic,
    parameter type               cross_t = logic,
    parameter type               raw_t   = logic
) (
    input  logic                                                                      clk,
    input  logic                                                                      rst_n,
    // snapshot and bank
    input  logic        [                   CFG.lanes-1:0][ chg_pkg::mean_w(CFG)-1:0] mean,
    input  logic        [                   CFG.lanes-1:0][chg_pkg::power_w(CFG)-1:0] power,
    input  logic        [                   CFG.lanes-1:0][ chg_pkg::pair_w(CFG)-1:0] pair,
    input  logic        [                   CFG.lanes-1:0][ chg_pkg::pair_w(CFG)-1:0] lag,
    input  logic        [                   CFG.lanes-1:0][ chg_pkg::mean_w(CFG)-1:0] alt,
    input  logic        [                   CFG.lanes-1:0][ chg_pkg::pair_w(CFG)-1:0] far_sum,
    input  logic        [       chg_pkg::cross_w(CFG)-1:0]                            near_sum,
    input  logic        [       chg_pkg::cross_w(CFG)-1:0]                            wide_sum,
    input  logic        [            chg_pkg::SHIFT_W-1:0]                            block_log2,
    input  logic                                                                      lag_three,
    input  bank_t                                                                     active,
    // lane issue and stage tags
    input  logic                                                                      start,
    input  logic        [     chg_pkg::lane_bits(CFG)-1:0]                            issue_lane,
    input  logic        [     chg_pkg::lane_bits(CFG)-1:0]                            ahead_lane,
    input  logic                                                                      pass1_f1,
    input  logic                                                                      pass1_f2,
    input  logic                                                                      pass1_f3,
    input  logic                                                                      pass1_f4,
    input  logic        [     chg_pkg::lane_bits(CFG)-1:0]                            f3_lane,
    input  logic                                                                      f5_valid,
    input  logic        [     chg_pkg::lane_bits(CFG)-1:0]                            f5_lane,
    input  logic        [     chg_pkg::lane_bits(CFG)-1:0]                            f6_lane,
    // pass 1 sums and trackers
    output sum_t                                                                      sum_mean,
    output sum_t                                                                      sum_power,
    output sum_t                                                                      sum_lag,
    output sum_t                                                                      sum_pw,
    output sum_t                                                                      sum_lg,
    output sum_t                                                                      sum_pr,
    output sum_t                                                                      sum_fr,
    output cross_t                                                                    near_total,
    output cross_t                                                                    wide_total,
    output logic                                                                      alt_found,
    output logic        [$clog2(chg_pkg::mean_w(CFG))-1:0]                            alt_top,
    output raw_t                                                                      raw_max,
    output raw_t                                                                      raw_min,
    // pass 2 lane values
    output value_t                                                                    f5_pw,
    output value_t                                                                    f5_pr,
    output value_t                                                                    f5_fr,
    output logic signed [        chg_pkg::mean_w(CFG)-1:0]                            f5_mean,
    output value_t                                                                    pr_prev,
    output value_t                                                                    fr_behind,
    output value_t                                                                    pw_ahead,
    output value_t                                                                    pw_back2
);

  localparam int LANES = CFG.lanes;
  localparam int COEF_W = CFG.coef_w;
  localparam int LB = chg_pkg::lane_bits(CFG);
  localparam int MF = chg_pkg::MEAN_FRAC;
  localparam int KF = chg_pkg::k_frac(CFG);
  localparam int LOG2_W = chg_pkg::SHIFT_W;
  localparam int LOG2_MAX = chg_pkg::BLOCK_LOG2_MAX;
  localparam int MEAN_W = chg_pkg::mean_w(CFG);
  localparam int POWER_W = chg_pkg::power_w(CFG);
  localparam int PAIR_W = chg_pkg::pair_w(CFG);
  localparam int MU_W = chg_pkg::mu_w(CFG);
  localparam int SQUARE_W = 2 * MU_W;
  localparam int C2_W = SQUARE_W + LOG2_MAX - 2 * MF;
  localparam int FRONT_W = $bits(value_t);
  localparam int K_TERM_W = COEF_W + LOG2_MAX;
  localparam int RAW_W = $bits(raw_t);
  localparam int LAG_SUM_W = PAIR_W + LB;
  localparam int SUM_W = $bits(sum_t);
  localparam int X_W = $bits(cross_t);

  // mean products c(m, j), by lane distance j
  localparam int PRODUCTS = 5;
  localparam int C_OWN = 0;
  localparam int C_NEXT = 1;
  localparam int C_NEAR = 2;
  localparam int C_FAR = 3;
  localparam int C_WIDE = 4;

  // ==========================================================================
  // Lane pipeline
  // ==========================================================================

  logic [LOG2_W-1:0] mu_shift;
  logic [    LB-1:0] far_step;

  assign mu_shift = block_log2 - LOG2_W'(MF);
  assign far_step = (LANES > 2 && lag_three) ? LB'(3) : LB'(2);

  // The product and K shifts come from local copies of the block size, to
  // keep the snapshot flops and their fan-out off the F1 and F2 adder paths.
  // The snapshot loads two clocks before F1 of lane 0, so the copies are
  // current for every lane. The keep holds them apart, as their low bits are
  // equal.
  (* keep *)logic [LOG2_W-1:0] c2_shift;
  (* keep *)logic [LOG2_W-1:0] k_shift;

  always_ff @(posedge clk) begin
    c2_shift <= block_log2 - LOG2_W'(2 * MF);
    k_shift  <= block_log2;
  end

  // F0 means of the lane issued in the next cycle and of its partners. The
  // snapshot holds from the snap_valid cycle on, so the means are shifted a
  // clock ahead of the issue and the products take F1 and F2.
  // lane of the second mean of product index for lane, at far lag step
  function automatic logic [LB-1:0] partner_of(logic [LB-1:0] lane, logic [LB-1:0] step, int index);
    case (index)
      C_OWN:   return lane;
      C_NEXT:  return lane + LB'(1);
      C_NEAR:  return lane + step - LB'(1);
      C_FAR:   return lane + step;
      default: return lane + step + LB'(1);
    endcase
  endfunction

  logic        [  LB-1:0] partner_lane[PRODUCTS];
  logic signed [MU_W-1:0] f0_mu;
  logic signed [MU_W-1:0] f0_partner  [PRODUCTS];

  always_comb begin
    for (int index = 0; index < PRODUCTS; index++) begin
      partner_lane[index] = partner_of(ahead_lane, far_step, index);
    end
  end

  always_ff @(posedge clk) begin
    f0_mu <= MU_W'($signed(mean[ahead_lane]) >>> mu_shift);
    for (int index = 0; index < PRODUCTS; index++) begin
      f0_partner[index] <= MU_W'($signed(mean[partner_lane[index]]) >>> mu_shift);
    end
  end

  // F1 lane read and partial products, the second factor split in a low
  // part taken as unsigned and a signed high part
  localparam int SPLIT = MU_W / 2;
  localparam int LOW_PART_W = MU_W + SPLIT + 1;
  localparam int HIGH_PART_W = 2 * MU_W - SPLIT;

  logic signed [     MEAN_W-1:0] f1_mean;
  logic        [    POWER_W-1:0] f1_power;
  logic signed [     PAIR_W-1:0] f1_lag;
  logic signed [     PAIR_W-1:0] f1_pair;
  logic signed [     PAIR_W-1:0] f1_far;
  logic signed [     MEAN_W-1:0] f1_alt;
  logic signed [     COEF_W-1:0] f1_k;
  logic signed [ LOW_PART_W-1:0] f1_low   [PRODUCTS];
  logic signed [HIGH_PART_W-1:0] f1_high  [PRODUCTS];

  always_ff @(posedge clk) begin
    f1_mean  <= mean[issue_lane];
    f1_power <= power[issue_lane];
    f1_lag   <= lag[issue_lane];
    f1_pair  <= pair[issue_lane];
    f1_far   <= far_sum[issue_lane];
    f1_alt   <= alt[issue_lane];
    f1_k     <= active[issue_lane].k;
    for (int index = 0; index < PRODUCTS; index++) begin
      f1_low[index]  <= f0_mu * $signed({1'b0, f0_partner[index][SPLIT-1:0]});
      f1_high[index] <= f0_mu * $signed(f0_partner[index][MU_W-1:SPLIT]);
    end
  end

  // F2 products, alt magnitude and raw mean halves
  localparam int RAW_LOW_W = RAW_W / 2;
  localparam int RAW_HIGH_W = RAW_W - RAW_LOW_W;

  raw_t                       raw_mean;
  raw_t                       raw_k;
  logic signed [K_TERM_W-1:0] k_term;

  assign k_term   = (K_TERM_W'(f1_k) <<< k_shift) >>> KF;
  assign raw_mean = RAW_W'(f1_mean);
  assign raw_k    = RAW_W'(k_term);

  logic        [    MEAN_W-1:0] f2_alt_magnitude;
  logic signed [  SQUARE_W-1:0] f2_product       [PRODUCTS];
  logic        [   RAW_LOW_W:0] f2_raw_low;
  logic        [RAW_HIGH_W-1:0] f2_raw_high;
  logic signed [    MEAN_W-1:0] f2_mean;
  logic        [   POWER_W-1:0] f2_power;
  logic signed [    PAIR_W-1:0] f2_lag;
  logic signed [    PAIR_W-1:0] f2_pair;
  logic signed [    PAIR_W-1:0] f2_far;

  always_ff @(posedge clk) begin
    for (int index = 0; index < PRODUCTS; index++) begin
      f2_product[index] <= (SQUARE_W'(f1_high[index]) <<< SPLIT) + SQUARE_W'(f1_low[index]);
    end
    f2_alt_magnitude <= f1_alt[MEAN_W-1] ? MEAN_W'(-f1_alt) : MEAN_W'(f1_alt);
    f2_raw_low       <= {1'b0, raw_mean[RAW_LOW_W-1:0]} + {1'b0, raw_k[RAW_LOW_W-1:0]};
    f2_raw_high      <= raw_mean[RAW_W-1:RAW_LOW_W] + raw_k[RAW_W-1:RAW_LOW_W];
    f2_mean          <= f1_mean;
    f2_power         <= f1_power;
    f2_lag           <= f1_lag;
    f2_pair          <= f1_pair;
    f2_far           <= f1_far;
  end

  // F3 mean products at full scale, difference halves and raw mean
  localparam int REMOVED = 4;
  localparam int PW = 0;
  localparam int LG = 1;
  localparam int PR = 2;
  localparam int FR = 3;
  localparam int LOW_W = FRONT_W / 2;
  localparam int HIGH_W = FRONT_W - LOW_W;

  logic signed [C2_W-1:0] scaled    [PRODUCTS];
  value_t                 minuend   [ REMOVED];
  value_t                 subtrahend[ REMOVED];

  always_comb begin
    for (int index = 0; index < PRODUCTS; index++) begin
      scaled[index] = C2_W'(f2_product[index]) <<< c2_shift;
    end
    minuend[PW]    = $signed(FRONT_W'(f2_power));
    subtrahend[PW] = FRONT_W'(scaled[C_OWN]);
    minuend[LG]    = FRONT_W'(f2_lag);
    subtrahend[LG] = FRONT_W'(scaled[C_OWN]);
    minuend[PR]    = FRONT_W'(f2_pair);
    subtrahend[PR] = FRONT_W'(scaled[C_NEXT]);
    minuend[FR]    = FRONT_W'(f2_far);
    subtrahend[FR] = FRONT_W'(scaled[C_FAR]);
  end

  logic        [   LOW_W:0] f3_low  [REMOVED];
  logic        [HIGH_W-1:0] f3_high [REMOVED];
  logic signed [  C2_W-1:0] f3_near;
  logic signed [  C2_W-1:0] f3_wide;
  raw_t                     f3_raw;
  logic signed [MEAN_W-1:0] f3_mean;

  // The differences are formed in halves, with the borrow of the low half
  // joined at F4, to keep the shift and the carry chain within one clock.
  always_ff @(posedge clk) begin
    for (int index = 0; index < REMOVED; index++) begin
      f3_low[index]  <= {1'b0, minuend[index][LOW_W-1:0]} - {1'b0, subtrahend[index][LOW_W-1:0]};
      f3_high[index] <= minuend[index][FRONT_W-1:LOW_W] - subtrahend[index][FRONT_W-1:LOW_W];
    end
    f3_near <= scaled[C_NEAR];
    f3_wide <= scaled[C_WIDE];
    f3_raw  <= {f2_raw_high + RAW_HIGH_W'(f2_raw_low[RAW_LOW_W]), f2_raw_low[RAW_LOW_W-1:0]};
    f3_mean <= f2_mean;
  end

  // F4 mean-removed sums
  value_t                   f4_removed[REMOVED];
  logic signed [MEAN_W-1:0] f4_mean;

  always_ff @(posedge clk) begin
    for (int index = 0; index < REMOVED; index++) begin
      f4_removed[index] <= {
        f3_high[index] - HIGH_W'(f3_low[index][LOW_W]), f3_low[index][LOW_W-1:0]
      };
    end
    f4_mean <= f3_mean;
  end

  // F5 copies for pass 2
  always_ff @(posedge clk) begin
    f5_pw   <= f4_removed[PW];
    f5_pr   <= f4_removed[PR];
    f5_fr   <= f4_removed[FR];
    f5_mean <= f4_mean;
  end

  // ==========================================================================
  // Neighbors
  // ==========================================================================

  // Pass 2 reuses its own value stream rather than a per-lane store. When
  // lane m is at F5 the registers below hold the lanes before it, and pass 1
  // leaves its last lanes there for lane 0. When lane m is at F6, pw[m+1] is
  // at F5 and pw[m-1] two entries back, so h trails the lane's other values
  // by one step. Lane LANES-1 takes pw[0] from a copy.
  value_t fr_back1;
  value_t fr_back2;
  value_t fr_back3;
  value_t pw_back1;
  value_t pw_first;

  always_ff @(posedge clk) begin
    if (f5_valid) begin
      pr_prev  <= f5_pr;
      fr_back1 <= f5_fr;
      fr_back2 <= fr_back1;
      fr_back3 <= fr_back2;
      pw_back1 <= f5_pw;
      pw_back2 <= pw_back1;
    end
    if (f5_valid && f5_lane == '0) begin
      pw_first <= f5_pw;
    end
  end

  assign fr_behind = (far_step == LB'(3)) ? fr_back3 : fr_back2;
  assign pw_ahead  = (f6_lane == LB'(LANES - 1)) ? pw_first : f5_pw;

  // ==========================================================================
  // Pass 1 sums
  // ==========================================================================

  // Each lane sum is kept in two halves, with the carry of the low half
  // registered and taken into the high half on the next step, to keep the
  // carry chains within one clock. A sum is whole one step after its last
  // lane. The field sums share the lag sum width, which holds all three,
  // and leave as exact values in sum_t like the mean-removed sums.
  localparam int FIELD_SUMS = 3;
  localparam int SUM_MEAN = 0;
  localparam int SUM_POWER = 1;
  localparam int SUM_LAG = 2;
  localparam int FIELD_LOW_W = LAG_SUM_W / 2;
  localparam int FIELD_HIGH_W = LAG_SUM_W - FIELD_LOW_W;
  localparam int SUM_LOW_W = SUM_W / 2;
  localparam int SUM_HIGH_W = SUM_W - SUM_LOW_W;

  logic signed [   LAG_SUM_W-1:0] field_term    [FIELD_SUMS];
  logic        [   FIELD_LOW_W:0] field_low_q   [FIELD_SUMS];
  logic        [FIELD_HIGH_W-1:0] field_high_q  [FIELD_SUMS];
  logic signed [   LAG_SUM_W-1:0] field_sum     [FIELD_SUMS];
  sum_t                           removed_term  [   REMOVED];
  logic        [     SUM_LOW_W:0] removed_low_q [   REMOVED];
  logic        [  SUM_HIGH_W-1:0] removed_high_q[   REMOVED];
  sum_t                           removed_sum   [   REMOVED];

  assign field_term[SUM_MEAN]  = LAG_SUM_W'(f1_mean);
  assign field_term[SUM_POWER] = $signed(LAG_SUM_W'(f1_power));
  assign field_term[SUM_LAG]   = LAG_SUM_W'(f1_lag);

  always_comb begin
    for (int index = 0; index < REMOVED; index++) begin
      removed_term[index] = SUM_W'(f4_removed[index]);
    end
  end

  // field sums at F1
  always_ff @(posedge clk) begin
    for (int index = 0; index < FIELD_SUMS; index++) begin
      if (start) begin
        field_low_q[index]  <= '0;
        field_high_q[index] <= '0;
      end else if (pass1_f1) begin
        field_low_q[index] <= {1'b0, field_low_q[index][FIELD_LOW_W-1:0]}
            + {1'b0, field_term[index][FIELD_LOW_W-1:0]};
        field_high_q[index] <= field_high_q[index] + field_term[index][LAG_SUM_W-1:FIELD_LOW_W]
            + FIELD_HIGH_W'(field_low_q[index][FIELD_LOW_W]);
      end else begin
        field_low_q[index][FIELD_LOW_W] <= 1'b0;
        field_high_q[index] <= field_high_q[index] + FIELD_HIGH_W'(field_low_q[index][FIELD_LOW_W]);
      end
    end
  end

  // mean-removed sums at F4
  always_ff @(posedge clk) begin
    for (int index = 0; index < REMOVED; index++) begin
      if (start) begin
        removed_low_q[index]  <= '0;
        removed_high_q[index] <= '0;
      end else if (pass1_f4) begin
        removed_low_q[index] <= {1'b0, removed_low_q[index][SUM_LOW_W-1:0]}
            + {1'b0, removed_term[index][SUM_LOW_W-1:0]};
        removed_high_q[index] <= removed_high_q[index] + removed_term[index][SUM_W-1:SUM_LOW_W]
            + SUM_HIGH_W'(removed_low_q[index][SUM_LOW_W]);
      end else begin
        removed_low_q[index][SUM_LOW_W] <= 1'b0;
        removed_high_q[index] <= removed_high_q[index] + SUM_HIGH_W'(removed_low_q[index][SUM_LOW_W]);
      end
    end
  end

  always_comb begin
    for (int index = 0; index < FIELD_SUMS; index++) begin
      field_sum[index] = {field_high_q[index], field_low_q[index][FIELD_LOW_W-1:0]};
    end
    for (int index = 0; index < REMOVED; index++) begin
      removed_sum[index] = {removed_high_q[index], removed_low_q[index][SUM_LOW_W-1:0]};
    end
  end

  assign sum_mean  = SUM_W'(field_sum[SUM_MEAN]);
  assign sum_power = SUM_W'(field_sum[SUM_POWER]);
  assign sum_lag   = SUM_W'(field_sum[SUM_LAG]);
  assign sum_pw    = removed_sum[PW];
  assign sum_lg    = removed_sum[LG];
  assign sum_pr    = removed_sum[PR];
  assign sum_fr    = removed_sum[FR];

  // all-lane sums less their mean parts at F3, kept in halves like the lane
  // sums; the mean part is subtracted as its inverse plus one
  localparam int ALL_LANE = 2;
  localparam int ALL_NEAR = 0;
  localparam int ALL_WIDE = 1;
  localparam int X_LOW_W = X_W / 2;
  localparam int X_HIGH_W = X_W - X_LOW_W;

  cross_t                all_start  [ALL_LANE];
  logic   [     X_W-1:0] all_inverse[ALL_LANE];
  logic   [   X_LOW_W:0] all_low_q  [ALL_LANE];
  logic   [X_HIGH_W-1:0] all_high_q [ALL_LANE];

  assign all_start[ALL_NEAR]   = X_W'($signed(near_sum));
  assign all_start[ALL_WIDE]   = X_W'($signed(wide_sum));
  assign all_inverse[ALL_NEAR] = ~X_W'(f3_near);
  assign all_inverse[ALL_WIDE] = ~X_W'(f3_wide);

  always_ff @(posedge clk) begin
    for (int index = 0; index < ALL_LANE; index++) begin
      if (start) begin
        all_low_q[index]  <= {1'b0, all_start[index][X_LOW_W-1:0]};
        all_high_q[index] <= all_start[index][X_W-1:X_LOW_W];
      end else if (pass1_f3) begin
        all_low_q[index] <= {1'b0, all_low_q[index][X_LOW_W-1:0]}
            + {1'b0, all_inverse[index][X_LOW_W-1:0]} + 1'b1;
        all_high_q[index] <= all_high_q[index] + all_inverse[index][X_W-1:X_LOW_W]
            + X_HIGH_W'(all_low_q[index][X_LOW_W]);
      end else begin
        all_low_q[index][X_LOW_W] <= 1'b0;
        all_high_q[index] <= all_high_q[index] + X_HIGH_W'(all_low_q[index][X_LOW_W]);
      end
    end
  end

  assign near_total = {all_high_q[ALL_NEAR], all_low_q[ALL_NEAR][X_LOW_W-1:0]};
  assign wide_total = {all_high_q[ALL_WIDE], all_low_q[ALL_WIDE][X_LOW_W-1:0]};

  // ==========================================================================
  // Coherent trackers (pass 1, F2 and F3)
  // ==========================================================================

  localparam int ALT_POS_W = $clog2(MEAN_W);

  logic                 alt_nonzero;
  logic [ALT_POS_W-1:0] alt_position;

  chg_lead_one #(
      .WIDTH(MEAN_W)
  ) u_alt_lead (
      .value   (f2_alt_magnitude),
      .found   (alt_nonzero),
      .position(alt_position)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alt_found <= 1'b0;
      alt_top   <= '0;
    end else if (start) begin
      alt_found <= 1'b0;
      alt_top   <= '0;
    end else if (pass1_f2 && alt_nonzero && (!alt_found || alt_position > alt_top)) begin
      alt_found <= 1'b1;
      alt_top   <= alt_position;
    end
  end

  // The raw means are compared by halves, to keep the carry chains short.
  function automatic logic raw_above(raw_t left, raw_t right);
    return $signed(left[RAW_W-1:RAW_LOW_W]) > $signed(right[RAW_W-1:RAW_LOW_W]) ||
        (left[RAW_W-1:RAW_LOW_W] == right[RAW_W-1:RAW_LOW_W] &&
         left[RAW_LOW_W-1:0] > right[RAW_LOW_W-1:0]);
  endfunction

  always_ff @(posedge clk) begin
    if (pass1_f3) begin
      if (f3_lane == '0 || raw_above(f3_raw, raw_max)) begin
        raw_max <= f3_raw;
      end
      if (f3_lane == '0 || raw_above(raw_min, f3_raw)) begin
        raw_min <= f3_raw;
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

  if (FRONT_W <= C2_W || RAW_W <= K_TERM_W || SUM_W < FRONT_W + LB || SUM_W < LAG_SUM_W
      || X_W <= C2_W + LB || X_W <= chg_pkg::cross_w(
          CFG
      )) begin : g_width_check
    $error("chg_error_front: a value type is too narrow for exact sums");
  end

  // lane values against the snapshot they were read from, while it holds
  logic        [      LB-1:0] check_partner  [PRODUCTS];
  logic signed [    MU_W-1:0] check_mu;
  logic signed [    C2_W-1:0] check_c        [PRODUCTS];
  logic signed [    C2_W-1:0] check_near;
  logic signed [    C2_W-1:0] check_wide;
  value_t                     check_pw;
  value_t                     check_pr;
  value_t                     check_fr;
  logic signed [K_TERM_W-1:0] check_k_term;
  raw_t                       check_raw;
  logic        [  LOG2_W-1:0] check_c2_shift;

  assign check_c2_shift = block_log2 - LOG2_W'(2 * MF);

  always_comb begin
    for (int index = 0; index < PRODUCTS; index++) begin
      check_partner[index] = partner_of(issue_lane, far_step, index);
    end
    check_mu = MU_W'($signed(mean[issue_lane]) >>> mu_shift);
    for (int index = 0; index < PRODUCTS; index++) begin
      check_c[index] = C2_W'(SQUARE_W'(check_mu * MU_W'($signed(mean[check_partner[index]]) >>>
                                                        mu_shift))) <<< check_c2_shift;
    end
  end

  assign check_near   = check_c[C_NEAR];
  assign check_wide   = check_c[C_WIDE];
  assign check_pw     = $signed(FRONT_W'(power[issue_lane])) - FRONT_W'(check_c[C_OWN]);
  assign check_pr     = FRONT_W'($signed(pair[issue_lane])) - FRONT_W'(check_c[C_NEXT]);
  assign check_fr     = FRONT_W'($signed(far_sum[issue_lane])) - FRONT_W'(check_c[C_FAR]);
  assign check_k_term = (K_TERM_W'(active[issue_lane].k) <<< block_log2) >>> KF;
  assign check_raw    = RAW_W'($signed(mean[issue_lane])) + RAW_W'(check_k_term);

  a_raw :
  assert property (@(posedge clk) disable iff (check_off) $stable(
      {mean, block_log2, active}
  ) [* 3] |-> f3_raw == $past(
      check_raw, 3
  ))
  else $error("chg_error_front: raw mean differs from the snapshot");

  a_mean_removed :
  assert property (@(posedge clk) disable iff (check_off) $stable(
      {mean, power, pair, lag, far_sum, block_log2, lag_three}
  ) [* 5] ##0 f5_valid |-> f5_pw == $past(
      check_pw, 5
  ) && f5_pr == $past(
      check_pr, 5
  ) && f5_fr == $past(
      check_fr, 5
  ))
  else $error("chg_error_front: mean-removed sums differ from the snapshot");

  a_all_lane_terms :
  assert property (@(posedge clk) disable iff (check_off) $stable(
      {mean, block_log2, lag_three}
  ) [* 3] ##0 pass1_f3 |-> f3_near == $past(
      check_near, 3
  ) && f3_wide == $past(
      check_wide, 3
  ))
  else $error("chg_error_front: mean part of an all-lane sum differs from the snapshot");

  // lane sums and all-lane sums, carries included, against single adders
  logic                        started;
  logic signed [LAG_SUM_W-1:0] mean_check;
  logic signed [LAG_SUM_W-1:0] power_check;
  logic signed [LAG_SUM_W-1:0] lag_check;
  sum_t                        removed_check[   REMOVED];
  cross_t                      all_check    [  ALL_LANE];
  logic signed [LAG_SUM_W-1:0] field_held   [FIELD_SUMS];
  sum_t                        removed_held [   REMOVED];
  cross_t                      all_held     [  ALL_LANE];
  logic                        carry_held;
  logic                        sums_match;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started <= 1'b0;
    end else if (start) begin
      started <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      mean_check  <= '0;
      power_check <= '0;
      lag_check   <= '0;
      for (int index = 0; index < REMOVED; index++) begin
        removed_check[index] <= '0;
      end
      all_check[ALL_NEAR] <= all_start[ALL_NEAR];
      all_check[ALL_WIDE] <= all_start[ALL_WIDE];
    end else begin
      if (pass1_f1) begin
        mean_check  <= mean_check + LAG_SUM_W'(f1_mean);
        power_check <= power_check + $signed(LAG_SUM_W'(f1_power));
        lag_check   <= lag_check + LAG_SUM_W'(f1_lag);
      end
      if (pass1_f4) begin
        for (int index = 0; index < REMOVED; index++) begin
          removed_check[index] <= removed_check[index] + SUM_W'(f4_removed[index]);
        end
      end
      if (pass1_f3) begin
        all_check[ALL_NEAR] <= all_check[ALL_NEAR] - X_W'(f3_near);
        all_check[ALL_WIDE] <= all_check[ALL_WIDE] - X_W'(f3_wide);
      end
    end
  end

  always_comb begin
    carry_held = 1'b0;
    sums_match = 1'b1;
    for (int index = 0; index < FIELD_SUMS; index++) begin
      field_held[index] = field_sum[index] + (LAG_SUM_W'(field_low_q[index][FIELD_LOW_W]) << FIELD_LOW_W);
      carry_held |= field_low_q[index][FIELD_LOW_W];
    end
    for (int index = 0; index < REMOVED; index++) begin
      removed_held[index] = removed_sum[index] + (SUM_W'(removed_low_q[index][SUM_LOW_W]) << SUM_LOW_W);
      carry_held |= removed_low_q[index][SUM_LOW_W];
      sums_match &= removed_held[index] == removed_check[index];
    end
    for (int index = 0; index < ALL_LANE; index++) begin
      all_held[index] = {all_high_q[index], all_low_q[index][X_LOW_W-1:0]}
          + (X_W'(all_low_q[index][X_LOW_W]) << X_LOW_W);
      carry_held |= all_low_q[index][X_LOW_W];
      sums_match &= all_held[index] == all_check[index];
    end
  end

  a_lane_sums :
  assert property (@(posedge clk) disable iff (check_off) started |-> field_held[SUM_MEAN] == mean_check
      && field_held[SUM_POWER] == power_check && field_held[SUM_LAG] == lag_check && sums_match)
  else $error("chg_error_front: split accumulation of a lane sum is wrong");

  a_sums_whole :
  assert property (@(posedge clk) disable iff (check_off) !start && !pass1_f1 && !pass1_f3
      && !pass1_f4 |=> !carry_held)
  else $error("chg_error_front: a lane sum carry was not taken in");
`endif

endmodule
