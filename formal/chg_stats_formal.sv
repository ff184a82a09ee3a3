// ============================================================================
// chg_stats_formal.sv : proof harness of the statistics accumulator widths
// ============================================================================

// Ports are declared in the body because their types come from
// chg_types.svh, which must be included after the build is chosen.
module chg_stats_formal (
    clk,
    rst_n,
    out,
    blk_info
);

  import chg_pkg::*;

  localparam chg_cfg_t CFG = CFG_B2W8C14;

  `include "chg_types.svh"

  localparam int LANES = CFG.lanes;
  localparam int W = CFG.width;
  localparam int MEAN_W = mean_w(CFG);
  localparam int POWER_W = power_w(CFG);
  localparam int PAIR_W = pair_w(CFG);
  localparam int SUM_W = cross_w(CFG);
  localparam int WIDE_W = 64;

  typedef logic signed [WIDE_W-1:0] wide_t;

  localparam wide_t BOUND_WORDS = wide_t'(1) << BLOCK_LOG2_MAX;
  localparam wide_t BOUND_SAMPLE = wide_t'(1) << (W - 1);
  localparam wide_t BOUND_PRODUCT = wide_t'(1) << (2 * W - 2);
  localparam wide_t BOUND_SUM = wide_t'(LANES) * BOUND_PRODUCT;

  input logic          clk;
  input logic          rst_n;
  input chg_out_t      out;
  input chg_blk_info_t blk_info;

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

  chg_snap_t snap;
  logic      snap_valid;

  chg_stats #(
      .CFG       (CFG),
      .out_t     (chg_out_t),
      .snap_t    (chg_snap_t),
      .blk_info_t(chg_blk_info_t)
  ) u_stats (
      .clk       (clk),
      .rst_n     (rst_n),
      .out       (out),
      .blk_info  (blk_info),
      .snap      (snap),
      .snap_valid(snap_valid)
  );

  // ==========================================================================
  // Words added since the last clear
  // ==========================================================================

  logic        reset_seen = 1'b0;
  logic [25:0] words;
  logic [25:0] sum_words;
  logic        adding;
  logic        sum_adding;

  assign adding = u_stats.term_acc && !u_stats.window_done;
  assign sum_adding = u_stats.node_acc && !u_stats.window_done;

  always_ff @(posedge clk) begin
    reset_seen <= reset_seen || !rst_n;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words <= '0;
    end else if (u_stats.window_done) begin
      words <= '0;
    end else if (u_stats.term_acc) begin
      words <= words + 1'b1;
    end
  end

  // all-lane sums run one stage behind the lane sums
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_words <= '0;
    end else if (u_stats.window_done) begin
      sum_words <= '0;
    end else if (u_stats.node_acc) begin
      sum_words <= sum_words + 1'b1;
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================

  // The framer closes every window at 2^24 words at most (a_window_length in
  // simulation), so no word is added beyond that count.
  always_comb begin
    e_reset_first : assume (reset_seen || !rst_n);
    e_longest_block : assume (!adding || wide_t'(words) < BOUND_WORDS);
    e_longest_sum : assume (!sum_adding || wide_t'(sum_words) < BOUND_WORDS);
  end

  // ==========================================================================
  // Bounds
  // ==========================================================================

  function automatic logic in_bound(wide_t value, wide_t limit, wide_t count);
    return value <= limit * count && value >= -(limit * count);
  endfunction

  wide_t count;
  logic  bounded;

  always_comb begin
    count   = wide_t'(words);
    bounded = (count <= BOUND_WORDS);
    for (int lane = 0; lane < LANES; lane++) begin
      bounded &= in_bound(wide_t'(u_stats.mean_sum[lane]), BOUND_SAMPLE, count);
      bounded &= in_bound(wide_t'(u_stats.alt_sum[lane]), BOUND_SAMPLE, count);
      bounded &= in_bound(wide_t'($signed({1'b0, u_stats.power_total[lane]})), BOUND_PRODUCT, count);
      bounded &= in_bound(wide_t'($signed(u_stats.pair_total[lane])), BOUND_PRODUCT, count);
      bounded &= in_bound(wide_t'($signed(u_stats.lag_total[lane])), BOUND_PRODUCT, count);
      bounded &= in_bound(wide_t'($signed(u_stats.far_total[lane])), BOUND_PRODUCT, count);
    end
    bounded &= (wide_t'(sum_words) <= BOUND_WORDS);
    bounded &= in_bound(wide_t'($signed(u_stats.near_total)), BOUND_SUM, wide_t'(sum_words));
    bounded &= in_bound(wide_t'($signed(u_stats.wide_total)), BOUND_SUM, wide_t'(sum_words));
    // group sums are not reset, and count only once they are accumulated
    for (int node = 0; node < u_stats.u_sums.SUM_NODES; node++) begin
      bounded &= !u_stats.node_acc || in_bound(wide_t'(u_stats.u_sums.node_near[node]), BOUND_SUM, 1);
      bounded &= !u_stats.node_acc || in_bound(wide_t'(u_stats.u_sums.node_wide[node]), BOUND_SUM, 1);
    end
    bounded &= (wide_t'(u_stats.clip_sum) <= count) && (wide_t'(u_stats.sat_sum) <= count);
  end

  // The bound at 2^24 words lies inside every accumulator, so a sum that
  // keeps to it never wraps.
  localparam logic BOUND_FITS = BOUND_WORDS * BOUND_SAMPLE < (wide_t'(1) << (MEAN_W - 1))
      && BOUND_WORDS * BOUND_PRODUCT < (wide_t'(1) << POWER_W)
      && BOUND_WORDS * BOUND_PRODUCT < (wide_t'(1) << (PAIR_W - 1))
      && BOUND_WORDS * BOUND_SUM < (wide_t'(1) << (SUM_W - 1))
      && BOUND_WORDS < (wide_t'(1) << COUNT_W);

  always_comb begin
    f_bound_fits : assert (BOUND_FITS);

    f_accumulators_bounded : assert (!reset_seen || bounded);
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  always_comb begin
    c_snapshot_of_three_words : cover (snap_valid && snap.clip_count == 25'd3 && snap.power[0] != '0);
  end

endmodule
