// ============================================================================
// chg_stats.sv : window statistics accumulators and snapshot
// ============================================================================

module chg_stats #(
    parameter chg_pkg::chg_cfg_t CFG        = chg_pkg::CFG_DEFAULT,
    parameter type               out_t      = logic,
    parameter type               snap_t     = logic,
    parameter type               blk_info_t = logic
) (
    input  logic      clk,
    input  logic      rst_n,
    input  out_t      out,
    input  blk_info_t blk_info,
    output snap_t     snap,
    output logic      snap_valid  // a new snapshot was loaded at the last edge
);

  import chg_pkg::*;

  localparam int LANES = CFG.lanes;
  localparam int W = CFG.width;
  localparam int MEAN_W = mean_w(CFG);
  localparam int POWER_W = power_w(CFG);
  localparam int PAIR_W = pair_w(CFG);
  localparam int SUM_W = cross_w(CFG);
  localparam int PRODUCT_W = 2 * W;

  // The wide accumulators are split in halves. The carry out of the low half
  // is added into the high half on the next word, and any carry still pending
  // after the last word is added in the snapshot copy.
  localparam int POWER_LOW_W = POWER_W / 2;
  localparam int POWER_HIGH_W = POWER_W - POWER_LOW_W;
  localparam int PAIR_LOW_W = PAIR_W / 2;
  localparam int PAIR_HIGH_W = PAIR_W - PAIR_LOW_W;

  typedef logic signed [W-1:0] sample_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [W:0] alt_t;

  // ==========================================================================
  // Word k held beside word k+1
  // ==========================================================================

  sample_t next_y     [LANES];
  sample_t prev_y     [LANES];
  logic    prev_acc;
  logic    prev_valid;
  logic    prev_clip;
  logic    prev_sat;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      next_y[lane] = out.y[lane];
    end
  end

  always_ff @(posedge clk) begin
    prev_y <= next_y;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_acc   <= 1'b0;
      prev_valid <= 1'b0;
      prev_clip  <= 1'b0;
      prev_sat   <= 1'b0;
    end else begin
      prev_acc   <= out.acc;
      prev_valid <= out.valid;
      prev_clip  <= |out.ovr;
      prev_sat   <= |out.sat;
    end
  end

  // ==========================================================================
  // Far lag
  // ==========================================================================

  logic                 window_done;
  logic [FAR_LAG_W-1:0] far_lag;
  logic                 lag_two;

  // stepped at each snapshot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      far_lag <= FAR_LAG_W'(FAR_LAG_MIN);
    end else if (window_done && LANES > 2) begin
      far_lag <= (far_lag == FAR_LAG_W'(FAR_LAG_MAX)) ? FAR_LAG_W'(FAR_LAG_MIN) : far_lag + 1'b1;
    end
  end

  assign lag_two = (LANES == 2) || (far_lag == FAR_LAG_W'(FAR_LAG_MIN));

  // ==========================================================================
  // Product stage
  // ==========================================================================

  // Lane m of a product at lag j pairs with position m+j, taken from word k+1
  // at LANES and beyond. At two lanes lane 1 has no flank partner.
  sample_t  pair_right [LANES];
  sample_t  far_right  [LANES];
  sample_t  flank_right[LANES];
  sample_t  outer_right[LANES];
  sample_t  term_y     [LANES];
  alt_t     term_alt   [LANES];
  product_t term_power [LANES];
  product_t term_pair  [LANES];
  product_t term_lag   [LANES];
  product_t term_far   [LANES];
  product_t term_flank [LANES];
  product_t term_outer [LANES];
  logic     term_acc;
  logic     term_last;
  logic     term_abort;
  logic     term_clip;
  logic     term_sat;
  logic     window_odd;

  function automatic sample_t word_at(sample_t word[LANES], sample_t after[LANES], int position);
    return (position < LANES) ? word[position%LANES] : after[position%LANES];
  endfunction

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      pair_right[lane]  = word_at(prev_y, next_y, lane + 1);
      outer_right[lane] = '0;

      // The far and flank products take lags 2 and 3 between them.
      if (lag_two) begin
        far_right[lane]   = word_at(prev_y, next_y, lane + 2);
        flank_right[lane] = (lane + 3 < 2 * LANES) ? word_at(prev_y, next_y, lane + 3) : '0;
      end else begin
        far_right[lane]   = word_at(prev_y, next_y, lane + 3);
        flank_right[lane] = word_at(prev_y, next_y, lane + 2);
      end

      // lag 4, wanted beyond four lanes only
      if (LANES > 4) begin
        outer_right[lane] = word_at(prev_y, next_y, lane + 4);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      term_y[lane]     <= prev_y[lane];
      term_alt[lane]   <= window_odd ? -alt_t'(prev_y[lane]) : alt_t'(prev_y[lane]);
      term_power[lane] <= prev_y[lane] * prev_y[lane];
      term_pair[lane]  <= prev_y[lane] * pair_right[lane];
      term_lag[lane]   <= prev_y[lane] * next_y[lane];
      term_far[lane]   <= prev_y[lane] * far_right[lane];
      term_flank[lane] <= prev_y[lane] * flank_right[lane];
      term_outer[lane] <= prev_y[lane] * outer_right[lane];
    end
  end

  // The window is preceded by guard words, so its first word is even.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_odd <= 1'b0;
      term_acc   <= 1'b0;
      term_last  <= 1'b0;
      term_abort <= 1'b0;
      term_clip  <= 1'b0;
      term_sat   <= 1'b0;
    end else begin
      window_odd <= prev_acc && !window_odd;
      term_acc   <= prev_acc;
      term_last  <= prev_acc && !out.acc;
      term_abort <= !prev_valid || !out.valid;
      term_clip  <= prev_clip;
      term_sat   <= prev_sat;
    end
  end

  // The add, clear and load controls of each lane are registered copies of
  // term_acc and window_done, loaded from the same terms. The keep stops
  // synthesis from joining them again, which would put one flop with
  // thousands of loads ahead of the accumulator adders.
  (* keep *)logic lane_acc  [LANES];
  (* keep *)logic lane_clear[LANES];
  (* keep *)logic lane_load [LANES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int lane = 0; lane < LANES; lane++) begin
        lane_acc[lane] <= 1'b0;
      end
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        lane_acc[lane] <= prev_acc;
      end
    end
  end

  // ==========================================================================
  // All-lane sums
  // ==========================================================================

  logic             node_acc;
  logic             node_last;
  logic [SUM_W-1:0] near_total;
  logic [SUM_W-1:0] wide_total;

  chg_stats_sums #(
      .CFG      (CFG),
      .product_t(product_t)
  ) u_sums (
      .clk        (clk),
      .rst_n      (rst_n),
      .lag_two    (lag_two),
      .term_pair  (term_pair),
      .term_lag   (term_lag),
      .term_flank (term_flank),
      .term_outer (term_outer),
      .term_acc   (term_acc),
      .term_last  (term_last),
      .window_done(window_done),
      .node_acc   (node_acc),
      .node_last  (node_last),
      .near_total (near_total),
      .wide_total (wide_total)
  );

  // ==========================================================================
  // Accumulate stage
  // ==========================================================================

  typedef logic [POWER_W-1:0] power_term_t;
  typedef logic [PAIR_W-1:0] pair_term_t;

  power_term_t                    power_term  [LANES];
  pair_term_t                     pair_term   [LANES];
  pair_term_t                     lag_term    [LANES];
  pair_term_t                     far_term    [LANES];
  logic signed [      MEAN_W-1:0] mean_sum    [LANES];
  logic signed [      MEAN_W-1:0] alt_sum     [LANES];
  logic        [ POWER_LOW_W-1:0] power_low   [LANES];
  logic        [POWER_HIGH_W-1:0] power_high  [LANES];
  logic                           power_carry [LANES];
  logic        [  PAIR_LOW_W-1:0] pair_low    [LANES];
  logic        [ PAIR_HIGH_W-1:0] pair_high   [LANES];
  logic                           pair_carry  [LANES];
  logic        [  PAIR_LOW_W-1:0] lag_low     [LANES];
  logic        [ PAIR_HIGH_W-1:0] lag_high    [LANES];
  logic                           lag_carry   [LANES];
  logic        [  PAIR_LOW_W-1:0] far_low     [LANES];
  logic        [ PAIR_HIGH_W-1:0] far_high    [LANES];
  logic                           far_carry   [LANES];
  logic        [     COUNT_W-1:0] clip_sum;
  logic        [     COUNT_W-1:0] sat_sum;
  logic                           aborted;
  blk_info_t                      window_info;

  // terms at accumulator width
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      power_term[lane] = POWER_W'($unsigned(term_power[lane]));
      pair_term[lane]  = PAIR_W'(term_pair[lane]);
      lag_term[lane]   = PAIR_W'(term_lag[lane]);
      far_term[lane]   = PAIR_W'(term_far[lane]);
    end
  end

  // cleared on the snapshot edge, which never carries a window word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int lane = 0; lane < LANES; lane++) begin
        mean_sum[lane]    <= '0;
        alt_sum[lane]     <= '0;
        power_low[lane]   <= '0;
        power_high[lane]  <= '0;
        power_carry[lane] <= 1'b0;
        pair_low[lane]    <= '0;
        pair_high[lane]   <= '0;
        pair_carry[lane]  <= 1'b0;
        lag_low[lane]     <= '0;
        lag_high[lane]    <= '0;
        lag_carry[lane]   <= 1'b0;
        far_low[lane]     <= '0;
        far_high[lane]    <= '0;
        far_carry[lane]   <= 1'b0;
      end
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane_clear[lane]) begin
          mean_sum[lane]    <= '0;
          alt_sum[lane]     <= '0;
          power_low[lane]   <= '0;
          power_high[lane]  <= '0;
          power_carry[lane] <= 1'b0;
          pair_low[lane]    <= '0;
          pair_high[lane]   <= '0;
          pair_carry[lane]  <= 1'b0;
          lag_low[lane]     <= '0;
          lag_high[lane]    <= '0;
          lag_carry[lane]   <= 1'b0;
          far_low[lane]     <= '0;
          far_high[lane]    <= '0;
          far_carry[lane]   <= 1'b0;
        end else if (lane_acc[lane]) begin
          mean_sum[lane] <= mean_sum[lane] + MEAN_W'(term_y[lane]);
          alt_sum[lane] <= alt_sum[lane] + MEAN_W'(term_alt[lane]);
          {power_carry[lane], power_low[lane]} <= (POWER_LOW_W + 1)'(power_low[lane])
              + (POWER_LOW_W + 1)'(power_term[lane][POWER_LOW_W-1:0]);
          power_high[lane] <= power_high[lane] + power_term[lane][POWER_W-1:POWER_LOW_W]
              + POWER_HIGH_W'(power_carry[lane]);
          {pair_carry[lane], pair_low[lane]} <= (PAIR_LOW_W + 1)'(pair_low[lane])
              + (PAIR_LOW_W + 1)'(pair_term[lane][PAIR_LOW_W-1:0]);
          pair_high[lane] <= pair_high[lane] + pair_term[lane][PAIR_W-1:PAIR_LOW_W]
              + PAIR_HIGH_W'(pair_carry[lane]);
          {lag_carry[lane], lag_low[lane]} <= (PAIR_LOW_W + 1)'(lag_low[lane])
              + (PAIR_LOW_W + 1)'(lag_term[lane][PAIR_LOW_W-1:0]);
          lag_high[lane] <= lag_high[lane] + lag_term[lane][PAIR_W-1:PAIR_LOW_W]
              + PAIR_HIGH_W'(lag_carry[lane]);
          {far_carry[lane], far_low[lane]} <= (PAIR_LOW_W + 1)'(far_low[lane])
              + (PAIR_LOW_W + 1)'(far_term[lane][PAIR_LOW_W-1:0]);
          far_high[lane] <= far_high[lane] + far_term[lane][PAIR_W-1:PAIR_LOW_W]
              + PAIR_HIGH_W'(far_carry[lane]);
        end
      end
    end
  end

  // window counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clip_sum <= '0;
      sat_sum  <= '0;
      aborted  <= 1'b0;
    end else if (window_done) begin
      clip_sum <= '0;
      sat_sum  <= '0;
      aborted  <= 1'b0;
    end else if (term_acc) begin
      clip_sum <= clip_sum + COUNT_W'(term_clip);
      sat_sum  <= sat_sum + COUNT_W'(term_sat);
      aborted  <= aborted || term_abort;
    end
  end

  // block attributes of the window, taken with its first word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_done <= 1'b0;
      window_info <= '0;
      for (int lane = 0; lane < LANES; lane++) begin
        lane_clear[lane] <= 1'b0;
        lane_load[lane]  <= 1'b0;
      end
    end else begin
      window_done <= node_acc && node_last;
      for (int lane = 0; lane < LANES; lane++) begin
        lane_clear[lane] <= node_acc && node_last;
        lane_load[lane]  <= node_acc && node_last;
      end
      if (out.blk_start) begin
        window_info <= blk_info;
      end
    end
  end

  // ==========================================================================
  // Snapshot
  // ==========================================================================

  // Each split sum is joined with its last carry, an increment of the high
  // half, in the snapshot copy.
  logic [POWER_W-1:0] power_total[LANES];
  logic [ PAIR_W-1:0] pair_total [LANES];
  logic [ PAIR_W-1:0] lag_total  [LANES];
  logic [ PAIR_W-1:0] far_total  [LANES];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      power_total[lane] = {power_high[lane] + POWER_HIGH_W'(power_carry[lane]), power_low[lane]};
      pair_total[lane]  = {pair_high[lane] + PAIR_HIGH_W'(pair_carry[lane]), pair_low[lane]};
      lag_total[lane]   = {lag_high[lane] + PAIR_HIGH_W'(lag_carry[lane]), lag_low[lane]};
      far_total[lane]   = {far_high[lane] + PAIR_HIGH_W'(far_carry[lane]), far_low[lane]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap       <= '0;
      snap_valid <= 1'b0;
    end else begin
      snap_valid <= window_done;
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane_load[lane]) begin
          snap.mean[lane]    <= mean_sum[lane];
          snap.power[lane]   <= power_total[lane];
          snap.pair[lane]    <= pair_total[lane];
          snap.lag[lane]     <= lag_total[lane];
          snap.alt[lane]     <= alt_sum[lane];
          snap.far_sum[lane] <= far_total[lane];
        end
      end
      if (window_done) begin
        snap.far_lag    <= far_lag;
        snap.near_sum   <= near_total;
        snap.wide_sum   <= wide_total;
        snap.clip_count <= clip_sum;
        snap.sat_count  <= sat_sum;
        snap.aborted    <= aborted;
        snap.info       <= window_info;
      end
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

  localparam int CHECK_W = 64;
  localparam logic [COUNT_W:0] CHECK_WINDOW_MAX = (COUNT_W + 1)'(1 << BLOCK_LOG2_MAX);

  // consecutive window words on the output
  logic [COUNT_W:0] check_length;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_length <= '0;
    end else if (!out.acc) begin
      check_length <= '0;
    end else if (check_length <= CHECK_WINDOW_MAX) begin
      check_length <= check_length + 1'b1;
    end
  end

  // Every sum is formed again in 64 bits, and each must still fit its
  // accumulator after the add.
  function automatic logic fits(logic signed [CHECK_W-1:0] value, int width);
    logic signed [CHECK_W-1:0] upper;
    upper = value >>> (width - 1);
    return (upper == CHECK_W'(0)) || (upper == -CHECK_W'(1));
  endfunction

  logic check_fit;
  logic check_clear;

  always_comb begin
    logic signed [CHECK_W-1:0] term_wide;
    logic signed [CHECK_W-1:0] mean_wide;
    logic signed [CHECK_W-1:0] alt_wide;
    logic signed [CHECK_W-1:0] power_wide;
    logic signed [CHECK_W-1:0] pair_wide;
    logic signed [CHECK_W-1:0] lag_wide;
    logic signed [CHECK_W-1:0] far_wide;
    check_fit   = 1'b1;
    check_clear = (clip_sum == '0) && (sat_sum == '0) && !aborted;
    for (int lane = 0; lane < LANES; lane++) begin
      term_wide  = CHECK_W'(term_y[lane]);
      mean_wide  = CHECK_W'(mean_sum[lane]) + term_wide;
      alt_wide   = CHECK_W'(alt_sum[lane]) + CHECK_W'(term_alt[lane]);
      power_wide = CHECK_W'(power_total[lane]) + CHECK_W'(term_power[lane]);
      pair_wide  = CHECK_W'($signed(pair_total[lane])) + CHECK_W'(term_pair[lane]);
      lag_wide   = CHECK_W'($signed(lag_total[lane])) + CHECK_W'(term_lag[lane]);
      far_wide   = CHECK_W'($signed(far_total[lane])) + CHECK_W'(term_far[lane]);
      check_fit &= fits(mean_wide, MEAN_W) && fits(alt_wide, MEAN_W);
      check_fit &= fits(power_wide, POWER_W + 1) && !power_wide[CHECK_W-1];
      check_fit &= fits(pair_wide, PAIR_W) && fits(lag_wide, PAIR_W) && fits(far_wide, PAIR_W);
      check_clear &= (mean_sum[lane] == '0) && (alt_sum[lane] == '0);
      check_clear &= (power_low[lane] == '0) && (power_high[lane] == '0) && !power_carry[lane];
      check_clear &= (pair_low[lane] == '0) && (pair_high[lane] == '0) && !pair_carry[lane];
      check_clear &= (lag_low[lane] == '0) && (lag_high[lane] == '0) && !lag_carry[lane];
      check_clear &= (far_low[lane] == '0) && (far_high[lane] == '0) && !far_carry[lane];
    end
  end

  // Single-adder references of the split sums. The all-lane references are
  // formed from the samples by the definition of each sum, apart from the
  // shared products, and registered beside the group sums.
  logic [POWER_W-1:0] power_check     [LANES];
  logic [ PAIR_W-1:0] pair_check      [LANES];
  logic [ PAIR_W-1:0] lag_check       [LANES];
  logic [ PAIR_W-1:0] far_check       [LANES];
  logic [  SUM_W-1:0] near_check;
  logic [  SUM_W-1:0] wide_check;
  logic [  SUM_W-1:0] near_check_word;
  logic [  SUM_W-1:0] wide_check_word;
  logic [  SUM_W-1:0] near_check_add;
  logic [  SUM_W-1:0] wide_check_add;
  logic               check_split;

  function automatic logic signed [CHECK_W-1:0] sample_at(int position);
    if (position < LANES) begin
      return CHECK_W'(prev_y[position]);
    end else if (position < 2 * LANES) begin
      return CHECK_W'(next_y[position-LANES]);
    end
    return '0;
  endfunction

  always_ff @(posedge clk) begin
    logic signed [CHECK_W-1:0] near_word;
    logic signed [CHECK_W-1:0] wide_word;
    int                        lag;
    lag       = lag_two ? FAR_LAG_MIN : FAR_LAG_MAX;
    near_word = '0;
    wide_word = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      near_word += CHECK_W'(prev_y[lane]) * sample_at(lane + lag - 1);
      wide_word += CHECK_W'(prev_y[lane]) * sample_at(lane + lag + 1);
    end
    if (LANES == 2) begin
      wide_word = 2 * CHECK_W'(prev_y[0]) * CHECK_W'(next_y[1]);
    end
    near_check_word <= SUM_W'(near_word);
    wide_check_word <= SUM_W'(wide_word);
    near_check_add  <= near_check_word;
    wide_check_add  <= wide_check_word;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_check <= '{default: '0};
      pair_check  <= '{default: '0};
      lag_check   <= '{default: '0};
      far_check   <= '{default: '0};
    end else if (window_done) begin
      power_check <= '{default: '0};
      pair_check  <= '{default: '0};
      lag_check   <= '{default: '0};
      far_check   <= '{default: '0};
    end else if (term_acc) begin
      for (int lane = 0; lane < LANES; lane++) begin
        power_check[lane] <= power_check[lane] + power_term[lane];
        pair_check[lane]  <= pair_check[lane] + pair_term[lane];
        lag_check[lane]   <= lag_check[lane] + lag_term[lane];
        far_check[lane]   <= far_check[lane] + far_term[lane];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      near_check <= '0;
      wide_check <= '0;
    end else if (window_done) begin
      near_check <= '0;
      wide_check <= '0;
    end else if (node_acc) begin
      near_check <= near_check + near_check_add;
      wide_check <= wide_check + wide_check_add;
    end
  end

  always_comb begin
    check_split = (near_total == near_check) && (wide_total == wide_check);
    for (int lane = 0; lane < LANES; lane++) begin
      check_split &= (power_total[lane] == power_check[lane]);
      check_split &= (pair_total[lane] == pair_check[lane]) && (lag_total[lane] == lag_check[lane]);
      check_split &= (far_total[lane] == far_check[lane]);
    end
  end

  a_window_length :
  assert property (check_length <= CHECK_WINDOW_MAX)
  else $error("chg_stats: window longer than 2^24 words");

  a_no_overflow :
  assert property (term_acc |-> check_fit)
  else $error("chg_stats: accumulator overflow");

  a_split_sums :
  assert property (check_split)
  else $error("chg_stats: accumulator differs from its reference");

  a_far_lag_range :
  assert property (far_lag >= FAR_LAG_W'(FAR_LAG_MIN))
  else $error("chg_stats: far lag out of range");

  a_far_lag_steady :
  assert property (!$stable(far_lag) |-> $past(window_done) && !term_acc && !node_acc)
  else $error("chg_stats: far lag moved inside a window");

  a_snapshot_after_window :
  assert property (snap_valid |-> $past(out.acc, SNAP_DELAY) && !$past(out.acc, SNAP_DELAY - 1))
  else $error("chg_stats: snapshot without a window end");

  a_snapshot_at_window_end :
  assert property ($fell(out.acc) |-> ##(SNAP_DELAY-1) snap_valid)
  else $error("chg_stats: window end without a snapshot");

  a_snapshot_held :
  assert property (!$stable(snap) |-> snap_valid)
  else $error("chg_stats: snapshot changed between windows");

  a_cleared_after_snapshot :
  assert property (snap_valid |-> check_clear)
  else $error("chg_stats: accumulators not cleared at the snapshot");

  logic check_copies;

  always_comb begin
    check_copies = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      check_copies &= (lane_acc[lane] == term_acc) && (lane_clear[lane] == window_done);
      check_copies &= (lane_load[lane] == window_done);
    end
  end

  a_lane_copies :
  assert property (check_copies)
  else $error("chg_stats: a lane control differs from term_acc or window_done");

  a_no_word_at_snapshot :
  assert property (window_done |-> !term_acc && !node_acc)
  else $error("chg_stats: window word accumulated on the snapshot edge");

  a_window_starts_even :
  assert property (out.blk_start |-> !window_odd && !prev_acc)
  else $error("chg_stats: window started inside another window");

  // Each sum stays within the words added since the last clear times the
  // largest term, and that bound fits every accumulator at 2^24 words.
  localparam longint BOUND_WORDS = longint'(1) << BLOCK_LOG2_MAX;
  localparam longint BOUND_SAMPLE = longint'(1) << (W - 1);
  localparam longint BOUND_PRODUCT = longint'(1) << (2 * W - 2);
  localparam longint BOUND_SUM = longint'(LANES) * BOUND_PRODUCT;

  logic [COUNT_W:0] check_words;
  logic             check_bounded;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_words <= '0;
    end else if (window_done) begin
      check_words <= '0;
    end else if (term_acc) begin
      check_words <= check_words + 1'b1;
    end
  end

  function automatic logic in_bound(logic signed [CHECK_W-1:0] value, longint limit, longint words);
    return value <= limit * words && value >= -(limit * words);
  endfunction

  always_comb begin
    longint words;
    words         = longint'(check_words);
    check_bounded = (words <= BOUND_WORDS);
    for (int lane = 0; lane < LANES; lane++) begin
      check_bounded &= in_bound(CHECK_W'(mean_sum[lane]), BOUND_SAMPLE, words);
      check_bounded &= in_bound(CHECK_W'(alt_sum[lane]), BOUND_SAMPLE, words);
      check_bounded &= in_bound(CHECK_W'($signed({1'b0, power_total[lane]})), BOUND_PRODUCT, words);
      check_bounded &= in_bound(CHECK_W'($signed(pair_total[lane])), BOUND_PRODUCT, words);
      check_bounded &= in_bound(CHECK_W'($signed(lag_total[lane])), BOUND_PRODUCT, words);
      check_bounded &= in_bound(CHECK_W'($signed(far_total[lane])), BOUND_PRODUCT, words);
    end
    check_bounded &= in_bound(CHECK_W'($signed(near_total)), BOUND_SUM, words);
    check_bounded &= in_bound(CHECK_W'($signed(wide_total)), BOUND_SUM, words);
    check_bounded &= (longint'(clip_sum) <= words) && (longint'(sat_sum) <= words);
  end

  initial begin
    a_bound_fits :
    assert (BOUND_WORDS * BOUND_SAMPLE < (longint'(1) << (MEAN_W - 1))
            && BOUND_WORDS * BOUND_PRODUCT < (longint'(1) << POWER_W)
            && BOUND_WORDS * BOUND_PRODUCT < (longint'(1) << (PAIR_W - 1))
            && BOUND_WORDS * BOUND_SUM < (longint'(1) << (SUM_W - 1))
            && BOUND_WORDS < (longint'(1) << COUNT_W))
    else $error("chg_stats: an accumulator is too narrow for 2^24 words");
  end

  a_accumulators_bounded :
  assert property (check_bounded)
  else $error("chg_stats: accumulator beyond the words added times the largest term");
`endif

endmodule
