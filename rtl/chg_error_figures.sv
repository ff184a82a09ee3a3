// ============================================================================
// chg_error_figures.sv : pass 1 weights, normal matrix, freezes and shifts
// ============================================================================

module chg_error_figures #(
    parameter chg_pkg::chg_cfg_t CFG = chg_pkg::CFG_DEFAULT
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    // settings and block figures
    input  logic        [     chg_pkg::SHIFT_W-1:0] b_det_shift,
    input  logic        [     chg_pkg::SHIFT_W-1:0] b_sens_shift,
    input  logic        [     chg_pkg::SHIFT_W-1:0] s_sens_shift,
    input  logic                                    lag_three,
    input  logic                                    p_positive,
    input  logic                                    magnitude,
    // normalized correlations, taken at load
    input  logic                                    load,
    input  logic signed [  chg_pkg::err_w(CFG)-1:0] r0_in,
    input  logic signed [  chg_pkg::err_w(CFG)-1:0] r1_in,
    input  logic signed [  chg_pkg::err_w(CFG)-1:0] rd_in,
    input  logic signed [  chg_pkg::err_w(CFG)-1:0] rn_in,
    input  logic signed [  chg_pkg::err_w(CFG)-1:0] rw_in,
    // pass 2 factors
    output logic signed [  chg_pkg::err_w(CFG)-1:0] r0,
    output logic signed [  chg_pkg::err_w(CFG)-1:0] r1,
    output logic signed [    chg_pkg::err_w(CFG):0] w_s1,
    output logic signed [    chg_pkg::err_w(CFG):0] w_sf,
    output logic signed [    chg_pkg::err_w(CFG):0] b_power,
    output logic signed [    chg_pkg::err_w(CFG):0] b_pair,
    output logic signed [    chg_pkg::err_w(CFG):0] b_far,
    // verdict fields
    output logic                                    done,
    output logic                                    b_freeze,
    output logic                                    s_freeze,
    output logic                                    b_alt_hold,
    output logic signed [chg_pkg::STEP_SHIFT_W-1:0] shift_g,
    output logic signed [chg_pkg::STEP_SHIFT_W-1:0] shift_s,
    output logic signed [chg_pkg::STEP_SHIFT_W-1:0] shift_b
);

  localparam int LANES = CFG.lanes;
  localparam int COEF_W = CFG.coef_w;
  localparam int EF = chg_pkg::err_frac(CFG);
  localparam int EW = chg_pkg::err_w(CFG);
  localparam int WW = EW + 1;
  localparam int PW = EF + 8;
  localparam int HW = COEF_W + 16;
  localparam int DW = EF + 22;
  localparam int STEP_SHIFT_W = chg_pkg::STEP_SHIFT_W;

  // own-lane entries hold up to seven products, so the freeze factors take
  // PW + 3 bits and set the width of the shared multiplier
  localparam int H_W = PW + 3;
  localparam int FACTOR_W = H_W;
  localparam int PRODUCT_W = 2 * FACTOR_W;
  localparam int FLOOR_W = PRODUCT_W - EF;
  localparam int MULT_LATENCY = 4;
  localparam int TERM_W = PW + 1;

  localparam int R_SHIFT_G = 5;

  // the S row bound is 8 a_S^2, plus 4 c_f(S, S) in magnitude mode
  localparam int S_ROW_SCALE = 3;
  localparam int S_FAR_SCALE = 2;

  // ==========================================================================
  // Schedule (phase 0 is the cycle after load)
  // ==========================================================================

  // serial products, in issue order
  localparam int P_GG = 0;
  localparam int P_GB = 1;
  localparam int P_BB = 2;
  localparam int ONE_GG = 3;
  localparam int ONE_GB = 4;
  localparam int ONE_BB = 5;
  localparam int FAR_GG = 6;
  localparam int FAR_GB = 7;
  localparam int FAR_BB = 8;
  localparam int NET_PAIR = 9;
  localparam int NET_FAR = 10;
  localparam int ONE_SB = 11;
  localparam int FAR_SB = 12;
  localparam int S_GAIN = 13;
  localparam int WEIGHT_PRODUCTS = 14;
  localparam int S_ROW = 14;
  localparam int S_FAR = 15;
  localparam int FIRST_PRODUCTS = 16;
  localparam int DET_GB = 16;
  localparam int DET_CROSS = 17;
  localparam int DET_FLOOR = 18;
  localparam int PRODUCTS = 19;
  localparam int TAG_W = $clog2(PRODUCTS);

  // A product issued at phase p is in its slot from phase p + ISSUE_TO_SLOT.
  localparam int ISSUE_TO_SLOT = MULT_LATENCY + 3;
  localparam int WEIGHT_PHASE = 0;
  localparam int FIRST_ISSUE = 1;
  localparam int ENTRY_PHASE = FIRST_ISSUE + FAR_BB + ISSUE_TO_SLOT;
  localparam int DET_ISSUE = ENTRY_PHASE + 1;
  localparam int NET_PHASE = FIRST_ISSUE + NET_FAR + ISSUE_TO_SLOT;
  localparam int SENS_PHASE = ENTRY_PHASE + 1;
  localparam int ROW_PHASE = FIRST_ISSUE + FAR_SB + ISSUE_TO_SLOT;
  localparam int GAIN_PHASE = FIRST_ISSUE + S_GAIN + ISSUE_TO_SLOT;
  localparam int SPAN_PHASE = WEIGHT_PHASE + 1;
  localparam int S_ROW_PHASE = FIRST_ISSUE + S_FAR + ISSUE_TO_SLOT;
  localparam int DET_PHASE = DET_ISSUE + (DET_FLOOR - DET_GB) + ISSUE_TO_SLOT;
  localparam int LAST_PHASE = DET_PHASE + 1;
  localparam int PHASE_W = $clog2(LAST_PHASE + 2);

  logic               running_q;
  logic [PHASE_W-1:0] phase_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      phase_q   <= '0;
    end else if (load) begin
      running_q <= 1'b1;
      phase_q   <= '0;
    end else if (running_q) begin
      running_q <= phase_q != PHASE_W'(LAST_PHASE);
      phase_q   <= phase_q + 1'b1;
    end
  end

  function automatic logic at_phase(int phase);
    return running_q && int'(phase_q) == phase;
  endfunction

  // ==========================================================================
  // Correlations and gradient weights
  // ==========================================================================

  typedef logic signed [EW-1:0] norm_t;
  typedef logic signed [WW-1:0] weight_t;

  // Weights saturate from the width of c_P(G, B) - h_GB, which is the pair
  // and far part of h_GB negated and fits one bit over the entry.
  localparam int NET_W = H_W + 1;

  typedef logic signed [NET_W-1:0] net_t;

  localparam net_t WEIGHT_LIMIT = NET_W'((64'sd1 <<< (WW - 1)) - 1);

  function automatic weight_t sat_weight(net_t value);
    if (value > WEIGHT_LIMIT) begin
      return WW'(WEIGHT_LIMIT);
    end else if (value < -WEIGHT_LIMIT) begin
      return WW'(-WEIGHT_LIMIT);
    end
    return WW'(value);
  endfunction

  norm_t r0_q;
  norm_t r1_q;
  norm_t rd_q;
  norm_t rn_q;
  norm_t rw_q;
  norm_t r2;

  always_ff @(posedge clk) begin
    if (load) begin
      r0_q <= r0_in;
      r1_q <= r1_in;
      rd_q <= rd_in;
      rn_q <= rn_in;
      rw_q <= rw_in;
    end
  end

  assign r2 = lag_three ? rn_q : rd_q;

  // With two lanes the pair sums of G and B and the far difference of S
  // cancel between the lanes.
  localparam bit TWO = LANES == 2;

  weight_t w_gp_q;
  weight_t w_g1_q;
  weight_t w_gd_q;
  weight_t w_s1_q;
  weight_t w_sd_q;
  weight_t w_bp_q;
  weight_t w_b1_q;
  weight_t w_bd_q;

  always_ff @(posedge clk) begin
    if (at_phase(WEIGHT_PHASE)) begin
      w_gp_q <= sat_weight(NET_W'(r0_q) <<< 1);
      w_g1_q <= TWO ? '0 : WW'(r1_q);
      w_gd_q <= WW'(rd_q);
      w_s1_q <= sat_weight(NET_W'(r0_q) - NET_W'(r2));
      w_sd_q <= TWO ? '0 : sat_weight(NET_W'(rn_q) - NET_W'(rw_q));
      w_bp_q <= sat_weight(NET_W'(r1_q) <<< 2);
      w_b1_q <= TWO ? '0 : sat_weight(NET_W'(r0_q) + NET_W'(r2));
      w_bd_q <= sat_weight(NET_W'(rn_q) + NET_W'(rw_q));
    end
  end

  // The far term of e_s takes w_sd at sixteen lanes and a zero weight below,
  // where the far differences add noise and no view of the skew that the
  // pair term lacks. The far products of B keep w_sd on every build.
  localparam bit FAR_SKEW = LANES == 16;

  assign w_sf = FAR_SKEW ? w_sd_q : '0;

  // a_S = |w_s1| + |w_sf| in sign mode and |w_s1| in magnitude mode, for
  // the S row bound
  typedef logic [WW-1:0] span_t;

  span_t s_span_q;
  span_t s_far_size;

  assign s_far_size = magnitude ? '0 : span_t'(w_sf[WW-1] ? -w_sf : w_sf);

  always_ff @(posedge clk) begin
    if (at_phase(SPAN_PHASE)) begin
      s_span_q <= span_t'(w_s1_q[WW-1] ? -w_s1_q : w_s1_q) + s_far_size;
    end
  end

  assign r0   = r0_q;
  assign r1   = r1_q;
  assign w_s1 = w_s1_q;

  // ==========================================================================
  // Shared multiplier
  // ==========================================================================

  typedef logic signed [FACTOR_W-1:0] factor_t;
  typedef logic signed [PW-1:0] prod_t;
  typedef logic signed [H_W-1:0] entry_t;
  typedef logic signed [DW-1:0] wide_prod_t;

  prod_t      slot_q    [         WEIGHT_PRODUCTS];
  wide_prod_t det_slot_q[PRODUCTS-WEIGHT_PRODUCTS];
  entry_t     h_g_q;
  entry_t     h_b_q;
  entry_t     h_gb_q;
  entry_t     p2;

  assign p2 = H_W'(slot_q[P_GG] >>> 2);

  // operand select by issue phase
  logic                issue;
  logic    [TAG_W-1:0] issue_tag;
  factor_t             issue_a;
  factor_t             issue_b;

  always_comb begin
    issue     = 1'b0;
    issue_tag = '0;
    issue_a   = '0;
    issue_b   = '0;
    if (running_q && phase_q >= PHASE_W'(FIRST_ISSUE)
        && phase_q < PHASE_W'(FIRST_ISSUE + FIRST_PRODUCTS)) begin
      issue     = 1'b1;
      issue_tag = TAG_W'(phase_q - PHASE_W'(FIRST_ISSUE));
    end else if (running_q && phase_q >= PHASE_W'(DET_ISSUE)
        && phase_q < PHASE_W'(DET_ISSUE + PRODUCTS - DET_GB)) begin
      issue     = 1'b1;
      issue_tag = TAG_W'(phase_q - PHASE_W'(DET_ISSUE)) + TAG_W'(DET_GB);
    end
    case (issue_tag)
      TAG_W'(P_GG): begin
        issue_a = FACTOR_W'(w_gp_q);
        issue_b = FACTOR_W'(w_gp_q);
      end
      TAG_W'(P_GB): begin
        issue_a = FACTOR_W'(w_gp_q);
        issue_b = FACTOR_W'(w_bp_q);
      end
      TAG_W'(P_BB): begin
        issue_a = FACTOR_W'(w_bp_q);
        issue_b = FACTOR_W'(w_bp_q);
      end
      TAG_W'(ONE_GG): begin
        issue_a = FACTOR_W'(w_g1_q);
        issue_b = FACTOR_W'(w_g1_q);
      end
      TAG_W'(ONE_GB): begin
        issue_a = FACTOR_W'(w_g1_q);
        issue_b = FACTOR_W'(w_b1_q);
      end
      TAG_W'(ONE_BB): begin
        issue_a = FACTOR_W'(w_b1_q);
        issue_b = FACTOR_W'(w_b1_q);
      end
      TAG_W'(FAR_GG): begin
        issue_a = FACTOR_W'(w_gd_q);
        issue_b = FACTOR_W'(w_gd_q);
      end
      TAG_W'(FAR_GB): begin
        issue_a = FACTOR_W'(w_gd_q);
        issue_b = FACTOR_W'(w_bd_q);
      end
      TAG_W'(FAR_BB): begin
        issue_a = FACTOR_W'(w_bd_q);
        issue_b = FACTOR_W'(w_bd_q);
      end
      TAG_W'(NET_PAIR): begin
        issue_a = FACTOR_W'(w_gp_q);
        issue_b = FACTOR_W'(w_b1_q);
      end
      TAG_W'(NET_FAR): begin
        issue_a = FACTOR_W'(w_gp_q);
        issue_b = FACTOR_W'(w_bd_q);
      end
      TAG_W'(ONE_SB): begin
        issue_a = FACTOR_W'(w_s1_q);
        issue_b = FACTOR_W'(w_b1_q);
      end
      TAG_W'(FAR_SB): begin
        issue_a = FACTOR_W'(w_sd_q);
        issue_b = FACTOR_W'(w_bd_q);
      end
      TAG_W'(S_GAIN): begin
        issue_a = FACTOR_W'(r0_q);
        issue_b = FACTOR_W'(w_s1_q);
      end
      TAG_W'(S_ROW): begin
        issue_a = FACTOR_W'(s_span_q);
        issue_b = FACTOR_W'(s_span_q);
      end
      TAG_W'(S_FAR): begin
        issue_a = FACTOR_W'(w_sf);
        issue_b = FACTOR_W'(w_sf);
      end
      TAG_W'(DET_GB): begin
        issue_a = h_g_q;
        issue_b = h_b_q;
      end
      TAG_W'(DET_CROSS): begin
        issue_a = h_gb_q;
        issue_b = h_gb_q;
      end
      TAG_W'(DET_FLOOR): begin
        issue_a = h_g_q;
        issue_b = p2;
      end
      default: ;
    endcase
  end

  // The operands are registered, and the tag travels beside the product.
  localparam int TAG_STAGES = MULT_LATENCY + 2;

  logic                     operand_valid_q;
  factor_t                  operand_a_q;
  factor_t                  operand_b_q;
  logic    [TAG_STAGES-1:0] tag_valid_q;
  logic    [     TAG_W-1:0] tag_q           [TAG_STAGES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      operand_valid_q <= 1'b0;
      tag_valid_q     <= '0;
    end else begin
      operand_valid_q <= issue;
      tag_valid_q     <= {tag_valid_q[TAG_STAGES-2:0], issue};
    end
  end

  always_ff @(posedge clk) begin
    operand_a_q <= issue_a;
    operand_b_q <= issue_b;
    tag_q[0]    <= issue_tag;
    for (int stage = 1; stage < TAG_STAGES; stage++) begin
      tag_q[stage] <= tag_q[stage-1];
    end
  end

  logic                        product_valid;
  logic signed [PRODUCT_W-1:0] product;

  chg_error_mult #(
      .A_W    (FACTOR_W),
      .B_W    (FACTOR_W),
      .LATENCY(MULT_LATENCY)
  ) u_mult (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (operand_valid_q),
      .a        (operand_a_q),
      .b        (operand_b_q),
      .out_valid(product_valid),
      .product  (product)
  );

  // trunc(a * b, EF) as the floor plus one for a negative product with
  // nonzero low bits; saturation is decided on the floor
  logic signed [FLOOR_W-1:0] floor_q;
  logic                      round_q;

  always_ff @(posedge clk) begin
    floor_q <= FLOOR_W'(product >>> EF);
    round_q <= product[PRODUCT_W-1] && |product[EF-1:0];
  end

  function automatic logic signed [FLOOR_W-1:0] limit_of(int bits);
    return (FLOOR_W'(1) <<< (bits - 1)) - 1'b1;
  endfunction

  localparam logic signed [FLOOR_W-1:0] PW_LIMIT = limit_of(PW);
  localparam logic signed [FLOOR_W-1:0] DW_LIMIT = limit_of(DW);

  logic signed [FLOOR_W-1:0] rounded;
  logic signed [FLOOR_W-1:0] limit;
  logic signed [FLOOR_W-1:0] limited;

  assign rounded = floor_q + FLOOR_W'(round_q);
  assign limit   = (tag_q[TAG_STAGES-1] < TAG_W'(WEIGHT_PRODUCTS)) ? PW_LIMIT : DW_LIMIT;
  assign limited = (floor_q > limit) ? limit : (floor_q < -limit) ? -limit : rounded;

  always_ff @(posedge clk) begin
    if (tag_valid_q[TAG_STAGES-1]) begin
      for (int index = 0; index < WEIGHT_PRODUCTS; index++) begin
        if (tag_q[TAG_STAGES-1] == TAG_W'(index)) begin
          slot_q[index] <= PW'(limited);
        end
      end
      for (int index = WEIGHT_PRODUCTS; index < PRODUCTS; index++) begin
        if (tag_q[TAG_STAGES-1] == TAG_W'(index)) begin
          det_slot_q[index-WEIGHT_PRODUCTS] <= DW'(limited);
        end
      end
    end
  end

  // ==========================================================================
  // Normal matrix entries
  // ==========================================================================

  // Own-lane entries E(G, G, 0), E(B, B, 0) and E(G, B, 0). With two lanes
  // the far products fall on distance 0 twice more.
  function automatic entry_t own_entry(prod_t power_part, prod_t pair_part, prod_t far_part);
    entry_t total;
    total = H_W'(power_part) + (H_W'(pair_part) <<< 1) + (H_W'(far_part) <<< 1);
    if (TWO) begin
      total = total + (H_W'(far_part) <<< 1);
    end
    return total;
  endfunction

  always_ff @(posedge clk) begin
    if (at_phase(ENTRY_PHASE)) begin
      h_g_q  <= own_entry(slot_q[P_GG], slot_q[ONE_GG], slot_q[FAR_GG]);
      h_b_q  <= own_entry(slot_q[P_BB], slot_q[ONE_BB], slot_q[FAR_BB]);
      h_gb_q <= own_entry(slot_q[P_GB], slot_q[ONE_GB], slot_q[FAR_GB]);
    end
  end

  // ==========================================================================
  // B weights net of G
  // ==========================================================================

  net_t    net_power_q;
  weight_t b_power_q;
  weight_t b_pair_q;
  weight_t b_far_q;

  always_ff @(posedge clk) begin
    if (at_phase(NET_PHASE - 1)) begin
      net_power_q <= NET_W'(slot_q[P_GB]) - NET_W'(h_gb_q);
    end
    if (at_phase(NET_PHASE)) begin
      b_power_q <= sat_weight(net_power_q >>> 2);
      b_pair_q  <= sat_weight(NET_W'(slot_q[NET_PAIR]) >>> 2);
      b_far_q   <= sat_weight(NET_W'(slot_q[NET_FAR]) >>> 2);
    end
  end

  assign b_power = b_power_q;
  assign b_pair  = b_pair_q;
  assign b_far   = b_far_q;

  // ==========================================================================
  // Row sum of B
  // ==========================================================================

  // Entries at other distances, by field of the other lane: x and y are the
  // two entries of one sign pattern, which count twice (distance k and
  // LANES - k). Residues that coincide are added first.
  localparam int FIELDS = 3;

  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic [HW-1:0] row_t;

  prod_t pair_cross[FIELDS];
  prod_t far_cross [FIELDS];
  term_t x_term    [FIELDS];
  term_t y_term    [FIELDS];

  assign pair_cross[0] = slot_q[ONE_GB];
  assign pair_cross[1] = slot_q[ONE_SB];
  assign pair_cross[2] = slot_q[ONE_BB];
  assign far_cross[0]  = slot_q[FAR_GB];
  assign far_cross[1]  = slot_q[FAR_SB];
  assign far_cross[2]  = slot_q[FAR_BB];

  always_comb begin
    for (int field = 0; field < FIELDS; field++) begin
      if (LANES == 2) begin
        x_term[field] = (field == 1) ? '0 : TERM_W'(pair_cross[field]);
        y_term[field] = '0;
      end else if (LANES == 4 && lag_three) begin
        x_term[field] = (field == 1) ? TERM_W'(pair_cross[field]) - TERM_W'(far_cross[field])
                                     : TERM_W'(pair_cross[field]) + TERM_W'(far_cross[field]);
        y_term[field] = '0;
      end else if (LANES == 4) begin
        x_term[field] = TERM_W'(pair_cross[field]);
        y_term[field] = (field == 1) ? '0 : TERM_W'(far_cross[field]);
      end else begin
        x_term[field] = TERM_W'(pair_cross[field]);
        y_term[field] = TERM_W'(far_cross[field]);
      end
    end
  end

  function automatic row_t absolute(logic signed [H_W-1:0] value);
    return HW'(value[H_W-1] ? -value : value);
  endfunction

  localparam int ROW_TERMS = 2 + 2 * FIELDS;

  logic signed [H_W-1:0] row_in    [ROW_TERMS];
  row_t                  row_abs_q [ROW_TERMS];
  row_t                  row_part_q[        4];
  row_t                  row_half_q[        2];
  row_t                  row_b_q;

  always_comb begin
    row_in[0] = h_gb_q;
    row_in[1] = h_b_q;
    for (int field = 0; field < FIELDS; field++) begin
      row_in[2+2*field] = H_W'(x_term[field]);
      row_in[3+2*field] = H_W'(y_term[field]);
    end
  end

  // magnitudes, pairs, halves and the row sum in one stage each
  always_ff @(posedge clk) begin
    if (at_phase(ROW_PHASE)) begin
      for (int index = 0; index < ROW_TERMS; index++) begin
        row_abs_q[index] <= absolute(row_in[index]);
      end
    end
    if (at_phase(ROW_PHASE + 1)) begin
      row_part_q[0] <= row_abs_q[0] + row_abs_q[1];
      for (int field = 0; field < FIELDS; field++) begin
        row_part_q[1+field] <= (row_abs_q[2+2*field] + row_abs_q[3+2*field]) << 1;
      end
    end
    if (at_phase(ROW_PHASE + 2)) begin
      row_half_q[0] <= row_part_q[0] + row_part_q[1];
      row_half_q[1] <= row_part_q[2] + row_part_q[3];
    end
    if (at_phase(ROW_PHASE + 3)) begin
      row_b_q <= row_half_q[0] + row_half_q[1];
    end
  end

  // ==========================================================================
  // Freezes and step shifts
  // ==========================================================================

  localparam int SENS_W = PW + 3;

  logic signed [SENS_W-1:0] b_sens;
  logic signed [SENS_W-1:0] p2_wide;
  logic                     b_sens_low_q;
  logic                     s_gain_low_q;

  assign b_sens  = SENS_W'(slot_q[P_BB]) + (SENS_W'(slot_q[FAR_BB]) <<< 1);
  assign p2_wide = SENS_W'(p2);

  always_ff @(posedge clk) begin
    if (at_phase(SENS_PHASE)) begin
      b_sens_low_q <= b_sens < (p2_wide >>> b_sens_shift);
    end
    if (at_phase(GAIN_PHASE)) begin
      s_gain_low_q <= SENS_W'(slot_q[S_GAIN]) < (p2_wide >>> s_sens_shift);
    end
  end

  // det < floor as the sign of det - floor, summed in halves over two phases
  localparam int DET_W = DW + 2;
  localparam int DET_LOW_W = DET_W / 2;
  localparam int DET_HIGH_W = DET_W - DET_LOW_W;

  logic [     DET_W-1:0] det_plus;
  logic [     DET_W-1:0] det_minus;
  logic [     DET_W-1:0] det_floor_inverse;
  logic [           1:0] det_carry;
  logic [           1:0] det_carry_q;
  logic [DET_HIGH_W-1:0] det_high_q;
  logic [DET_HIGH_W-1:0] det_high;

  assign det_plus = DET_W'(det_slot_q[DET_GB-WEIGHT_PRODUCTS]);
  assign det_minus = ~DET_W'(det_slot_q[DET_CROSS-WEIGHT_PRODUCTS]);
  assign det_floor_inverse = ~(DET_W'(det_slot_q[DET_FLOOR-WEIGHT_PRODUCTS]) >>> b_det_shift);

  // only the sign is needed, so the low half keeps just its carry
  assign det_carry = 2'(((DET_LOW_W + 2)'(det_plus[DET_LOW_W-1:0])
      + (DET_LOW_W + 2)'(det_minus[DET_LOW_W-1:0])
      + (DET_LOW_W + 2)'(det_floor_inverse[DET_LOW_W-1:0]) + (DET_LOW_W + 2)'(2)) >> DET_LOW_W);

  always_ff @(posedge clk) begin
    if (at_phase(DET_PHASE)) begin
      det_carry_q <= det_carry;
      det_high_q  <= det_plus[DET_W-1:DET_LOW_W] + det_minus[DET_W-1:DET_LOW_W]
          + det_floor_inverse[DET_W-1:DET_LOW_W];
    end
  end

  assign det_high = det_high_q + DET_HIGH_W'(det_carry_q);

  // leading ones of the S and B row bounds
  localparam int ROW_POS_W = $clog2(HW);

  row_t                 s_row;
  row_t                 s_far_row;
  logic                 s_row_found;
  logic [ROW_POS_W-1:0] s_row_position;
  logic                 row_found;
  logic [ROW_POS_W-1:0] row_position;

  // c_f(S, S) never reaches the PW limit, so its DW slot holds prod() exactly
  assign s_far_row = magnitude ? HW'(det_slot_q[S_FAR-WEIGHT_PRODUCTS]) << S_FAR_SCALE : '0;
  assign s_row = (HW'(det_slot_q[S_ROW-WEIGHT_PRODUCTS]) << S_ROW_SCALE) + s_far_row;

  chg_lead_one #(
      .WIDTH(HW)
  ) u_s_row_lead (
      .value   (s_row),
      .found   (s_row_found),
      .position(s_row_position)
  );

  chg_lead_one #(
      .WIDTH(HW)
  ) u_row_lead (
      .value   (row_b_q),
      .found   (row_found),
      .position(row_position)
  );

  logic signed [STEP_SHIFT_W-1:0] shift_s_q;
  logic signed [STEP_SHIFT_W-1:0] shift_b_q;

  always_ff @(posedge clk) begin
    if (at_phase(S_ROW_PHASE)) begin
      shift_s_q <= s_row_found ? STEP_SHIFT_W'(s_row_position) - STEP_SHIFT_W'(COEF_W) : '0;
    end
    if (at_phase(ROW_PHASE + 4)) begin
      shift_b_q <= row_found ? STEP_SHIFT_W'(row_position) - STEP_SHIFT_W'(COEF_W) : '0;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  logic done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q     <= 1'b0;
      b_freeze   <= 1'b0;
      s_freeze   <= 1'b0;
      b_alt_hold <= 1'b0;
      shift_s    <= '0;
      shift_b    <= '0;
    end else begin
      done_q <= at_phase(LAST_PHASE);
      if (at_phase(LAST_PHASE)) begin
        b_freeze   <= p_positive && (det_high[DET_HIGH_W-1] || b_sens_low_q);
        s_freeze   <= p_positive && s_gain_low_q;
        b_alt_hold <= p_positive && lag_three;
        shift_s    <= shift_s_q;
        shift_b    <= shift_b_q;
      end
    end
  end

  assign done    = done_q;
  assign shift_g = STEP_SHIFT_W'(R_SHIFT_G);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // The Verilator lint takes a reset named in disable iff as a synchronous use
  // of it, so the checks are disabled through a copy.
  logic check_off;

  assign check_off = !rst_n;

  if (ROW_PHASE + 4 >= LAST_PHASE || GAIN_PHASE >= LAST_PHASE || S_ROW_PHASE >= LAST_PHASE
      || SPAN_PHASE >= FIRST_ISSUE + S_ROW || FIRST_ISSUE + FIRST_PRODUCTS > DET_ISSUE
      || NET_PHASE - 1 <= ENTRY_PHASE || NET_PAIR > NET_FAR)
  begin : g_schedule_check
    $error("chg_error_figures: a figure is late for the verdict");
  end

  a_load_idle :
  assert property (@(posedge clk) disable iff (check_off) load |-> !running_q)
  else $error("chg_error_figures: load while the figures run");

  a_slot_order :
  assert property (@(posedge clk) disable iff (check_off) product_valid |-> tag_valid_q[TAG_STAGES-2])
  else $error("chg_error_figures: product and tag out of step");

  // every product issued exactly once in a sequence
  logic [TAG_W:0] issue_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_count_q <= '0;
    end else if (load) begin
      issue_count_q <= '0;
    end else if (issue) begin
      issue_count_q <= issue_count_q + 1'b1;
    end
  end

  a_issue_count :
  assert property (@(posedge clk) disable iff (check_off) running_q && phase_q == PHASE_W'(
      LAST_PHASE) |-> issue_count_q == (TAG_W + 1)'(PRODUCTS))
  else $error("chg_error_figures: products issued other than once each");

  // the det comparison against a single subtract
  logic signed [DET_W-1:0] det_check;
  logic signed [DET_W-1:0] det_check_q;

  assign det_check = DET_W'(det_slot_q[DET_GB-WEIGHT_PRODUCTS])
      - DET_W'(det_slot_q[DET_CROSS-WEIGHT_PRODUCTS])
      - (DET_W'(det_slot_q[DET_FLOOR-WEIGHT_PRODUCTS]) >>> b_det_shift);

  // The phase is decoded outside the property, because a function call
  // there reads the variables after the clock edge in the simulator.
  logic check_last;

  assign check_last = at_phase(LAST_PHASE);

  always_ff @(posedge clk) begin
    det_check_q <= det_check;
  end

  a_det_split :
  assert property (@(posedge clk) disable iff (check_off) check_last
      |-> det_high[DET_HIGH_W-1] == det_check_q[DET_W-1])
  else $error("chg_error_figures: split det comparison is wrong");

  // a_S^2 stays below 2^(2 WW), so 8 a_S^2 fits HW bits unshortened
  logic check_s_row;

  assign check_s_row = at_phase(S_ROW_PHASE);

  a_s_row_fits :
  assert property (@(posedge clk) disable iff (check_off) check_s_row
      |-> det_slot_q[S_ROW-WEIGHT_PRODUCTS] >= 0
      && det_slot_q[S_ROW-WEIGHT_PRODUCTS] < (DW'(1) <<< (HW - S_ROW_SCALE)))
  else $error("chg_error_figures: S row bound out of its width");

  // a_S and c_f(S, S) from the weights sent to pass 2, whose far weight is
  // zero below sixteen lanes
  localparam int SPAN_CHECK_W = 2 * WW + 4;

  function automatic logic [SPAN_CHECK_W-1:0] size_of(weight_t value);
    return value[WW-1] ? -SPAN_CHECK_W'(value) : SPAN_CHECK_W'(value);
  endfunction

  logic [SPAN_CHECK_W-1:0] span_check;
  logic [SPAN_CHECK_W-1:0] far_check;
  logic [SPAN_CHECK_W-1:0] row_check;

  assign span_check = size_of(w_s1) + (magnitude ? '0 : size_of(w_sf));
  assign far_check = (size_of(w_sf) * size_of(w_sf)) >> EF;
  assign row_check  = (((span_check * span_check) >> EF) << S_ROW_SCALE)
      + (magnitude ? far_check << S_FAR_SCALE : '0);

  a_s_row_value :
  assert property (@(posedge clk) disable iff (check_off) check_s_row
      |-> SPAN_CHECK_W'(det_slot_q[S_ROW-WEIGHT_PRODUCTS]) == (span_check * span_check) >> EF
      && (FAR_SKEW || w_sf == '0))
  else $error("chg_error_figures: S row bound differs from a_S squared");

  a_s_far_value :
  assert property (@(posedge clk) disable iff (check_off) check_s_row
      |-> SPAN_CHECK_W'(det_slot_q[S_FAR-WEIGHT_PRODUCTS]) == far_check
      && far_check <= SPAN_CHECK_W'(PW_LIMIT))
  else $error("chg_error_figures: c_f(S, S) differs from w_f(S) squared or passed the PW limit");

  a_s_row_sum :
  assert property (@(posedge clk) disable iff (check_off) check_s_row
      |-> SPAN_CHECK_W'(s_row) == row_check)
  else $error("chg_error_figures: S row bound lost bits in its sum");

  // the net B weights against the specification's form in wide arithmetic
  localparam int NET_CHECK_W = DW + 4;

  function automatic logic signed [NET_CHECK_W-1:0] net_of(logic signed [NET_CHECK_W-1:0] value);
    logic signed [NET_CHECK_W-1:0] bound;
    logic signed [NET_CHECK_W-1:0] quarter;
    bound   = (NET_CHECK_W'(1) <<< (WW - 1)) - 1'b1;
    quarter = value >>> 2;
    return (quarter > bound) ? bound : (quarter < -bound) ? -bound : quarter;
  endfunction

  logic check_net;

  assign check_net = at_phase(NET_PHASE + 1);

  a_net_weights :
  assert property (@(posedge clk) disable iff (check_off) check_net
      |-> NET_CHECK_W'(b_power_q) == net_of(
      NET_CHECK_W'(slot_q[P_GB]) - NET_CHECK_W'(h_gb_q)
  ) && NET_CHECK_W'(b_pair_q) == net_of(
      NET_CHECK_W'(slot_q[NET_PAIR])
  ) && NET_CHECK_W'(b_far_q) == net_of(
      NET_CHECK_W'(slot_q[NET_FAR])
  ))
  else $error("chg_error_figures: net B weights out of their form");

  a_shift_range :
  assert property (@(posedge clk) disable iff (check_off) done_q |-> shift_b >= -STEP_SHIFT_W'(
      COEF_W) && shift_s >= -STEP_SHIFT_W'(COEF_W - S_ROW_SCALE))
  else $error("chg_error_figures: step shift out of range");
`endif

endmodule
