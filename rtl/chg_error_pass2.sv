// ============================================================================
// chg_error_pass2.sv : pass 2 products and the e_s and e_b errors
// ============================================================================

module chg_error_pass2 #(
    parameter chg_pkg::chg_cfg_t CFG = chg_pkg::CFG_DEFAULT
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    // block factors
    input  logic signed [ chg_pkg::err_w(CFG)-1:0] r0,
    input  logic signed [ chg_pkg::err_w(CFG)-1:0] r1,
    input  logic signed [   chg_pkg::err_w(CFG):0] w_s1,
    input  logic signed [   chg_pkg::err_w(CFG):0] w_sf,
    input  logic signed [   chg_pkg::err_w(CFG):0] b_power,
    input  logic signed [   chg_pkg::err_w(CFG):0] b_pair,
    input  logic signed [   chg_pkg::err_w(CFG):0] b_far,
    // one lane's normalized values
    input  logic                                   in_valid,
    input  logic signed [ chg_pkg::err_w(CFG)-1:0] s,
    input  logic signed [ chg_pkg::err_w(CFG)-1:0] h,
    input  logic signed [ chg_pkg::err_w(CFG)-1:0] f,
    input  logic signed [ chg_pkg::err_w(CFG)-1:0] e_g,
    input  logic signed [ chg_pkg::err_w(CFG)-1:0] u,
    input  logic signed [ chg_pkg::err_w(CFG)-1:0] v,
    // errors, LATENCY steps after in_valid
    output logic signed [ chg_pkg::err_w(CFG)-1:0] e_s,
    output logic signed [chg_pkg::grad_w(CFG)-1:0] e_b
);

  localparam int EF = chg_pkg::err_frac(CFG);
  localparam int EW = chg_pkg::err_w(CFG);
  localparam int WW = EW + 1;
  localparam int GW = chg_pkg::grad_w(CFG);
  localparam int MULT_LATENCY = 2;
  localparam int PRODUCT_W = WW + EW;
  localparam int DIFF_W = PRODUCT_W + 1;
  localparam int TRUNC_W = DIFF_W - EF;
  localparam int TERM_W = PRODUCT_W - EF;
  localparam int SUM_W = TERM_W + 2;

  // t is ready SKEW_LATENCY steps after in_valid, and the weighted sums
  // take two steps after their products
  localparam int SKEW_LATENCY = MULT_LATENCY + 3;
  localparam int LATENCY = SKEW_LATENCY + MULT_LATENCY + 2;
  localparam int B_DELAY = LATENCY - MULT_LATENCY - 2;

  localparam logic signed [TRUNC_W-1:0] T_LIMIT = TRUNC_W'((64'sd1 <<< (EW - 1)) - 1);
  localparam logic signed [SUM_W-1:0] E_LIMIT = SUM_W'((64'sd1 <<< (EW - 1)) - 1);
  localparam logic signed [SUM_W-1:0] G_LIMIT = SUM_W'((64'sd1 <<< (GW - 1)) - 1);

  // ==========================================================================
  // Multipliers
  // ==========================================================================

  // R0*s, R1*h and the three terms of e_b take the lane's values, and the
  // two terms of e_s follow once t is known
  localparam int MULTS = 7;
  localparam int MULT_SKEW = 0;
  localparam int MULT_NEIGHBOR = 1;
  localparam int MULT_POWER = 2;
  localparam int MULT_PAIR = 3;
  localparam int MULT_FAR = 4;
  localparam int MULT_T = 5;
  localparam int MULT_F = 6;

  logic signed [       WW-1:0] weight   [         MULTS];
  logic signed [       EW-1:0] operand  [         MULTS];
  logic                        mult_in  [         MULTS];
  logic                        out_valid[         MULTS];
  logic signed [PRODUCT_W-1:0] product  [         MULTS];

  logic                        valid_q  [1:SKEW_LATENCY];
  logic signed [       EW-1:0] f_delay  [1:SKEW_LATENCY];
  logic signed [       EW-1:0] t_q;

  assign weight[MULT_SKEW]      = WW'(r0);
  assign operand[MULT_SKEW]     = s;
  assign weight[MULT_NEIGHBOR]  = WW'(r1);
  assign operand[MULT_NEIGHBOR] = h;
  assign weight[MULT_POWER]     = b_power;
  assign operand[MULT_POWER]    = e_g;
  assign weight[MULT_PAIR]      = b_pair;
  assign operand[MULT_PAIR]     = u;
  assign weight[MULT_FAR]       = b_far;
  assign operand[MULT_FAR]      = v;
  assign weight[MULT_T]         = w_s1;
  assign operand[MULT_T]        = t_q;
  assign weight[MULT_F]         = w_sf;
  assign operand[MULT_F]        = f_delay[SKEW_LATENCY];

  always_comb begin
    for (int index = 0; index < MULT_T; index++) begin
      mult_in[index] = in_valid;
    end
    mult_in[MULT_T] = valid_q[SKEW_LATENCY];
    mult_in[MULT_F] = valid_q[SKEW_LATENCY];
  end

  for (genvar index = 0; index < MULTS; index++) begin : g_mult
    chg_error_mult #(
        .A_W    (WW),
        .B_W    (EW),
        .LATENCY(MULT_LATENCY)
    ) u_mult (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (mult_in[index]),
        .a        (weight[index]),
        .b        (operand[index]),
        .out_valid(out_valid[index]),
        .product  (product[index])
    );
  end

  // f waits for t
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 1; stage <= SKEW_LATENCY; stage++) begin
        valid_q[stage] <= 1'b0;
      end
    end else begin
      valid_q[1] <= in_valid;
      for (int stage = 2; stage <= SKEW_LATENCY; stage++) begin
        valid_q[stage] <= valid_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    f_delay[1] <= f;
    for (int stage = 2; stage <= SKEW_LATENCY; stage++) begin
      f_delay[stage] <= f_delay[stage-1];
    end
  end

  // ==========================================================================
  // t
  // ==========================================================================

  // t = R0*s - (R1*h >>> 1), truncated by EF. The difference is split at
  // EF, where it is also truncated. The high part less the borrow of the low
  // part is the floor of the quotient, and a negative quotient with nonzero
  // low bits is rounded up toward zero.
  logic signed [PRODUCT_W-1:0] skew_minuend;
  logic signed [PRODUCT_W-1:0] skew_subtrahend;
  logic        [         EF:0] skew_low_q;
  logic signed [  TRUNC_W-1:0] skew_high_q;
  logic signed [  TRUNC_W-1:0] skew_floor_q;
  logic                        skew_sticky_q;
  logic                        skew_round;

  assign skew_minuend    = product[MULT_SKEW];
  assign skew_subtrahend = product[MULT_NEIGHBOR] >>> 1;
  assign skew_round      = skew_floor_q[TRUNC_W-1] && skew_sticky_q;

  // Saturation is decided on the floor, so it runs beside the rounding. A
  // floor of -T_LIMIT - 1 rounds up at most to -T_LIMIT, the saturated value.
  always_ff @(posedge clk) begin
    skew_low_q    <= {1'b0, skew_minuend[EF-1:0]} - {1'b0, skew_subtrahend[EF-1:0]};
    skew_high_q   <= TRUNC_W'(skew_minuend >>> EF) - TRUNC_W'(skew_subtrahend >>> EF);
    skew_floor_q  <= skew_high_q - TRUNC_W'(skew_low_q[EF]);
    skew_sticky_q <= |skew_low_q[EF-1:0];
    if (skew_floor_q > T_LIMIT) begin
      t_q <= EW'(T_LIMIT);
    end else if (skew_floor_q < -T_LIMIT) begin
      t_q <= EW'(-T_LIMIT);
    end else begin
      t_q <= EW'(skew_floor_q) + EW'(skew_round);
    end
  end

  // ==========================================================================
  // e_s and e_b
  // ==========================================================================

  // Each term is truncated toward zero on its own, as a floor and a round-up
  // bit, and the terms are added and saturated. e_b is formed first and
  // waits for e_s.
  localparam int TERMS = 5;
  localparam int B_TERMS = 3;

  logic signed [TERM_W-1:0] term_floor_q [    TERMS];
  logic        [ TERMS-1:0] term_round_q;
  logic signed [ SUM_W-1:0] skew_sum_q;
  logic signed [ SUM_W-1:0] grad_sum_q;
  logic signed [ SUM_W-1:0] grad_delay   [1:B_DELAY];

  always_ff @(posedge clk) begin
    for (int index = 0; index < TERMS; index++) begin
      term_floor_q[index] <= TERM_W'(product[MULT_POWER+index] >>> EF);
      term_round_q[index] <= product[MULT_POWER+index][PRODUCT_W-1]
          && |product[MULT_POWER+index][EF-1:0];
    end
    grad_sum_q <= SUM_W'(term_floor_q[0]) + SUM_W'(term_floor_q[1]) + SUM_W'(term_floor_q[2])
        + SUM_W'(term_round_q[0]) + SUM_W'(term_round_q[1]) + SUM_W'(term_round_q[2]);
    skew_sum_q <= SUM_W'(term_floor_q[3]) + SUM_W'(term_floor_q[4]) + SUM_W'(term_round_q[3])
        + SUM_W'(term_round_q[4]);
    grad_delay[1] <= grad_sum_q;
    for (int stage = 2; stage <= B_DELAY; stage++) begin
      grad_delay[stage] <= grad_delay[stage-1];
    end
  end

  function automatic logic signed [SUM_W-1:0] limit_sum(logic signed [SUM_W-1:0] value,
                                                        logic signed [SUM_W-1:0] limit);
    return (value > limit) ? limit : (value < -limit) ? -limit : value;
  endfunction

  assign e_s = EW'(limit_sum(skew_sum_q, E_LIMIT));
  assign e_b = GW'(limit_sum(grad_delay[B_DELAY], G_LIMIT));

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // The Verilator lint takes a reset named in disable iff as a synchronous use
  // of it, so the checks are disabled through a copy.
  logic check_off;

  assign check_off = !rst_n;

  if (B_TERMS + 2 != TERMS || MULT_T != MULT_POWER + B_TERMS || B_DELAY < 1) begin : g_term_check
    $error("chg_error_pass2: e_s and e_b terms out of order");
  end

  logic [LATENCY-1:SKEW_LATENCY+MULT_LATENCY] late_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_valid_q <= '0;
    end else begin
      late_valid_q[SKEW_LATENCY+MULT_LATENCY] <= out_valid[MULT_T];
      for (int stage = SKEW_LATENCY + MULT_LATENCY + 1; stage < LATENCY; stage++) begin
        late_valid_q[stage] <= late_valid_q[stage-1];
      end
    end
  end

  for (genvar index = 0; index < MULTS; index++) begin : g_mult_check
    a_mult_valid :
    assert property (@(posedge clk) disable iff (check_off) mult_in[index] |-> ##MULT_LATENCY out_valid[index])
    else $error("chg_error_pass2: multiplier out of step with its input");
  end

  // t, e_s and e_b written as in the specification, against the split forms
  function automatic logic signed [DIFF_W:0] toward_zero(logic signed [DIFF_W:0] value);
    logic signed [DIFF_W:0] magnitude;
    logic signed [DIFF_W:0] quotient;
    magnitude = (value < 0) ? -value : value;
    quotient  = magnitude >>> EF;
    return (value < 0) ? -quotient : quotient;
  endfunction

  function automatic logic signed [DIFF_W:0] limit_to(logic signed [DIFF_W:0] value, int bits);
    logic signed [DIFF_W:0] limit;
    limit = ((DIFF_W + 1)'(1) <<< (bits - 1)) - 1'b1;
    if (value > limit) begin
      return limit;
    end else if (value < -limit) begin
      return -limit;
    end
    return value;
  endfunction

  localparam int T_CHECK_STEPS = SKEW_LATENCY - MULT_LATENCY;
  localparam int CHECK_STEPS = 2;

  logic signed [DIFF_W:0] t_check;
  logic signed [DIFF_W:0] skew_check;
  logic signed [DIFF_W:0] grad_check;
  logic signed [DIFF_W:0] t_check_q   [      1:T_CHECK_STEPS];
  logic signed [DIFF_W:0] skew_check_q[        1:CHECK_STEPS];
  logic signed [DIFF_W:0] grad_check_q[1:CHECK_STEPS+B_DELAY];

  always_comb begin
    t_check = limit_to(
      toward_zero(
        (DIFF_W + 1)'(product[MULT_SKEW]) - ((DIFF_W + 1)'(product[MULT_NEIGHBOR]) >>> 1)
      ),
      EW
    );
    skew_check = limit_to(toward_zero((DIFF_W + 1)'(product[MULT_T])) +
                          toward_zero((DIFF_W + 1)'(product[MULT_F])), EW);
    grad_check = '0;
    for (int index = 0; index < B_TERMS; index++) begin
      grad_check += toward_zero((DIFF_W + 1)'(product[MULT_POWER+index]));
    end
    grad_check = limit_to(grad_check, GW);
  end

  always_ff @(posedge clk) begin
    t_check_q[1]    <= t_check;
    skew_check_q[1] <= skew_check;
    grad_check_q[1] <= grad_check;
    for (int stage = 2; stage <= T_CHECK_STEPS; stage++) begin
      t_check_q[stage] <= t_check_q[stage-1];
    end
    for (int stage = 2; stage <= CHECK_STEPS; stage++) begin
      skew_check_q[stage] <= skew_check_q[stage-1];
    end
    for (int stage = 2; stage <= CHECK_STEPS + B_DELAY; stage++) begin
      grad_check_q[stage] <= grad_check_q[stage-1];
    end
  end

  // The net B weights are formed late in pass 1, and must be settled by the
  // first lane's multiply and held through the last.
  a_b_weights_held :
  assert property (@(posedge clk) disable iff (check_off) in_valid |-> $stable(
      b_power
  ) && $stable(
      b_pair
  ) && $stable(
      b_far
  ))
  else $error("chg_error_pass2: B weights changed during pass 2");

  a_t_value :
  assert property (@(posedge clk) disable iff (check_off) valid_q[SKEW_LATENCY]
      |-> (DIFF_W + 1)'(t_q) == t_check_q[T_CHECK_STEPS])
  else $error("chg_error_pass2: split truncation of t is wrong");

  a_error_value :
  assert property (@(posedge clk) disable iff (check_off) late_valid_q[LATENCY-1]
      |-> (DIFF_W + 1)'(e_s) == skew_check_q[CHECK_STEPS]
      && (DIFF_W + 1)'(e_b) == grad_check_q[CHECK_STEPS+B_DELAY])
  else $error("chg_error_pass2: split truncation of an error is wrong");
`endif

endmodule
