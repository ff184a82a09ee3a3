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
  localparam int CROSS_W = cross_w(CFG);
  localparam int PRODUCT_W = 2 * W;
  localparam int CROSS_TERMS = LANES - 1;

  // The cross products are added in groups a stage ahead of the accumulator,
  // so the accumulate stage adds at most four group sums at 16 lanes.
  localparam int CROSS_GROUP = 4;
  localparam int CROSS_NODES = (CROSS_TERMS + CROSS_GROUP - 1) / CROSS_GROUP;
  localparam int NODE_W = PRODUCT_W + $clog2(CROSS_GROUP);

  // The wide accumulators are split in halves. The carry out of the low half
  // is added into the high half on the next word, and any carry still pending
  // after the last word is added in the snapshot copy.
  localparam int POWER_LOW_W = POWER_W / 2;
  localparam int POWER_HIGH_W = POWER_W - POWER_LOW_W;
  localparam int PAIR_LOW_W = PAIR_W / 2;
  localparam int PAIR_HIGH_W = PAIR_W - PAIR_LOW_W;
  localparam int CROSS_LOW_W = CROSS_W / 2;
  localparam int CROSS_HIGH_W = CROSS_W - CROSS_LOW_W;
  localparam int CROSS_CARRY_W = $clog2(CROSS_NODES + 1);

  typedef logic signed [W-1:0] sample_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [W:0] alt_t;
  typedef logic signed [NODE_W-1:0] node_t;

  // ==========================================================================
  // Word k held beside word k+1
  // ==========================================================================

  sample_t next_y[LANES];
  sample_t prev_y[LANES];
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
  // Product stage
  // ==========================================================================

  sample_t  pair_right [      LANES];
  sample_t  term_y     [      LANES];
  alt_t     term_alt   [      LANES];
  product_t term_power [      LANES];
  product_t term_pair  [      LANES];
  product_t term_lag   [      LANES];
  product_t term_far   [      LANES];
  product_t term_minus [CROSS_TERMS];
  product_t term_plus  [CROSS_TERMS];
  logic     term_acc;
  logic     term_last;
  logic     term_abort;
  logic     term_clip;
  logic     term_sat;
  logic     window_odd;

  // the last lane pairs with lane 0 of the next word
  always_comb begin
    for (int lane = 0; lane < LANES - 1; lane++) begin
      pair_right[lane] = prev_y[lane+1];
    end
    pair_right[LANES-1] = next_y[0];
  end

  // far lag, stepped at each snapshot
  logic                 window_done;
  logic [FAR_LAG_W-1:0] far_lag;
  sample_t              far_right[LANES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      far_lag <= FAR_LAG_W'(FAR_LAG_MIN);
    end else if (window_done && LANES > 2) begin
      far_lag <= (far_lag == FAR_LAG_W'(FAR_LAG_MAX)) ? FAR_LAG_W'(FAR_LAG_MIN) : far_lag + 1'b1;
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      far_right[lane] = '0;
      for (int lag = FAR_LAG_MIN; lag <= FAR_LAG_MAX; lag++) begin
        if (far_lag == FAR_LAG_W'(lag)) begin
          if (lane + lag < LANES) begin
            far_right[lane] = prev_y[(lane+lag)%LANES];
          end else if (lane + lag < 2 * LANES) begin
            far_right[lane] = next_y[(lane+lag)%LANES];
          end
        end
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
    end
    for (int lane = 0; lane < CROSS_TERMS; lane++) begin
      term_minus[lane] <= prev_y[lane+1] * next_y[lane];
      term_plus[lane]  <= prev_y[lane] * next_y[lane+1];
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

  // ==========================================================================
  // Cross-sum tree
  // ==========================================================================

  product_t minus_padded   [CROSS_NODES*CROSS_GROUP];
  product_t plus_padded    [CROSS_NODES*CROSS_GROUP];
  node_t    node_minus_next[CROSS_NODES];
  node_t    node_plus_next [CROSS_NODES];
  node_t    node_minus     [CROSS_NODES];
  node_t    node_plus      [CROSS_NODES];
  logic     node_acc;
  logic     node_last;

  always_comb begin
    minus_padded = '{default: '0};
    plus_padded  = '{default: '0};
    for (int term = 0; term < CROSS_TERMS; term++) begin
      minus_padded[term] = term_minus[term];
      plus_padded[term]  = term_plus[term];
    end
  end

  always_comb begin
    for (int node = 0; node < CROSS_NODES; node++) begin
      node_minus_next[node] = '0;
      node_plus_next[node]  = '0;
      for (int slot = 0; slot < CROSS_GROUP; slot++) begin
        node_minus_next[node] += NODE_W'(minus_padded[node*CROSS_GROUP+slot]);
        node_plus_next[node] += NODE_W'(plus_padded[node*CROSS_GROUP+slot]);
      end
    end
  end

  always_ff @(posedge clk) begin
    node_minus <= node_minus_next;
    node_plus  <= node_plus_next;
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
  // Accumulate stage
  // ==========================================================================

  typedef logic [POWER_W-1:0] power_term_t;
  typedef logic [PAIR_W-1:0] pair_term_t;
  typedef logic [CROSS_W-1:0] cross_term_t;

  power_term_t                                 power_term      [      LANES];
  pair_term_t                                  pair_term       [      LANES];
  pair_term_t                                  lag_term        [      LANES];
  pair_term_t                                  far_term        [      LANES];
  cross_term_t                                 minus_term      [CROSS_NODES];
  cross_term_t                                 plus_term       [CROSS_NODES];
  logic signed [                   MEAN_W-1:0] mean_sum        [      LANES];
  logic signed [                   MEAN_W-1:0] alt_sum         [      LANES];
  logic        [              POWER_LOW_W-1:0] power_low       [      LANES];
  logic        [             POWER_HIGH_W-1:0] power_high      [      LANES];
  logic                                        power_carry     [      LANES];
  logic        [               PAIR_LOW_W-1:0] pair_low        [      LANES];
  logic        [              PAIR_HIGH_W-1:0] pair_high       [      LANES];
  logic                                        pair_carry      [      LANES];
  logic        [               PAIR_LOW_W-1:0] lag_low         [      LANES];
  logic        [              PAIR_HIGH_W-1:0] lag_high        [      LANES];
  logic                                        lag_carry       [      LANES];
  logic        [               PAIR_LOW_W-1:0] far_low         [      LANES];
  logic        [              PAIR_HIGH_W-1:0] far_high        [      LANES];
  logic                                        far_carry       [      LANES];
  logic        [              CROSS_LOW_W-1:0] minus_low;
  logic        [             CROSS_HIGH_W-1:0] minus_high;
  logic        [            CROSS_CARRY_W-1:0] minus_carry;
  logic        [              CROSS_LOW_W-1:0] plus_low;
  logic        [             CROSS_HIGH_W-1:0] plus_high;
  logic        [            CROSS_CARRY_W-1:0] plus_carry;
  logic        [CROSS_CARRY_W+CROSS_LOW_W-1:0] minus_low_next;
  logic        [             CROSS_HIGH_W-1:0] minus_high_next;
  logic        [CROSS_CARRY_W+CROSS_LOW_W-1:0] plus_low_next;
  logic        [             CROSS_HIGH_W-1:0] plus_high_next;
  logic        [                  COUNT_W-1:0] clip_sum;
  logic        [                  COUNT_W-1:0] sat_sum;
  logic                                        aborted;
  blk_info_t                                   window_info;

  // terms at accumulator width
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      power_term[lane] = POWER_W'($unsigned(term_power[lane]));
      pair_term[lane]  = PAIR_W'(term_pair[lane]);
      lag_term[lane]   = PAIR_W'(term_lag[lane]);
      far_term[lane]   = PAIR_W'(term_far[lane]);
    end
    for (int node = 0; node < CROSS_NODES; node++) begin
      minus_term[node] = CROSS_W'(node_minus[node]);
      plus_term[node]  = CROSS_W'(node_plus[node]);
    end
  end

  // The group sums of a word go into one split sum. The low half carries up
  // to CROSS_NODES into the high half.
  always_comb begin
    minus_low_next  = (CROSS_CARRY_W + CROSS_LOW_W)'(minus_low);
    plus_low_next   = (CROSS_CARRY_W + CROSS_LOW_W)'(plus_low);
    minus_high_next = minus_high + CROSS_HIGH_W'(minus_carry);
    plus_high_next  = plus_high + CROSS_HIGH_W'(plus_carry);
    for (int node = 0; node < CROSS_NODES; node++) begin
      minus_low_next += (CROSS_CARRY_W + CROSS_LOW_W)'(minus_term[node][CROSS_LOW_W-1:0]);
      plus_low_next += (CROSS_CARRY_W + CROSS_LOW_W)'(plus_term[node][CROSS_LOW_W-1:0]);
      minus_high_next += minus_term[node][CROSS_W-1:CROSS_LOW_W];
      plus_high_next += plus_term[node][CROSS_W-1:CROSS_LOW_W];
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
      clip_sum    <= '0;
      sat_sum     <= '0;
      aborted     <= 1'b0;
    end else if (window_done) begin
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
      clip_sum    <= '0;
      sat_sum     <= '0;
      aborted     <= 1'b0;
    end else if (term_acc) begin
      for (int lane = 0; lane < LANES; lane++) begin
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
      clip_sum <= clip_sum + COUNT_W'(term_clip);
      sat_sum  <= sat_sum + COUNT_W'(term_sat);
      aborted  <= aborted || term_abort;
    end
  end

  // cross sums, one stage behind the lane sums
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      minus_low   <= '0;
      minus_high  <= '0;
      minus_carry <= '0;
      plus_low    <= '0;
      plus_high   <= '0;
      plus_carry  <= '0;
    end else if (window_done) begin
      minus_low   <= '0;
      minus_high  <= '0;
      minus_carry <= '0;
      plus_low    <= '0;
      plus_high   <= '0;
      plus_carry  <= '0;
    end else if (node_acc) begin
      {minus_carry, minus_low} <= minus_low_next;
      {plus_carry, plus_low}   <= plus_low_next;
      minus_high               <= minus_high_next;
      plus_high                <= plus_high_next;
    end
  end

  // block attributes of the window, taken with its first word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_done <= 1'b0;
      window_info <= '0;
    end else begin
      window_done <= node_acc && node_last;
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
  logic [PAIR_W-1:0] pair_total[LANES];
  logic [PAIR_W-1:0] lag_total[LANES];
  logic [PAIR_W-1:0] far_total[LANES];
  logic [CROSS_W-1:0] minus_total;
  logic [CROSS_W-1:0] plus_total;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      power_total[lane] = {power_high[lane] + POWER_HIGH_W'(power_carry[lane]), power_low[lane]};
      pair_total[lane]  = {pair_high[lane] + PAIR_HIGH_W'(pair_carry[lane]), pair_low[lane]};
      lag_total[lane]   = {lag_high[lane] + PAIR_HIGH_W'(lag_carry[lane]), lag_low[lane]};
      far_total[lane]   = {far_high[lane] + PAIR_HIGH_W'(far_carry[lane]), far_low[lane]};
    end
    minus_total = {minus_high + CROSS_HIGH_W'(minus_carry), minus_low};
    plus_total  = {plus_high + CROSS_HIGH_W'(plus_carry), plus_low};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap       <= '0;
      snap_valid <= 1'b0;
    end else begin
      snap_valid <= window_done;
      if (window_done) begin
        for (int lane = 0; lane < LANES; lane++) begin
          snap.mean[lane]  <= mean_sum[lane];
          snap.power[lane] <= power_total[lane];
          snap.pair[lane]  <= pair_total[lane];
          snap.lag[lane]   <= lag_total[lane];
          snap.alt[lane]   <= alt_sum[lane];
          snap.far_sum[lane] <= far_total[lane];
        end
        snap.far_lag     <= far_lag;
        snap.cross_minus <= minus_total;
        snap.cross_plus  <= plus_total;
        snap.clip_count  <= clip_sum;
        snap.sat_count   <= sat_sum;
        snap.aborted     <= aborted;
        snap.info        <= window_info;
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
  logic check_cross_fit;
  logic check_clear;

  always_comb begin
    logic signed [CHECK_W-1:0] term_wide;
    logic signed [CHECK_W-1:0] mean_wide;
    logic signed [CHECK_W-1:0] alt_wide;
    logic signed [CHECK_W-1:0] power_wide;
    logic signed [CHECK_W-1:0] pair_wide;
    logic signed [CHECK_W-1:0] lag_wide;
    logic signed [CHECK_W-1:0] far_wide;
    logic signed [CHECK_W-1:0] minus_wide;
    logic signed [CHECK_W-1:0] plus_wide;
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
    minus_wide = CHECK_W'($signed(minus_total));
    plus_wide  = CHECK_W'($signed(plus_total));
    for (int node = 0; node < CROSS_NODES; node++) begin
      minus_wide += CHECK_W'(node_minus[node]);
      plus_wide += CHECK_W'(node_plus[node]);
    end
    check_cross_fit = fits(minus_wide, CROSS_W) && fits(plus_wide, CROSS_W);
    check_clear &= (minus_low == '0) && (minus_high == '0) && (minus_carry == '0);
    check_clear &= (plus_low == '0) && (plus_high == '0) && (plus_carry == '0);
  end

  // Single-adder references of the split sums. The cross references add
  // every product of a word in one sum, registered beside the group sums.
  logic [POWER_W-1:0] power_check     [LANES];
  logic [ PAIR_W-1:0] pair_check      [LANES];
  logic [ PAIR_W-1:0] lag_check       [LANES];
  logic [ PAIR_W-1:0] far_check       [LANES];
  logic [CROSS_W-1:0] minus_check;
  logic [CROSS_W-1:0] plus_check;
  logic [CROSS_W-1:0] minus_check_add;
  logic [CROSS_W-1:0] plus_check_add;
  logic               check_split;

  always_ff @(posedge clk) begin
    logic [CROSS_W-1:0] minus_word;
    logic [CROSS_W-1:0] plus_word;
    minus_word = '0;
    plus_word  = '0;
    for (int term = 0; term < CROSS_TERMS; term++) begin
      minus_word += CROSS_W'(term_minus[term]);
      plus_word += CROSS_W'(term_plus[term]);
    end
    minus_check_add <= minus_word;
    plus_check_add  <= plus_word;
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
      minus_check <= '0;
      plus_check  <= '0;
    end else if (window_done) begin
      minus_check <= '0;
      plus_check  <= '0;
    end else if (node_acc) begin
      minus_check <= minus_check + minus_check_add;
      plus_check  <= plus_check + plus_check_add;
    end
  end

  always_comb begin
    check_split = (minus_total == minus_check) && (plus_total == plus_check);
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

  a_no_cross_overflow :
  assert property (node_acc |-> check_cross_fit)
  else $error("chg_stats: cross accumulator overflow");

  a_split_sums :
  assert property (check_split)
  else $error("chg_stats: split accumulator differs from its reference");

  a_snapshot_after_window :
  assert property (snap_valid |-> $past(out.acc, SNAP_DELAY) && !$past(out.acc, SNAP_DELAY - 1))
  else $error("chg_stats: snapshot without a window end");

  a_snapshot_at_window_end :
  assert property ($fell(out.acc) |-> ##(SNAP_DELAY - 1) snap_valid)
  else $error("chg_stats: window end without a snapshot");

  a_snapshot_held :
  assert property (!$stable(snap) |-> snap_valid)
  else $error("chg_stats: snapshot changed between windows");

  a_cleared_after_snapshot :
  assert property (snap_valid |-> check_clear)
  else $error("chg_stats: accumulators not cleared at the snapshot");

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
  localparam longint BOUND_CROSS = longint'(CROSS_TERMS) * BOUND_PRODUCT;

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
    check_bounded &= in_bound(CHECK_W'($signed(minus_total)), BOUND_CROSS, words);
    check_bounded &= in_bound(CHECK_W'($signed(plus_total)), BOUND_CROSS, words);
    check_bounded &= (longint'(clip_sum) <= words) && (longint'(sat_sum) <= words);
  end

  initial begin
    a_bound_fits :
    assert (BOUND_WORDS * BOUND_SAMPLE < (longint'(1) << (MEAN_W - 1))
            && BOUND_WORDS * BOUND_PRODUCT < (longint'(1) << POWER_W)
            && BOUND_WORDS * BOUND_PRODUCT < (longint'(1) << (PAIR_W - 1))
            && BOUND_WORDS * BOUND_CROSS < (longint'(1) << (CROSS_W - 1))
            && BOUND_WORDS < (longint'(1) << COUNT_W))
    else $error("chg_stats: an accumulator is too narrow for 2^24 words");
  end

  a_accumulators_bounded :
  assert property (check_bounded)
  else $error("chg_stats: accumulator beyond the words added times the largest term");
`endif

endmodule
