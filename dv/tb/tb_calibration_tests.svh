// ============================================================================
// tb_calibration_tests.svh : bandwidth loop and coefficient common mode tests
// ============================================================================

// Included in the testbench module after tb_tests.svh.

  localparam int TEST_BANDWIDTH     = 100;
  localparam int TEST_TRACKING_LONG = 101;
  localparam int TEST_OUTLIER       = 102;

  localparam int  VERDICT_B_FREEZE = 7;
  localparam real FRONT_END_POLE   = 0.9;

  initial begin
    extra_tests["bandwidth"]     = TEST_BANDWIDTH;
    extra_tests["tracking_long"] = TEST_TRACKING_LONG;
    extra_tests["outlier"]       = TEST_OUTLIER;
  end

  // ==========================================================================
  // Common steps
  // ==========================================================================

  adc_front_end front;

  // colored noise at -18 dBFS rms through the lane front ends
  task automatic front_setup();
    front    = new(L, W, FRONT_END_POLE, FULL_SCALE / 8.0);
    directed = new(L, W, front);
    adc_src  = directed;
    wait_out_of_reset();
  endtask

  // BLOCK_LOG2 of a gear, its other settings kept
  task automatic set_gear_length(bit [11:0] gear, int block_log2);
    bit [31:0] word;
    read_value(gear, word);
    expect_write(gear, {word[31:5], 5'(block_log2)}, 1'b0);
  endtask

  task automatic set_block_lengths(int block_log2);
    if (block_log2 == 0) return;
    set_gear_length(ADDR_GEAR_ACQ, block_log2);
    set_gear_length(ADDR_GEAR_TRK, block_log2);
  endtask

  function automatic real field_scale(int field);
    return real'(longint'(1) << ((field == FIELD_K) ? KF : TF));
  endfunction

  function automatic real centred(chg_bank_t bank, int field, int lane);
    return real'(coef_field(bank[lane], field)) - field_mean(bank, field);
  endfunction

  // least-squares value of a field, in field LSB
  function automatic real fit_field(bank_fit fit, int lane, int field);
    return fit.solution[lane][(field == FIELD_K) ? 3 : (field == FIELD_G) ? 0 :
                              (field == FIELD_S) ? 1 : 2] * field_scale(field);
  endfunction

  function automatic real abs_real(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  function automatic longint abs_long(longint value);
    return (value < 0) ? -value : value;
  endfunction

  // ==========================================================================
  // Common mode of the coefficients
  // ==========================================================================

  // With leakage off, after every update the all-lane mean of each field
  // stays within 1 LSB of its value at the last reset, commit or revert,
  // except where a clamp limits a lane. Sums over the lanes are compared, so
  // the bound is LANES. The others' sums follow an outlier lane (lane
  // cm_outlier) by at most delta/LANES + 1 LSB per lane.
  longint cm_base        [NUM_FIELDS];
  longint cm_base_other  [NUM_FIELDS];
  longint cm_delta       [NUM_FIELDS];
  longint cm_worst       [NUM_FIELDS];
  real    cm_worst_other [NUM_FIELDS];
  int     cm_fails       [NUM_FIELDS];
  int     cm_other_fails [NUM_FIELDS];
  int     cm_outlier = -1;
  int     cm_checks;
  int     cm_clamped;
  int     cm_next_block;
  bit     cm_rebase_next;

  function automatic longint field_sum(chg_bank_t bank, int field, int skip = -1);
    longint total;
    total = 0;
    for (int m = 0; m < L; m++) if (m != skip) total += longint'(coef_field(bank[m], field));
    return total;
  endfunction

  function automatic bit field_clamped(chg_bank_t bank, int field);
    for (int m = 0; m < L; m++) begin
      if (coef_field(bank[m], field) == s_force[field].min ||
          coef_field(bank[m], field) == s_force[field].max) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void cm_rebase(chg_bank_t bank);
    for (int f = 0; f < NUM_FIELDS; f++) begin
      cm_base[f]       = field_sum(bank, f);
      cm_base_other[f] = field_sum(bank, f, cm_outlier);
    end
  endfunction

  function automatic void cm_check(chg_bank_t bank, int block);
    longint moved;
    real    other_moved;
    real    other_bound;
    cm_checks++;
    for (int f = 0; f < NUM_FIELDS; f++) begin
      if (field_clamped(bank, f)) begin
        cm_clamped++;
        continue;
      end
      moved = abs_long(field_sum(bank, f) - cm_base[f]);
      if (moved > cm_worst[f]) cm_worst[f] = moved;
      if (moved > L) begin
        cm_fails[f]++;
        if (cm_fails[f] == 1) begin
          report($sformatf("block %0d: all-lane mean of %s moved %.3f LSB from its last base (bound 1)",
                           block, field_name(f), real'(moved) / L));
        end
      end
      if (cm_outlier < 0) continue;
      other_moved = abs_real(real'(field_sum(bank, f, cm_outlier) - cm_base_other[f])) / (L - 1);
      other_bound = abs_real(real'(cm_delta[f])) / L + 1.0;
      if (other_moved > cm_worst_other[f]) cm_worst_other[f] = other_moved;
      if (other_moved > other_bound) begin
        cm_other_fails[f]++;
        if (cm_other_fails[f] == 1) begin
          report($sformatf("block %0d: mean of %s over the lanes other than %0d moved %.3f LSB from its start (bound %.3f)",
                           block, field_name(f), cm_outlier, other_moved, other_bound));
        end
      end
    end
  endfunction

  function automatic void cm_start(chg_bank_t bank, int outlier);
    cm_outlier     = outlier;
    cm_next_block  = blk_index + 1;
    cm_checks      = 0;
    cm_clamped     = 0;
    cm_rebase_next = 1'b0;
    for (int f = 0; f < NUM_FIELDS; f++) begin
      cm_worst[f]       = 0;
      cm_worst_other[f] = 0.0;
      cm_fails[f]       = 0;
      cm_other_fails[f] = 0;
    end
    cm_rebase(bank);
  endfunction

  // One block: the previous block's update is in the active bank after this
  // block's swap point, and this block's verdict follows its window.
  task automatic cm_block(output bit [31:0] verdict);
    wait_block_index(cm_next_block);
    cm_next_block = blk_index + 1;
    wait_edge(blk_start + 3);
    if (cm_rebase_next) cm_rebase(s_active);
    else cm_check(s_active, blk_index);
    cm_rebase_next = 1'b0;
    block_verdict(verdict);
    if (verdict[VERDICT_REVERT]) cm_rebase_next = 1'b1;
  endtask

  function automatic void cm_summary(string test);
    for (int f = 0; f < NUM_FIELDS; f++) begin
      $display("%s: %s all-lane mean moved at most %.3f LSB, %0d of %0d updates beyond 1 LSB%s",
               test, field_name(f), real'(cm_worst[f]) / L, cm_fails[f], cm_checks,
               (cm_outlier < 0) ? "" :
               $sformatf(", other lanes moved at most %.3f LSB (bound %.3f), %0d beyond",
                         cm_worst_other[f], abs_real(real'(cm_delta[f])) / L + 1.0,
                         cm_other_fails[f]));
    end
    if (cm_clamped != 0) $display("%s: %0d field checks skipped at a clamp", test, cm_clamped);
  endfunction

  // ==========================================================================
  // bandwidth
  // ==========================================================================

  // largest deviation of a lane's front-end outer tap from the lane mean
  function automatic real tap_spread();
    real mean;
    real largest;
    mean = 0.0;
    for (int m = 0; m < L; m++) mean += front.band_tap[m] / L;
    largest = 0.0;
    for (int m = 0; m < L; m++) begin
      if (abs_real(front.band_tap[m] - mean) > largest) largest = abs_real(front.band_tap[m] - mean);
    end
    return largest;
  endfunction

  // Lanes that differ only in the symmetric outer tap of their front end, on
  // colored noise, adaptation enabled from reset. After the given number of
  // words the active bank, less its lane mean, must match the least-squares
  // bank of the input stream, less its lane mean: B within 10% of the largest
  // lane deviation of B, G and S within 25% of it, K within 1/4 output LSB.
  // The default, 2^21 words with the reset gears, is the convergence target.
  task automatic test_bandwidth();
    int        block_log2;
    longint    run_words;
    longint    enable_edge;
    real       spread;
    bit        magnitude;
    int        blocks;
    int        qualified;
    int        frozen;
    int        reverts;
    real       optimum [MAX_LANES][NUM_FIELDS];
    real       optimum_mean [NUM_FIELDS];
    real       largest;
    real       tolerance [NUM_FIELDS];
    real       seen;
    real       target;
    bit [31:0] verdict;
    bit [31:0] value;
    chg_bank_t bank;
    bank_fit   fit;
    block_log2 = 0;
    run_words  = longint'(1) << 21;
    spread     = 0.003;
    void'($value$plusargs("log2=%d", block_log2));
    void'($value$plusargs("words=%d", run_words));
    void'($value$plusargs("magnitude=%d", magnitude));

    front_setup();
    fit       = new(L);
    front.fit = fit;
    // drawn again until some lane lies half the bound from the lane mean
    do begin
      for (int m = 0; m < L; m++) front.set_lane(m, 0.0, 0.0, 0.0, draw_within(spread));
    end while (tap_spread() < 0.5 * spread);
    set_block_lengths(block_log2);
    expect_write(ADDR_CTRL, CTRL_ENABLE | (magnitude ? CTRL_MAGNITUDE : 0), 1'b0);
    enable_edge    = edge_count;
    watchdog_limit = edge_count + 2 * run_words + 4 * ((longint'(1) << 16) + GUARD_WORDS);

    while (edge_count - enable_edge < run_words) begin
      wait_block_start();
      if (fit.words >= (longint'(1) << 18)) front.fit = null;
      block_verdict(verdict);
      blocks++;
      if (verdict[VERDICT_QUALIFIED]) qualified++;
      if (verdict[VERDICT_QUALIFIED] && verdict[VERDICT_B_FREEZE]) frozen++;
      if (verdict[VERDICT_REVERT]) reverts++;
    end
    front.fit = null;

    // the last decided update lands at the next swap point
    wait_block_start();
    wait_edge(blk_start + 3);
    read_bank(ADDR_BANK_ACTIVE, bank);
    $display("bandwidth: %0d blocks, %0d words since the enable, %0d qualified, %0d with B frozen",
             blocks, blk_start - enable_edge, qualified, frozen);

    // least-squares bank of the input, in field LSB, less its lane mean
    require(fit.solve_lanes(), "least-squares fit of the input stream is singular");
    for (int f = 0; f < NUM_FIELDS; f++) begin
      optimum_mean[f] = 0.0;
      for (int m = 0; m < L; m++) begin
        optimum[m][f] = fit_field(fit, m, f);
        optimum_mean[f] += optimum[m][f] / L;
      end
    end
    largest = 0.0;
    for (int m = 0; m < L; m++) begin
      if (abs_real(optimum[m][FIELD_B] - optimum_mean[FIELD_B]) > largest) begin
        largest = abs_real(optimum[m][FIELD_B] - optimum_mean[FIELD_B]);
      end
    end
    tolerance[FIELD_B] = 0.10 * largest;
    tolerance[FIELD_G] = 0.25 * largest;
    tolerance[FIELD_S] = 0.25 * largest;
    tolerance[FIELD_K] = field_scale(FIELD_K) / 4.0;
    $display("bandwidth: least-squares B spread %.1f LSB over %0d words", largest, fit.words);
    expect_true(largest > 0.001 * field_scale(FIELD_B),
                "least-squares B of the lanes spread by more than 0.1% of a tap");

    for (int m = 0; m < L; m++) begin
      $display("bandwidth: lane %0d front-end tap %.4f%%, K %.1f (%.1f), G %.1f (%.1f), S %.1f (%.1f), B %.1f (%.1f) LSB against the lane mean (least squares)",
               m, 100.0 * front.band_tap[m],
               centred(bank, FIELD_K, m), optimum[m][FIELD_K] - optimum_mean[FIELD_K],
               centred(bank, FIELD_G, m), optimum[m][FIELD_G] - optimum_mean[FIELD_G],
               centred(bank, FIELD_S, m), optimum[m][FIELD_S] - optimum_mean[FIELD_S],
               centred(bank, FIELD_B, m), optimum[m][FIELD_B] - optimum_mean[FIELD_B]);
    end
    for (int f = 0; f < NUM_FIELDS; f++) begin
      for (int m = 0; m < L; m++) begin
        seen   = centred(bank, f, m);
        target = optimum[m][f] - optimum_mean[f];
        expect_true(abs_real(seen - target) <= tolerance[f],
                    $sformatf("%s of lane %0d at %.1f LSB against the lane mean, least squares %.1f, tolerance %.1f",
                              field_name(f), m, seen, target, tolerance[f]));
      end
    end
    read_value(ADDR_COUNTERS + 12'(4 * COUNT_REVERTS), value);
    compare(CHECK_SPEC, "REVERTS counter", 64'(0), 64'(value));
    compare(CHECK_SPEC, "reverted blocks seen", 64'(0), 64'(reverts));
    expect_write(ADDR_CTRL, 32'h0, 1'b0);
  endtask

  // ==========================================================================
  // tracking_long
  // ==========================================================================

  // Mixed gain, offset, skew and bandwidth mismatch on colored noise,
  // adaptation enabled from reset through acquisition and then for the given
  // number of words in tracking. The common mode of every field is checked
  // after every update.
  task automatic test_tracking_long();
    int        block_log2;
    longint    tracking_words;
    longint    tracked;
    bit        magnitude;
    bit        tracking;
    int        blocks;
    int        updates;
    int        reverts;
    bit [31:0] verdict;
    bit [31:0] status;
    chg_bank_t zero;
    block_log2     = 0;
    tracking_words = longint'(1) << 25;
    void'($value$plusargs("log2=%d", block_log2));
    void'($value$plusargs("trk_words=%d", tracking_words));
    void'($value$plusargs("magnitude=%d", magnitude));

    front_setup();
    for (int m = 0; m < L; m++) begin
      front.set_lane(m, draw_within(0.01), draw_within(0.0025 * FULL_SCALE), draw_within(0.002),
                     draw_within(0.002));
    end
    set_block_lengths(block_log2);
    zero = '0;
    cm_start(zero, -1);
    expect_write(ADDR_CTRL, CTRL_ENABLE | (magnitude ? CTRL_MAGNITUDE : 0), 1'b0);
    watchdog_limit = edge_count + 2 * tracking_words + 200 * ((longint'(1) << 16) + GUARD_WORDS);

    // a block runs in the gear that the previous decision left
    tracked  = 0;
    tracking = 1'b0;
    while (tracked < tracking_words && edge_count < watchdog_limit) begin
      cm_block(verdict);
      blocks++;
      if (tracking) tracked += longint'(1) << blk_n;
      if (verdict[VERDICT_QUALIFIED] && !verdict[VERDICT_REVERT]) updates++;
      if (verdict[VERDICT_REVERT]) reverts++;
      read_value(ADDR_STATUS, status);
      tracking = status[STATUS_GEAR];
    end
    require(tracked >= tracking_words,
            $sformatf("%0d of %0d words in tracking", tracked, tracking_words));
    $display("tracking_long: %0d blocks, %0d updates, %0d reverts, %0d words in tracking, %0d cycles",
             blocks, updates, reverts, tracked, edge_count);
    cm_summary("tracking_long");
    expect_write(ADDR_CTRL, 32'h0, 1'b0);
  endtask

  // ==========================================================================
  // outlier
  // ==========================================================================

  // Matched lanes on colored noise. One lane's bank is committed far from
  // the others (which are zero), then adaptation is enabled. The all-lane
  // mean must hold and the others' mean must move by at most delta/LANES
  // + 1 LSB, while the outlier closes a quarter of its distance in K, G and S.
  task automatic test_outlier();
    int        block_log2;
    int        blocks;
    bit        magnitude;
    int        hot;
    real       others;
    real       distance;
    string     mode;
    real       fitted_others;
    real       fitted;
    bit [31:0] verdict;
    chg_bank_t bank;
    bank_fit   fit;
    block_log2 = 0;
    blocks     = 60;
    void'($value$plusargs("log2=%d", block_log2));
    void'($value$plusargs("blocks=%d", blocks));
    void'($value$plusargs("magnitude=%d", magnitude));

    front_setup();
    hot               = $urandom_range(L - 1);
    cm_delta[FIELD_K] = longint'(4) << KF;
    cm_delta[FIELD_G] = longint'(0.01 * field_scale(FIELD_G));
    cm_delta[FIELD_S] = longint'(0.002 * field_scale(FIELD_S));
    cm_delta[FIELD_B] = longint'(0.002 * field_scale(FIELD_B));
    bank = '0;
    for (int f = 0; f < NUM_FIELDS; f++) begin
      if ($urandom_range(1) == 0) cm_delta[f] = -cm_delta[f];
      bank[hot] = coef_with(bank[hot], f, C'(cm_delta[f]));
    end
    commit_bank(bank);
    expect_bank(ADDR_BANK_ACTIVE, bank, "committed active bank");
    set_block_lengths(block_log2);
    cm_start(bank, hot);
    expect_write(ADDR_CTRL, CTRL_ENABLE | (magnitude ? CTRL_MAGNITUDE : 0), 1'b0);
    watchdog_limit = edge_count + 2 * (blocks + 2) * ((longint'(1) << 16) + GUARD_WORDS);
    mode = magnitude ? "magnitude" : "sign";
    $display("outlier: lane %0d at K %0d, G %0d, S %0d, B %0d LSB, %s mode", hot,
             cm_delta[FIELD_K], cm_delta[FIELD_G], cm_delta[FIELD_S], cm_delta[FIELD_B], mode);

    // the last check sees the update of block blocks - 1
    fit       = new(L);
    front.fit = fit;
    for (int b = 0; b <= blocks; b++) cm_block(verdict);
    front.fit = null;
    cm_summary("outlier");
    require(fit.solve_lanes(), "least-squares fit of the input stream is singular");

    read_bank(ADDR_BANK_ACTIVE, bank);
    for (int m = 0; m < L; m++) begin
      $display("outlier: lane %0d K %0d, G %0d, S %0d, B %0d LSB", m, coef_field(bank[m], FIELD_K),
               coef_field(bank[m], FIELD_G), coef_field(bank[m], FIELD_S),
               coef_field(bank[m], FIELD_B));
    end
    for (int f = 0; f < NUM_FIELDS; f++) begin
      others        = real'(field_sum(bank, f, hot)) / (L - 1);
      distance      = real'(coef_field(bank[hot], f)) - others;
      fitted_others = 0.0;
      for (int m = 0; m < L; m++) begin
        if (m != hot) fitted_others += fit_field(fit, m, f) / (L - 1);
      end
      fitted = fit_field(fit, hot, f) - fitted_others;
      $display("outlier: %s of lane %0d at %.1f LSB from the others' mean %.1f (started %0d, least squares %.1f over %0d words)",
               field_name(f), hot, distance, others, cm_delta[f], fitted, fit.words);
      if (f == FIELD_B) continue;
      expect_true(abs_real(distance) <= 0.75 * abs_real(real'(cm_delta[f])),
                  $sformatf("%s of the outlier closed a quarter of its distance", field_name(f)));
    end
    expect_write(ADDR_CTRL, 32'h0, 1'b0);
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  initial begin : bandwidth_process     wait (test_index == TEST_BANDWIDTH);     enter_test(); test_bandwidth();     test_done = 1'b1; end
  initial begin : tracking_long_process wait (test_index == TEST_TRACKING_LONG); enter_test(); test_tracking_long(); test_done = 1'b1; end
  initial begin : outlier_process       wait (test_index == TEST_OUTLIER);       enter_test(); test_outlier();       test_done = 1'b1; end
