// ============================================================================
// chg_error_pass2.sv : pass 2 products and the e_s and e_b errors
// ============================================================================

module chg_error_pass2 #(
  parameter chg_pkg::chg_cfg_t CFG = chg_pkg::CFG_DEFAULT
) (
  input  logic                                   clk,
  input  logic                                   rst_n,
  // block factors
  input  logic signed [  chg_pkg::err_w(CFG)-1:0] r0,
  input  logic signed [  chg_pkg::err_w(CFG)-1:0] r1,
  input  logic signed [    chg_pkg::err_w(CFG):0] w_bp,
  input  logic signed [    chg_pkg::err_w(CFG):0] w_b1,
  input  logic signed [    chg_pkg::err_w(CFG):0] w_bd,
  // one lane's normalized values
  input  logic                                   in_valid,
  input  logic signed [  chg_pkg::err_w(CFG)-1:0] s,
  input  logic signed [  chg_pkg::err_w(CFG)-1:0] h,
  input  logic signed [  chg_pkg::err_w(CFG)-1:0] e_g,
  input  logic signed [  chg_pkg::err_w(CFG)-1:0] u,
  input  logic signed [  chg_pkg::err_w(CFG)-1:0] v,
  // errors, LATENCY steps after in_valid
  output logic signed [  chg_pkg::err_w(CFG)-1:0] e_s,
  output logic signed [ chg_pkg::grad_w(CFG)-1:0] e_b
);

  localparam int EF = chg_pkg::err_frac(CFG);
  localparam int EW = chg_pkg::err_w(CFG);
  localparam int WW = EW + 1;
  localparam int GW = chg_pkg::grad_w(CFG);
  localparam int MULT_LATENCY = 2;
  localparam int LATENCY = MULT_LATENCY + 2;
  localparam int PRODUCT_W = WW + EW;
  localparam int DIFF_W = PRODUCT_W + 1;
  localparam int TRUNC_W = DIFF_W - EF;
  localparam int TERM_W = PRODUCT_W - EF;
  localparam int GRAD_SUM_W = TERM_W + 2;

  localparam logic signed [TRUNC_W-1:0] E_LIMIT = TRUNC_W'((64'sd1 <<< (EW - 1)) - 1);
  localparam logic signed [GRAD_SUM_W-1:0] G_LIMIT = GRAD_SUM_W'((64'sd1 <<< (GW - 1)) - 1);

  // ==========================================================================
  // Multipliers
  // ==========================================================================

  // R0*s, R1*h and the three terms of e_b
  localparam int MULTS = 5;
  localparam int MULT_SKEW = 0;
  localparam int MULT_NEIGHBOR = 1;
  localparam int MULT_POWER = 2;
  localparam int MULT_PAIR = 3;
  localparam int MULT_FAR = 4;

  logic signed [       WW-1:0] weight   [MULTS];
  logic signed [       EW-1:0] operand  [MULTS];
  logic                        out_valid[MULTS];
  logic signed [PRODUCT_W-1:0] product  [MULTS];

  assign weight[MULT_SKEW]      = WW'(r0);
  assign operand[MULT_SKEW]     = s;
  assign weight[MULT_NEIGHBOR]  = WW'(r1);
  assign operand[MULT_NEIGHBOR] = h;
  assign weight[MULT_POWER]     = w_bp;
  assign operand[MULT_POWER]    = e_g;
  assign weight[MULT_PAIR]      = w_b1;
  assign operand[MULT_PAIR]     = u;
  assign weight[MULT_FAR]       = w_bd;
  assign operand[MULT_FAR]      = v;

  for (genvar index = 0; index < MULTS; index++) begin : g_mult
    chg_error_mult #(
      .A_W    (WW),
      .B_W    (EW),
      .LATENCY(MULT_LATENCY)
    ) u_mult (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .a        (weight[index]),
      .b        (operand[index]),
      .out_valid(out_valid[index]),
      .product  (product[index])
    );
  end

  // ==========================================================================
  // e_s
  // ==========================================================================

  // e_s = R0*s - (R1*h >>> 1), truncated by EF. The difference is split at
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

  always_ff @(posedge clk) begin
    skew_low_q    <= {1'b0, skew_minuend[EF-1:0]} - {1'b0, skew_subtrahend[EF-1:0]};
    skew_high_q   <= TRUNC_W'(skew_minuend >>> EF) - TRUNC_W'(skew_subtrahend >>> EF);
    skew_floor_q  <= skew_high_q - TRUNC_W'(skew_low_q[EF]);
    skew_sticky_q <= |skew_low_q[EF-1:0];
  end

  // Saturation is decided on the floor, so it runs beside the rounding. A
  // floor of -E_LIMIT - 1 rounds up at most to -E_LIMIT, the saturated value.
  always_comb begin
    skew_round = skew_floor_q[TRUNC_W-1] && skew_sticky_q;
    if (skew_floor_q > E_LIMIT) begin
      e_s = EW'(E_LIMIT);
    end else if (skew_floor_q < -E_LIMIT) begin
      e_s = EW'(-E_LIMIT);
    end else begin
      e_s = EW'(skew_floor_q) + EW'(skew_round);
    end
  end

  // ==========================================================================
  // e_b
  // ==========================================================================

  // Each term is truncated toward zero on its own, as a floor and a round-up
  // bit, and the three are added and saturated to GW bits.
  localparam int TERMS = 3;

  logic signed [    TERM_W-1:0] term_floor_q[TERMS];
  logic        [     TERMS-1:0] term_round_q;
  logic signed [GRAD_SUM_W-1:0] grad_sum_q;

  always_ff @(posedge clk) begin
    for (int index = 0; index < TERMS; index++) begin
      term_floor_q[index] <= TERM_W'(product[MULT_POWER+index] >>> EF);
      term_round_q[index] <= product[MULT_POWER+index][PRODUCT_W-1]
          && |product[MULT_POWER+index][EF-1:0];
    end
    grad_sum_q <= GRAD_SUM_W'(term_floor_q[0]) + GRAD_SUM_W'(term_floor_q[1])
        + GRAD_SUM_W'(term_floor_q[2]) + GRAD_SUM_W'(term_round_q[0])
        + GRAD_SUM_W'(term_round_q[1]) + GRAD_SUM_W'(term_round_q[2]);
  end

  always_comb begin
    if (grad_sum_q > G_LIMIT) begin
      e_b = GW'(G_LIMIT);
    end else if (grad_sum_q < -G_LIMIT) begin
      e_b = GW'(-G_LIMIT);
    end else begin
      e_b = GW'(grad_sum_q);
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

  logic [LATENCY-1:MULT_LATENCY] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q[MULT_LATENCY] <= out_valid[MULT_SKEW];
      for (int stage = MULT_LATENCY + 1; stage < LATENCY; stage++) begin
        valid_q[stage] <= valid_q[stage-1];
      end
    end
  end

  for (genvar index = 0; index < MULTS; index++) begin : g_mult_check
    a_mult_valid :
    assert property (@(posedge clk) disable iff (check_off) in_valid |-> ##MULT_LATENCY out_valid[index])
    else $error("chg_error_pass2: multiplier out of step with its input");
  end

  // e_s and e_b written as in the specification, against the split forms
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

  logic signed [DIFF_W:0] skew_check;
  logic signed [DIFF_W:0] grad_check;
  logic signed [DIFF_W:0] skew_check_q;
  logic signed [DIFF_W:0] skew_check_qq;
  logic signed [DIFF_W:0] grad_check_q;
  logic signed [DIFF_W:0] grad_check_qq;

  always_comb begin
    skew_check = limit_to(toward_zero((DIFF_W + 1)'(product[MULT_SKEW])
        - ((DIFF_W + 1)'(product[MULT_NEIGHBOR]) >>> 1)), EW);
    grad_check = '0;
    for (int index = 0; index < TERMS; index++) begin
      grad_check += toward_zero((DIFF_W + 1)'(product[MULT_POWER+index]));
    end
    grad_check = limit_to(grad_check, GW);
  end

  always_ff @(posedge clk) begin
    skew_check_q  <= skew_check;
    skew_check_qq <= skew_check_q;
    grad_check_q  <= grad_check;
    grad_check_qq <= grad_check_q;
  end

  a_error_value :
  assert property (@(posedge clk) disable iff (check_off) valid_q[LATENCY-1]
      |-> (DIFF_W + 1)'(e_s) == skew_check_qq && (DIFF_W + 1)'(e_b) == grad_check_qq)
  else $error("chg_error_pass2: split truncation of an error is wrong");
`endif

endmodule
