// ============================================================================
// chg_lane_fir.sv : three-tap correction filter of one lane
// ============================================================================

module chg_lane_fir #(
    parameter chg_pkg::chg_cfg_t CFG    = chg_pkg::CFG_DEFAULT,
    parameter type               coef_t = logic
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic  [CFG.width-1:0] x_prev,  // D1
    input  logic  [CFG.width-1:0] x_cur,
    input  logic  [CFG.width-1:0] x_next,
    input  coef_t                 coef,    // active bank, used at D3 only
    input  logic                  valid,   // D6 word valid, clears an invalid word
    input  logic                  ovr,     // D6 overrange bit of the lane
    output logic  [CFG.width-1:0] y,       // D7
    output logic                  sat,     // D7
    output logic                  user     // D7, overrange or saturation
);

  localparam int W = CFG.width;
  localparam int C = CFG.coef_w;
  localparam int TF = chg_pkg::tap_frac(CFG);
  localparam int ACC_W = chg_pkg::acc_w(CFG);
  localparam int OUTER_W = W + 1;
  localparam int CENTER_W = C + W;
  localparam int PRODUCT_W = C + OUTER_W;
  localparam int QUOTIENT_W = ACC_W - TF;
  localparam int K_SHIFT = W - 3;

  localparam logic signed [W-1:0] Y_MAX = {1'b0, {(W - 1) {1'b1}}};
  localparam logic signed [W-1:0] Y_MIN = {1'b1, {(W - 1) {1'b0}}};

  // ==========================================================================
  // D2 pre-add
  // ==========================================================================

  logic signed [OUTER_W-1:0] outer_diff_d2;
  logic signed [OUTER_W-1:0] outer_sum_d2;
  logic signed [      W-1:0] x_d2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outer_diff_d2 <= '0;
      outer_sum_d2  <= '0;
      x_d2          <= '0;
    end else begin
      outer_diff_d2 <= {x_next[W-1], x_next} - {x_prev[W-1], x_prev};
      outer_sum_d2  <= {x_next[W-1], x_next} + {x_prev[W-1], x_prev};
      x_d2          <= x_cur;
    end
  end

  // ==========================================================================
  // D3 products with the active bank
  // ==========================================================================

  logic signed [ CENTER_W-1:0] center_d3;
  logic signed [PRODUCT_W-1:0] skew_d3;
  logic signed [PRODUCT_W-1:0] band_d3;
  logic signed [        W-1:0] x_d3;
  logic signed [        C-1:0] offset_d3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      center_d3 <= '0;
      skew_d3   <= '0;
      band_d3   <= '0;
      x_d3      <= '0;
      offset_d3 <= '0;
    end else begin
      center_d3 <= CENTER_W'(coef.g) * CENTER_W'(x_d2);
      skew_d3   <= PRODUCT_W'(coef.s) * PRODUCT_W'(outer_diff_d2);
      band_d3   <= PRODUCT_W'(coef.b) * PRODUCT_W'(outer_sum_d2);
      x_d3      <= x_d2;
      offset_d3 <= coef.k;
    end
  end

  // ==========================================================================
  // D4 partial sums
  // ==========================================================================

  logic signed [ACC_W-1:0] own_d4;
  logic signed [ACC_W-1:0] outer_d4;
  logic signed [    C-1:0] offset_d4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_d4    <= '0;
      outer_d4  <= '0;
      offset_d4 <= '0;
    end else begin
      own_d4    <= (ACC_W'(x_d3) <<< TF) + ACC_W'(center_d3);
      outer_d4  <= ACC_W'(skew_d3) + ACC_W'(band_d3);
      offset_d4 <= offset_d3;
    end
  end

  // ==========================================================================
  // D5 exact sum
  // ==========================================================================

  logic signed [ACC_W-1:0] acc_d5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_d5 <= '0;
    end else begin
      acc_d5 <= own_d4 + outer_d4 - (ACC_W'(offset_d4) <<< K_SHIFT);
    end
  end

  // ==========================================================================
  // D6 rounding and saturation
  // ==========================================================================

  // Half to even: round up above one half, and at exactly one half only when
  // the truncated quotient is odd.
  logic signed [  QUOTIENT_W-1:0] quotient;
  logic                           round_up;
  logic signed [    QUOTIENT_W:0] rounded;
  logic        [QUOTIENT_W-W+1:0] rounded_top;
  logic                           overflow;
  logic signed [           W-1:0] y_d6;
  logic                           sat_d6;

  assign quotient    = acc_d5[ACC_W-1:TF];
  assign round_up    = acc_d5[TF-1] && ((|acc_d5[TF-2:0]) || quotient[0]);
  assign rounded     = (QUOTIENT_W + 1)'(quotient) + (QUOTIENT_W + 1)'(round_up);
  assign rounded_top = rounded[QUOTIENT_W:W-1];
  assign overflow    = !((&rounded_top) || !(|rounded_top));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      y_d6   <= '0;
      sat_d6 <= 1'b0;
    end else begin
      sat_d6 <= overflow;
      if (!overflow) begin
        y_d6 <= rounded[W-1:0];
      end else if (rounded[QUOTIENT_W]) begin
        y_d6 <= Y_MIN;
      end else begin
        y_d6 <= Y_MAX;
      end
    end
  end

  // ==========================================================================
  // D7 output register
  // ==========================================================================

  // the stream's tuser bit is formed here, so it leaves from a flop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      y    <= '0;
      sat  <= 1'b0;
      user <= 1'b0;
    end else begin
      y    <= valid ? y_d6 : '0;
      sat  <= valid && sat_d6;
      user <= valid && (sat_d6 || ovr);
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

  default clocking @(posedge clk);
  endclocking

  default disable iff (check_off);

  localparam logic signed [ACC_W:0] HALF = (ACC_W + 1)'(1) <<< (TF - 1);

  logic signed [ACC_W-1:0] check_acc_d6;
  logic signed [ACC_W-1:0] check_acc_d7;
  logic signed [  ACC_W:0] check_error;
  logic                    check_valid_d7;
  logic                    check_ovr_d7;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_acc_d6   <= '0;
      check_acc_d7   <= '0;
      check_valid_d7 <= 1'b0;
      check_ovr_d7   <= 1'b0;
    end else begin
      check_acc_d6   <= acc_d5;
      check_acc_d7   <= check_acc_d6;
      check_valid_d7 <= valid;
      check_ovr_d7   <= ovr;
    end
  end

  assign check_error = ((ACC_W + 1)'(signed'(y)) <<< TF) - (ACC_W + 1)'(check_acc_d7);

  a_sat_at_limit :
  assert property (sat |-> signed'(y) == Y_MAX || signed'(y) == Y_MIN)
  else $error("chg_lane_fir: saturated sample not at a limit");

  a_sat_direction :
  assert property (sat |-> (check_acc_d7 < 0) == (signed'(y) == Y_MIN))
  else $error("chg_lane_fir: saturated to the wrong limit");

  a_invalid_cleared :
  assert property (!check_valid_d7 |-> y == '0 && !sat && !user)
  else $error("chg_lane_fir: invalid word not cleared");

  a_user_flags :
  assert property (check_valid_d7 |-> user == (sat || check_ovr_d7))
  else $error("chg_lane_fir: user bit differs from overrange or saturation");

  a_rounding_error :
  assert property (check_valid_d7 && !sat |-> check_error <= HALF && check_error >= -HALF)
  else $error("chg_lane_fir: rounding error above one half");

  a_tie_to_even :
  assert property (check_valid_d7 && !sat && (check_error == HALF || check_error == -HALF) |-> !y[0])
  else $error("chg_lane_fir: tie not rounded to even");

  // one bank image per word
  coef_t                     check_coef_d3;
  logic signed [OUTER_W-1:0] check_diff_d3;
  logic signed [OUTER_W-1:0] check_sum_d3;
  logic                      check_products;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_coef_d3 <= '0;
      check_diff_d3 <= '0;
      check_sum_d3  <= '0;
    end else begin
      check_coef_d3 <= coef;
      check_diff_d3 <= outer_diff_d2;
      check_sum_d3  <= outer_sum_d2;
    end
  end

  assign check_products = (center_d3 == CENTER_W'(check_coef_d3.g) * CENTER_W'(x_d3))
      && (skew_d3 == PRODUCT_W'(check_coef_d3.s) * PRODUCT_W'(check_diff_d3))
      && (band_d3 == PRODUCT_W'(check_coef_d3.b) * PRODUCT_W'(check_sum_d3))
      && (offset_d3 == check_coef_d3.k);

  a_products_one_image :
  assert property (check_products)
  else $error("chg_lane_fir: D3 products read the coefficients of different edges");
`endif

endmodule
