// ============================================================================
// chg_stats_sums.sv : all-lane near and wide sums
// ============================================================================

module chg_stats_sums #(
    parameter chg_pkg::chg_cfg_t CFG       = chg_pkg::CFG_DEFAULT,
    parameter type               product_t = logic
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 lag_two,
    input  product_t                             term_pair  [CFG.lanes],
    input  product_t                             term_lag   [CFG.lanes],
    input  product_t                             term_flank [CFG.lanes],
    input  product_t                             term_outer [CFG.lanes],
    input  logic                                 term_acc,
    input  logic                                 term_last,
    input  logic                                 window_done,
    output logic                                 node_acc,
    output logic                                 node_last,
    output logic     [chg_pkg::cross_w(CFG)-1:0] near_total,
    output logic     [chg_pkg::cross_w(CFG)-1:0] wide_total
);

  import chg_pkg::*;

  localparam int LANES = CFG.lanes;
  localparam int PRODUCT_W = $bits(product_t);
  localparam int SUM_W = cross_w(CFG);

  // The all-lane products are added in groups a stage ahead of the
  // accumulator, so the accumulate stage adds at most four group sums at 16
  // lanes.
  localparam int SUM_GROUP = 4;
  localparam int SUM_NODES = (LANES + SUM_GROUP - 1) / SUM_GROUP;
  localparam int NODE_W = PRODUCT_W + $clog2(SUM_GROUP);

  // split sum halves and pending carry
  localparam int SUM_LOW_W = SUM_W / 2;
  localparam int SUM_HIGH_W = SUM_W - SUM_LOW_W;
  localparam int SUM_CARRY_W = $clog2(SUM_NODES + 1);

  typedef logic signed [NODE_W-1:0] node_t;
  typedef logic [SUM_W-1:0] sum_term_t;

  // ==========================================================================
  // Group sums
  // ==========================================================================

  node_t near_padded   [SUM_NODES*SUM_GROUP];
  node_t wide_padded   [SUM_NODES*SUM_GROUP];
  node_t node_near_next[          SUM_NODES];
  node_t node_wide_next[          SUM_NODES];
  node_t node_near     [          SUM_NODES];
  node_t node_wide     [          SUM_NODES];

  // Lag 1 is the pair product and lag 4 at four lanes the lag product, so
  // only the flank and outer products are added for the all-lane sums.
  always_comb begin
    near_padded = '{default: '0};
    wide_padded = '{default: '0};
    for (int lane = 0; lane < LANES; lane++) begin
      if (lag_two) begin
        near_padded[lane] = NODE_W'(term_pair[lane]);
        wide_padded[lane] = NODE_W'(term_flank[lane]);
      end else begin
        near_padded[lane] = NODE_W'(term_flank[lane]);
        wide_padded[lane] = (LANES == 4) ? NODE_W'(term_lag[lane]) : NODE_W'(term_outer[lane]);
      end
    end

    // Lane 1's lag-3 partner lies past the guard word, so lane 0 counts twice.
    if (LANES == 2) begin
      wide_padded[0] = NODE_W'(term_flank[0]) <<< 1;
    end
  end

  always_comb begin
    for (int node = 0; node < SUM_NODES; node++) begin
      node_near_next[node] = '0;
      node_wide_next[node] = '0;
      for (int slot = 0; slot < SUM_GROUP; slot++) begin
        node_near_next[node] += near_padded[node*SUM_GROUP+slot];
        node_wide_next[node] += wide_padded[node*SUM_GROUP+slot];
      end
    end
  end

  always_ff @(posedge clk) begin
    node_near <= node_near_next;
    node_wide <= node_wide_next;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      node_acc  <= 1'b0;
      node_last <= 1'b0;
    end else begin
      node_acc  <= term_acc;
      node_last <= term_last;
    end
  end

  // ==========================================================================
  // Split accumulators
  // ==========================================================================

  sum_term_t                             near_term      [SUM_NODES];
  sum_term_t                             wide_term      [SUM_NODES];
  logic      [            SUM_LOW_W-1:0] near_low;
  logic      [           SUM_HIGH_W-1:0] near_high;
  logic      [          SUM_CARRY_W-1:0] near_carry;
  logic      [            SUM_LOW_W-1:0] wide_low;
  logic      [           SUM_HIGH_W-1:0] wide_high;
  logic      [          SUM_CARRY_W-1:0] wide_carry;
  logic      [SUM_CARRY_W+SUM_LOW_W-1:0] near_low_next;
  logic      [           SUM_HIGH_W-1:0] near_high_next;
  logic      [SUM_CARRY_W+SUM_LOW_W-1:0] wide_low_next;
  logic      [           SUM_HIGH_W-1:0] wide_high_next;

  always_comb begin
    for (int node = 0; node < SUM_NODES; node++) begin
      near_term[node] = SUM_W'(node_near[node]);
      wide_term[node] = SUM_W'(node_wide[node]);
    end
  end

  // The group sums of a word go into one split sum. The low half carries up
  // to SUM_NODES into the high half.
  always_comb begin
    near_low_next  = (SUM_CARRY_W + SUM_LOW_W)'(near_low);
    wide_low_next  = (SUM_CARRY_W + SUM_LOW_W)'(wide_low);
    near_high_next = near_high + SUM_HIGH_W'(near_carry);
    wide_high_next = wide_high + SUM_HIGH_W'(wide_carry);
    for (int node = 0; node < SUM_NODES; node++) begin
      near_low_next += (SUM_CARRY_W + SUM_LOW_W)'(near_term[node][SUM_LOW_W-1:0]);
      wide_low_next += (SUM_CARRY_W + SUM_LOW_W)'(wide_term[node][SUM_LOW_W-1:0]);
      near_high_next += near_term[node][SUM_W-1:SUM_LOW_W];
      wide_high_next += wide_term[node][SUM_W-1:SUM_LOW_W];
    end
  end

  // one stage behind the lane sums
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      near_low   <= '0;
      near_high  <= '0;
      near_carry <= '0;
      wide_low   <= '0;
      wide_high  <= '0;
      wide_carry <= '0;
    end else if (window_done) begin
      near_low   <= '0;
      near_high  <= '0;
      near_carry <= '0;
      wide_low   <= '0;
      wide_high  <= '0;
      wide_carry <= '0;
    end else if (node_acc) begin
      {near_carry, near_low} <= near_low_next;
      {wide_carry, wide_low} <= wide_low_next;
      near_high              <= near_high_next;
      wide_high              <= wide_high_next;
    end
  end

  // pending carry joined in the snapshot copy
  assign near_total = {near_high + SUM_HIGH_W'(near_carry), near_low};
  assign wide_total = {wide_high + SUM_HIGH_W'(wide_carry), wide_low};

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

  localparam int CHECK_W = 64;

  // Each sum is formed again in 64 bits and must still fit after the add.
  logic signed [CHECK_W-1:0] near_added;
  logic signed [CHECK_W-1:0] wide_added;
  logic                      check_fit;
  logic                      check_clear;

  always_comb begin
    near_added = CHECK_W'($signed(near_total));
    wide_added = CHECK_W'($signed(wide_total));
    for (int node = 0; node < SUM_NODES; node++) begin
      near_added += CHECK_W'(node_near[node]);
      wide_added += CHECK_W'(node_wide[node]);
    end
    check_fit = (near_added == CHECK_W'($signed(near_added[SUM_W-1:0])));
    check_fit &= (wide_added == CHECK_W'($signed(wide_added[SUM_W-1:0])));
    check_clear = (near_low == '0) && (near_high == '0) && (near_carry == '0);
    check_clear &= (wide_low == '0) && (wide_high == '0) && (wide_carry == '0);
  end

  a_no_sum_overflow :
  assert property (node_acc |-> check_fit)
  else $error("chg_stats_sums: all-lane accumulator overflow");

  a_cleared_after_window :
  assert property (window_done |=> check_clear)
  else $error("chg_stats_sums: all-lane accumulators not cleared at the snapshot");
`endif

endmodule
