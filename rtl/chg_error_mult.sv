// ============================================================================
// chg_error_mult.sv : two-stage signed error multiplier
// ============================================================================

module chg_error_mult #(
  parameter chg_pkg::chg_cfg_t CFG = chg_pkg::CFG_DEFAULT
) (
  input  logic                                    clk,
  input  logic                                    rst_n,
  input  logic                                    in_valid,
  input  logic signed [  chg_pkg::err_w(CFG)-1:0] a,
  input  logic signed [  chg_pkg::err_w(CFG)-1:0] b,
  output logic                                    out_valid,
  output logic signed [2*chg_pkg::err_w(CFG)-1:0] product
);

  localparam int EW = chg_pkg::err_w(CFG);
  localparam int PRODUCT_W = 2 * EW;
  localparam int LOW_W = EW >> 1;
  localparam int HIGH_W = EW - LOW_W;
  localparam int LATENCY = 2;

  // ==========================================================================
  // Valid pipeline
  // ==========================================================================

  logic [LATENCY-1:0] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-2:0], in_valid};
    end
  end

  assign out_valid = valid_q[LATENCY-1];

  // ==========================================================================
  // Datapath
  // ==========================================================================

  // Partial products on the halves of both a and b keep the first stage to
  // four small multipliers. The low halves are unsigned, the high halves
  // signed.
  logic        [     LOW_W-1:0] a_low;
  logic signed [    HIGH_W-1:0] a_high;
  logic        [     LOW_W-1:0] b_low;
  logic signed [    HIGH_W-1:0] b_high;
  logic        [   2*LOW_W-1:0] low_low_q;
  logic signed [HIGH_W+LOW_W:0] high_low_q;
  logic signed [HIGH_W+LOW_W:0] low_high_q;
  logic signed [  2*HIGH_W-1:0] high_high_q;

  assign a_low  = a[LOW_W-1:0];
  assign a_high = a[EW-1:LOW_W];
  assign b_low  = b[LOW_W-1:0];
  assign b_high = b[EW-1:LOW_W];

  always_ff @(posedge clk) begin
    low_low_q   <= a_low * b_low;
    high_low_q  <= a_high * $signed({1'b0, b_low});
    low_high_q  <= $signed({1'b0, a_low}) * b_high;
    high_high_q <= a_high * b_high;
  end

  // sum, the outer products side by side and the cross products LOW_W up
  logic signed [PRODUCT_W-1:0] outer;
  logic signed [PRODUCT_W-1:0] product_q;

  assign outer = {high_high_q, low_low_q};

  always_ff @(posedge clk) begin
    product_q <= outer + (PRODUCT_W'(high_low_q) <<< LOW_W) + (PRODUCT_W'(low_high_q) <<< LOW_W);
  end

  assign product = product_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // The Verilator lint takes a reset named in disable iff as a synchronous use
  // of it, so the checks are disabled through a copy.
  logic check_off;

  assign check_off = !rst_n;

  a_latency :
  assert property (@(posedge clk) disable iff (check_off) in_valid |-> ##LATENCY out_valid)
  else $error("chg_error_mult: out_valid missing after in_valid");

  a_no_stray :
  assert property (@(posedge clk) disable iff (check_off) out_valid |-> $past(in_valid, LATENCY))
  else $error("chg_error_mult: out_valid without in_valid");

  a_product :
  assert property (@(posedge clk) disable iff (check_off) out_valid |-> product == $past(
      a, LATENCY
  ) * $past(
      b, LATENCY
  ))
  else $error("chg_error_mult: product differs from a * b");
`endif

endmodule
