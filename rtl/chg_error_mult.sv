// ============================================================================
// chg_error_mult.sv : pipelined signed multiplier of the error former
// ============================================================================

module chg_error_mult #(
    parameter int A_W     = 25,
    parameter int B_W     = 25,
    parameter int LATENCY = 2
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      in_valid,
    input  logic signed [    A_W-1:0] a,
    input  logic signed [    B_W-1:0] b,
    output logic                      out_valid,
    output logic signed [A_W+B_W-1:0] product
);

  localparam int PRODUCT_W = A_W + B_W;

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

  logic signed [PRODUCT_W-1:0] product_q;

  if (LATENCY == 2) begin : g_halves
    // Both factors are split in halves, the low halves unsigned and the high
    // halves signed, so the first stage holds four small multipliers.
    localparam int A_LOW_W = A_W >> 1;
    localparam int A_HIGH_W = A_W - A_LOW_W;
    localparam int B_LOW_W = B_W >> 1;
    localparam int B_HIGH_W = B_W - B_LOW_W;

    logic        [          A_LOW_W-1:0] a_low;
    logic signed [         A_HIGH_W-1:0] a_high;
    logic        [          B_LOW_W-1:0] b_low;
    logic signed [         B_HIGH_W-1:0] b_high;
    logic        [  A_LOW_W+B_LOW_W-1:0] low_low_q;
    logic signed [   A_HIGH_W+B_LOW_W:0] high_low_q;
    logic signed [   A_LOW_W+B_HIGH_W:0] low_high_q;
    logic signed [A_HIGH_W+B_HIGH_W-1:0] high_high_q;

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

    always_ff @(posedge clk) begin
      product_q <= {outer[PRODUCT_W-1:SPLIT] + high_low_term + low_high_term, outer[SPLIT-1:0]};
    end
  end else begin : g_thirds
    // Wide factors are split in thirds instead, so that no partial product
    // is wider than 13 by 13 bits at C = 20. The rows of partial products
    // are summed in the second stage, and the rows in halves over the last
    // two, with the carry of the low half registered.
    localparam int A_PART_W = (A_W + 2) / 3;
    localparam int B_PART_W = (B_W + 2) / 3;
    localparam int PART_PRODUCT_W = A_PART_W + B_PART_W + 2;
    localparam int PARTS = 3;
    localparam int LOW_SUM_W = PRODUCT_W / 2;
    localparam int HIGH_SUM_W = PRODUCT_W - LOW_SUM_W;

    logic signed [        A_PART_W:0] a_part    [PARTS];
    logic signed [        B_PART_W:0] b_part    [PARTS];
    logic signed [PART_PRODUCT_W-1:0] part_q    [PARTS] [PARTS];
    logic signed [     PRODUCT_W-1:0] row_q     [PARTS];
    logic signed [     PRODUCT_W-1:0] row_placed[PARTS];
    logic        [     LOW_SUM_W+1:0] low_q;
    logic        [    HIGH_SUM_W-1:0] high_q;

    // the lower parts unsigned, the top part signed
    always_comb begin
      for (int part = 0; part < PARTS - 1; part++) begin
        a_part[part] = $signed({1'b0, a[part*A_PART_W+:A_PART_W]});
        b_part[part] = $signed({1'b0, b[part*B_PART_W+:B_PART_W]});
      end
      a_part[PARTS-1] = (A_PART_W + 1)'($signed(a[A_W-1:(PARTS-1)*A_PART_W]));
      b_part[PARTS-1] = (B_PART_W + 1)'($signed(b[B_W-1:(PARTS-1)*B_PART_W]));
      for (int part = 0; part < PARTS; part++) begin
        row_placed[part] = row_q[part] <<< (part * A_PART_W);
      end
    end

    always_ff @(posedge clk) begin
      for (int row = 0; row < PARTS; row++) begin
        for (int column = 0; column < PARTS; column++) begin
          part_q[row][column] <= a_part[row] * b_part[column];
        end
        row_q[row] <= PRODUCT_W'(part_q[row][0]) + (PRODUCT_W'(part_q[row][1]) <<< B_PART_W)
            + (PRODUCT_W'(part_q[row][2]) <<< (2 * B_PART_W));
      end
      low_q <= (LOW_SUM_W + 2)'(row_placed[0][LOW_SUM_W-1:0])
          + (LOW_SUM_W + 2)'(row_placed[1][LOW_SUM_W-1:0])
          + (LOW_SUM_W + 2)'(row_placed[2][LOW_SUM_W-1:0]);
      high_q <= row_placed[0][PRODUCT_W-1:LOW_SUM_W] + row_placed[1][PRODUCT_W-1:LOW_SUM_W]
          + row_placed[2][PRODUCT_W-1:LOW_SUM_W];
      product_q <= {high_q + HIGH_SUM_W'(low_q[LOW_SUM_W+1:LOW_SUM_W]), low_q[LOW_SUM_W-1:0]};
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

  if (LATENCY != 2 && LATENCY != 4) begin : g_latency_check
    $error("chg_error_mult: LATENCY must be 2 or 4");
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
