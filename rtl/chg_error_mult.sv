// ============================================================================
// chg_error_mult.sv : pipelined signed multiplier of the error former
// ============================================================================

module chg_error_mult #(
  parameter int A_W     = 25,
  parameter int B_W     = 25,
  parameter int LATENCY = 2
) (
  input  logic                     clk,
  input  logic                     rst_n,
  input  logic                     in_valid,
  input  logic signed [   A_W-1:0] a,
  input  logic signed [   B_W-1:0] b,
  output logic                     out_valid,
  output logic signed [A_W+B_W-1:0] product
);

  localparam int PRODUCT_W = A_W + B_W;
  localparam int A_LOW_W = A_W >> 1;
  localparam int A_HIGH_W = A_W - A_LOW_W;
  localparam int B_LOW_W = B_W >> 1;
  localparam int B_HIGH_W = B_W - B_LOW_W;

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
  // Partial products
  // ==========================================================================

  // Both factors are split in halves, the low halves unsigned and the high
  // halves signed, so the first stage holds four small multipliers.
  logic        [            A_LOW_W-1:0] a_low;
  logic signed [           A_HIGH_W-1:0] a_high;
  logic        [            B_LOW_W-1:0] b_low;
  logic signed [           B_HIGH_W-1:0] b_high;
  logic        [    A_LOW_W+B_LOW_W-1:0] low_low_q;
  logic signed [   A_HIGH_W+B_LOW_W:0]   high_low_q;
  logic signed [   A_LOW_W+B_HIGH_W:0]   low_high_q;
  logic signed [A_HIGH_W+B_HIGH_W-1:0]   high_high_q;

  assign a_low  = a[A_LOW_W-1:0];
  assign a_high = a[A_W-1:A_LOW_W];
  assign b_low  = b[B_LOW_W-1:0];
  assign b_high = b[B_W-1:B_LOW_W];

  always_ff @(posedge clk) begin
    low_low_q   <= a_low * b_low;
    high_low_q  <= a_high * $signed({1'b0, b_low});
    low_high_q  <= $signed({1'b0, a_low}) * b_high;
    high_high_q <= a_high * b_high;
  end

  // The cross products start SPLIT bits up, so the low SPLIT bits of the
  // product are those of the outer products and only the rest is added.
  localparam int SPLIT = (A_LOW_W < B_LOW_W) ? A_LOW_W : B_LOW_W;
  localparam int TOP_W = PRODUCT_W - SPLIT;

  logic signed [PRODUCT_W-1:0] outer;
  logic signed [    TOP_W-1:0] high_low_term;
  logic signed [    TOP_W-1:0] low_high_term;

  assign outer         = {high_high_q, low_low_q};
  assign high_low_term = TOP_W'(high_low_q) <<< (A_LOW_W - SPLIT);
  assign low_high_term = TOP_W'(low_high_q) <<< (B_LOW_W - SPLIT);

  // ==========================================================================
  // Sum
  // ==========================================================================

  logic signed [PRODUCT_W-1:0] product_q;

  if (LATENCY == 2) begin : g_one_add
    always_ff @(posedge clk) begin
      product_q <= {outer[PRODUCT_W-1:SPLIT] + high_low_term + low_high_term, outer[SPLIT-1:0]};
    end
  end else begin : g_two_adds
    // Wide products add the upper bits in halves over two stages, with the
    // carry of the low half registered, to keep the carry chains within one
    // clock.
    localparam int LOW_SUM_W = TOP_W / 2;
    localparam int HIGH_SUM_W = TOP_W - LOW_SUM_W;

    logic [ LOW_SUM_W+1:0] low_q;
    logic [HIGH_SUM_W-1:0] high_q;
    logic [     SPLIT-1:0] bottom_q;

    always_ff @(posedge clk) begin
      low_q <= (LOW_SUM_W + 2)'(outer[SPLIT+LOW_SUM_W-1:SPLIT])
          + (LOW_SUM_W + 2)'(high_low_term[LOW_SUM_W-1:0])
          + (LOW_SUM_W + 2)'(low_high_term[LOW_SUM_W-1:0]);
      high_q <= outer[PRODUCT_W-1:SPLIT+LOW_SUM_W] + high_low_term[TOP_W-1:LOW_SUM_W]
          + low_high_term[TOP_W-1:LOW_SUM_W];
      bottom_q  <= outer[SPLIT-1:0];
      product_q <= {high_q + HIGH_SUM_W'(low_q[LOW_SUM_W+1:LOW_SUM_W]), low_q[LOW_SUM_W-1:0], bottom_q};
    end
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

  if (LATENCY != 2 && LATENCY != 3) begin : g_latency_check
    $error("chg_error_mult: LATENCY must be 2 or 3");
  end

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
