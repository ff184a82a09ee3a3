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

  // partial products on the low and high halves of b
  logic signed [EW+LOW_W:0]    low_q;
  logic signed [EW+HIGH_W-1:0] high_q;

  always_ff @(posedge clk) begin
    low_q  <= a * $signed({1'b0, b[LOW_W-1:0]});
    high_q <= a * $signed(b[EW-1:LOW_W]);
  end

  // sum
  logic signed [PRODUCT_W-1:0] product_q;

  always_ff @(posedge clk) begin
    product_q <= (PRODUCT_W'(high_q) <<< LOW_W) + PRODUCT_W'(low_q);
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
