// ============================================================================
// tb_bandwidth_tests.svh : bandwidth estimate and window gap tests
// ============================================================================

// Included in the testbench module after tb_calibration_tests.svh.

  localparam int TEST_G3_SWITCH = 110;
  localparam int TEST_G6_GAP    = 111;

  localparam int  REASON_ABORTED   = 1;
  localparam real SWITCH_TONE_FREQ = 3297.0 / 65536.0;

  localparam int TEST_G4_DRIFT  = 112;

  initial begin
    extra_tests["g3_switch"] = TEST_G3_SWITCH;
    extra_tests["g6_gap"]    = TEST_G6_GAP;
    extra_tests["g4_drift"]  = TEST_G4_DRIFT;
  end

  // amplitude of a sine, and rms of noise, at a level in dB of a full-scale sine
  function automatic real sine_amplitude(real level_db);
    return FULL_SCALE * 10.0 ** (level_db / 20.0);
  endfunction

  function automatic real noise_rms(real level_db);
    return FULL_SCALE * $sqrt(0.5) * 10.0 ** (level_db / 20.0);
  endfunction

  // ==========================================================================
  // g3_switch
  // ==========================================================================

  // A tone at 3297/65536 of the full rate and -1 dBFS through per-lane gain,
  // offset, skew and bandwidth front ends, adaptation enabled from reset.
  // A single tone sees B only as 2 cos(w) times G, so B must not move while
  // the tone lasts. The input then turns to flat noise from 0 to 0.45 of the
  // full rate at -16 dBFS. After the settling time G and B of every lane,
  // less their lane means, must match the least-squares bank of the noise:
  // B within 10% and G within 25% of the largest least-squares B deviation,
  // the tolerances of the bandwidth test.
  task automatic test_g3_switch();
    int        block_log2;
    longint    tone_words;
    longint    noise_words;
    longint    enable_edge;
    longint    switch_edge;
    bit        magnitude;
    real       spread;
    int        tone_blocks;
    int        tone_frozen;
    int        noise_blocks;
    int        noise_qualified;
    int        noise_frozen;
    int        reverts;
    int        moved_blocks;
    longint    moved;
    longint    worst_moved;
    real       optimum [MAX_LANES][NUM_FIELDS];
    real       optimum_mean [NUM_FIELDS];
    real       largest;
    real       tolerance [NUM_FIELDS];
    real       seen;
    real       target;
    int        field;
    bit [31:0] verdict;
    chg_bank_t start_bank;
    chg_bank_t bank;
    bank_fit   fit;
    block_log2  = 12;
    tone_words  = 172032;
    noise_words = 337920;
    spread      = 0.003;
    void'($value$plusargs("log2=%d", block_log2));
    void'($value$plusargs("tone_words=%d", tone_words));
    void'($value$plusargs("noise_words=%d", noise_words));
    void'($value$plusargs("magnitude=%d", magnitude));

    front = new(L, W, FRONT_END_POLE, FULL_SCALE / 8.0);
    front.set_tone(SWITCH_TONE_FREQ, sine_amplitude(-1.0));
    for (int i = 0; i < L + 2; i++) front.window[i] = front.advance();
    directed = new(L, W, front);
    adc_src  = directed;
    wait_out_of_reset();
    do begin
      for (int m = 0; m < L; m++) begin
        front.set_lane(m, draw_within(0.01), draw_within(0.0025 * FULL_SCALE), draw_within(0.002),
                       draw_within(spread));
      end
    end while (tap_spread() < 0.5 * spread);
    set_block_lengths(block_log2);
    read_bank(ADDR_BANK_ACTIVE, start_bank);
    expect_write(ADDR_CTRL, CTRL_ENABLE | (magnitude ? CTRL_MAGNITUDE : 0), 1'b0);
    enable_edge    = edge_count;
    watchdog_limit = edge_count + 2 * (tone_words + noise_words) +
                     4 * ((longint'(1) << 16) + GUARD_WORDS);
    $display("g3_switch: tone at %.6f of the full rate, %s mode, blocks of 2^%0d words",
             SWITCH_TONE_FREQ, magnitude ? "magnitude" : "sign", block_log2);

    // tone, B held at every swap point
    worst_moved = 0;
    while (edge_count - enable_edge < tone_words) begin
      wait_block_start();
      wait_edge(blk_start + 3);
      read_bank(ADDR_BANK_ACTIVE, bank);
      moved = 0;
      for (int m = 0; m < L; m++) begin
        moved = abs_long(longint'(coef_field(bank[m], FIELD_B)) -
                         longint'(coef_field(start_bank[m], FIELD_B)));
        if (moved > worst_moved) worst_moved = moved;
        if (moved != 0 && moved_blocks == 0) begin
          report($sformatf("block %0d: B of lane %0d moved %0d LSB on the tone", blk_index, m,
                           moved));
        end
      end
      if (worst_moved != 0) moved_blocks++;
      block_verdict(verdict);
      tone_blocks++;
      if (verdict[VERDICT_QUALIFIED] && verdict[VERDICT_B_FREEZE]) tone_frozen++;
      if (verdict[VERDICT_REVERT]) reverts++;
    end
    wait_block_start();
    wait_edge(blk_start + 3);
    read_bank(ADDR_BANK_ACTIVE, bank);
    for (int m = 0; m < L; m++) begin
      moved = abs_long(longint'(coef_field(bank[m], FIELD_B)) -
                       longint'(coef_field(start_bank[m], FIELD_B)));
      if (moved > worst_moved) worst_moved = moved;
      $display("g3_switch: lane %0d after the tone K %.1f, G %.1f, S %.1f, B %.1f LSB against the lane mean",
               m, centred(bank, FIELD_K, m), centred(bank, FIELD_G, m), centred(bank, FIELD_S, m),
               centred(bank, FIELD_B, m));
    end
    $display("g3_switch: %0d tone blocks, %0d with B frozen, B moved at most %0d LSB",
             tone_blocks, tone_frozen, worst_moved);
    expect_true(worst_moved == 0, "B of every lane held on the tone");

    // flat noise from the next block on
    wait_next_block_edge();
    fit       = new(L);
    front.fit = fit;
    front.set_band(0.0, 0.45, noise_rms(-16.0));
    switch_edge = edge_count;
    while (edge_count - switch_edge < noise_words) begin
      wait_block_start();
      if (fit.words >= (longint'(1) << 18)) front.fit = null;
      block_verdict(verdict);
      noise_blocks++;
      if (verdict[VERDICT_QUALIFIED]) noise_qualified++;
      if (verdict[VERDICT_QUALIFIED] && verdict[VERDICT_B_FREEZE]) noise_frozen++;
      if (verdict[VERDICT_REVERT]) reverts++;
    end
    front.fit = null;
    wait_block_start();
    wait_edge(blk_start + 3);
    read_bank(ADDR_BANK_ACTIVE, bank);
    $display("g3_switch: %0d noise blocks, %0d qualified, %0d with B frozen, %0d reverts in all",
             noise_blocks, noise_qualified, noise_frozen, reverts);

    // least-squares bank of the noise, less its lane mean
    require(fit.solve_lanes(), "least-squares fit of the noise is singular");
    largest = 0.0;
    for (int f = 0; f < NUM_FIELDS; f++) begin
      optimum_mean[f] = 0.0;
      for (int m = 0; m < L; m++) begin
        optimum[m][f]    = fit_field(fit, m, f);
        optimum_mean[f] += optimum[m][f] / L;
      end
    end
    for (int m = 0; m < L; m++) begin
      if (abs_real(optimum[m][FIELD_B] - optimum_mean[FIELD_B]) > largest) begin
        largest = abs_real(optimum[m][FIELD_B] - optimum_mean[FIELD_B]);
      end
    end
    tolerance[FIELD_B] = 0.10 * largest;
    tolerance[FIELD_G] = 0.25 * largest;
    expect_true(largest > 0.001 * field_scale(FIELD_B),
                "least-squares B of the lanes spread by more than 0.1% of a tap");
    for (int m = 0; m < L; m++) begin
      $display("g3_switch: lane %0d K %.1f (%.1f), G %.1f (%.1f), S %.1f (%.1f), B %.1f (%.1f) LSB against the lane mean (least squares)",
               m, centred(bank, FIELD_K, m), optimum[m][FIELD_K] - optimum_mean[FIELD_K],
               centred(bank, FIELD_G, m), optimum[m][FIELD_G] - optimum_mean[FIELD_G],
               centred(bank, FIELD_S, m), optimum[m][FIELD_S] - optimum_mean[FIELD_S],
               centred(bank, FIELD_B, m), optimum[m][FIELD_B] - optimum_mean[FIELD_B]);
    end
    for (int i = 0; i < 2; i++) begin
      field = (i == 0) ? FIELD_G : FIELD_B;
      for (int m = 0; m < L; m++) begin
        seen   = centred(bank, field, m);
        target = optimum[m][field] - optimum_mean[field];
        expect_true(abs_real(seen - target) <= tolerance[field],
                    $sformatf("%s of lane %0d at %.1f LSB against the lane mean, least squares %.1f, tolerance %.1f",
                              field_name(field), m, seen, target, tolerance[field]));
      end
    end
    expect_write(ADDR_CTRL, 32'h0, 1'b0);
  endtask

  // ==========================================================================
  // g6_gap
  // ==========================================================================

  // Colored noise with small lane mismatch, adaptation on. In some blocks an
  // invalid word is placed on the word after the window's last word, which
  // must abort the block: reason aborted, SNAP_INFO aborted, no update and
  // an unchanged active bank. In others it is placed two words after the
  // window's last word, on a guard word that no product of the window
  // reaches, and the block must qualify and update. The block checks compare
  // the snapshot and the banks with the model in every block.
  task automatic test_g6_gap();
    int        block_log2;
    int        rounds;
    int        plan [$];
    int        after;
    int        aborted_seen;
    int        updated_seen;
    longint    target;
    bit [31:0] verdict;
    bit [31:0] info;
    bit [31:0] updates_before;
    bit [31:0] updates_after;
    chg_bank_t bank_before;
    chg_bank_t bank_after;
    block_log2 = 10;
    rounds     = 3;
    void'($value$plusargs("log2=%d", block_log2));
    void'($value$plusargs("rounds=%d", rounds));
    for (int r = 0; r < rounds; r++) plan = {plan, 1, 2};
    plan.shuffle();

    front_setup();
    for (int m = 0; m < L; m++) begin
      front.set_lane(m, draw_within(0.01), draw_within(0.0025 * FULL_SCALE), draw_within(0.002),
                     draw_within(0.002));
    end
    set_block_lengths(block_log2);
    wait_block_log2(block_log2);
    expect_write(ADDR_CTRL, CTRL_ENABLE, 1'b0);
    watchdog_limit = edge_count + (2 * plan.size() + 6) * ((longint'(1) << 16) + GUARD_WORDS);
    wait_block_start();

    foreach (plan[i]) begin
      after = plan[i];
      wait_block_start();
      wait_edge(blk_start + 3);
      read_bank(ADDR_BANK_ACTIVE, bank_before);
      read_value(ADDR_COUNTERS + 12'(4 * COUNT_UPDATES), updates_before);

      // the driver forms the word taken at target on the falling edge before it
      target = blk_start + (longint'(1) << blk_n) + after - 1;
      wait_edge(target - 1);
      directed.push_idle(1);
      block_verdict(verdict);
      read_value(ADDR_SNAP_INFO, info);
      read_value(ADDR_COUNTERS + 12'(4 * COUNT_UPDATES), updates_after);
      $display("g6_gap: block %0d, invalid word %0d after the window's last word: %s",
               blk_index, after, reasons_image(verdict));

      wait_block_start();
      wait_edge(blk_start + 3);
      read_bank(ADDR_BANK_ACTIVE, bank_after);
      if (after == 1) begin
        aborted_seen++;
        compare(CHECK_SPEC, "reason aborted, gap on the word after the window", 64'(1),
                64'(verdict[REASON_ABORTED]));
        compare(CHECK_SPEC, "QUALIFIED, gap on the word after the window", 64'(0),
                64'(verdict[VERDICT_QUALIFIED]));
        compare(CHECK_SPEC, "SNAP_INFO aborted, gap on the word after the window", 64'(1),
                64'(info[0]));
        compare(CHECK_SPEC, "UPDATES counter over an aborted block", 64'(updates_before),
                64'(updates_after));
        for (int m = 0; m < L; m++) begin
          for (int f = 0; f < NUM_FIELDS; f++) begin
            compare(CHECK_SPEC, $sformatf("active %s of lane %0d after an aborted block",
                                          field_name(f), m),
                    64'(coef_field(bank_before[m], f)), 64'(coef_field(bank_after[m], f)));
          end
        end
      end else begin
        updated_seen++;
        compare(CHECK_SPEC, "reason aborted, gap two words after the window", 64'(0),
                64'(verdict[REASON_ABORTED]));
        compare(CHECK_SPEC, "SNAP_INFO aborted, gap two words after the window", 64'(0),
                64'(info[0]));
        compare(CHECK_SPEC, "QUALIFIED, gap two words after the window", 64'(1),
                64'(verdict[VERDICT_QUALIFIED]));
        compare(CHECK_SPEC, "UPDATES counter over a block with a guard-word gap",
                64'(updates_before) + 64'(verdict[VERDICT_QUALIFIED] && !verdict[VERDICT_REVERT]),
                64'(updates_after));
      end
    end
    $display("g6_gap: %0d blocks with the gap after the window, %0d with it two words later",
             aborted_seen, updated_seen);
    expect_write(ADDR_CTRL, 32'h0, 1'b0);
  endtask

  // ==========================================================================
  // g4_drift
  // ==========================================================================

  // Flat noise from 0.15 to 0.35 of the full rate at -18 dBFS rms, with
  // gain, offset and skew mismatch but equal bandwidths, so the
  // least-squares B of every lane is the lane mean. Reset gears, sign mode.
  // Once in tracking, the distance of each lane's B from the lane mean may
  // grow beyond its distance at the gear change by at most
  // 4 * 2^q * sqrt(T) + 1 LSB after T blocks, with q the tracking gear's
  // upper B step bound. A sign update whose error signs are no better than
  // random walks that far at four standard deviations, and a steady pull of
  // one step per block passes it after 16 blocks.
  task automatic test_g4_drift();
    longint    tracking_words;
    longint    tracked;
    int        step_log2;
    int        tracked_blocks;
    int        beyond;
    bit        tracking;
    real       base [MAX_LANES];
    real       drift;
    real       worst;
    real       bound;
    bit [31:0] verdict;
    bit [31:0] status;
    chg_bank_t bank;
    tracking_words = longint'(1) << 24;
    void'($value$plusargs("trk_words=%d", tracking_words));
    step_log2 = RESET_STEP_TRK[FIELD_B][1] + C - 18;
    if (step_log2 < 0) step_log2 = 0;
    if (step_log2 > C - 2) step_log2 = C - 2;

    front = new(L, W, FRONT_END_POLE, FULL_SCALE / 8.0);
    front.set_band(0.15, 0.35, FULL_SCALE / 8.0);
    for (int i = 0; i < L + 2; i++) front.window[i] = front.advance();
    directed = new(L, W, front);
    adc_src  = directed;
    wait_out_of_reset();
    for (int m = 0; m < L; m++) begin
      front.set_lane(m, draw_within(0.01), draw_within(0.0025 * FULL_SCALE), draw_within(0.002),
                     0.0);
    end
    expect_write(ADDR_CTRL, CTRL_ENABLE, 1'b0);
    watchdog_limit = edge_count + 2 * tracking_words + 200 * ((longint'(1) << 16) + GUARD_WORDS);

    // acquisition
    tracking = 1'b0;
    while (!tracking && edge_count < watchdog_limit) begin
      wait_block_start();
      block_verdict(verdict);
      read_value(ADDR_STATUS, status);
      tracking = status[STATUS_GEAR];
    end
    require(tracking, "the gear never changed to tracking");
    wait_block_start();
    wait_edge(blk_start + 3);
    read_bank(ADDR_BANK_ACTIVE, bank);
    for (int m = 0; m < L; m++) base[m] = centred(bank, FIELD_B, m);

    // tracking, B read after every swap point
    tracked = 0;
    worst   = 0.0;
    while (tracked < tracking_words && edge_count < watchdog_limit) begin
      block_verdict(verdict);
      tracked += longint'(1) << blk_n;
      tracked_blocks++;
      wait_block_start();
      wait_edge(blk_start + 3);
      read_bank(ADDR_BANK_ACTIVE, bank);
      bound = 4.0 * real'(longint'(1) << step_log2) * $sqrt(real'(tracked_blocks)) + 1.0;
      for (int m = 0; m < L; m++) begin
        drift = abs_real(centred(bank, FIELD_B, m)) - abs_real(base[m]);
        if (drift > worst) worst = drift;
        if (drift > bound) begin
          beyond++;
          if (beyond == 1) begin
            report($sformatf("tracking block %0d: B of lane %0d moved %.1f LSB further from the lane mean (bound %.1f)",
                             tracked_blocks, m, drift, bound));
          end
        end
      end
    end
    require(tracked >= tracking_words,
            $sformatf("%0d of %0d words in tracking", tracked, tracking_words));
    for (int m = 0; m < L; m++) begin
      $display("g4_drift: lane %0d K %.1f, G %.1f, S %.1f, B %.1f LSB against the lane mean, B %.1f at the gear change",
               m, centred(bank, FIELD_K, m), centred(bank, FIELD_G, m), centred(bank, FIELD_S, m),
               centred(bank, FIELD_B, m), base[m]);
    end
    $display("g4_drift: %0d tracking blocks, B step 2^%0d, B at most %.1f LSB further from the lane mean, %0d lane checks beyond the bound",
             tracked_blocks, step_log2, worst, beyond);
    expect_write(ADDR_CTRL, 32'h0, 1'b0);
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  initial begin : g3_switch_process wait (test_index == TEST_G3_SWITCH); enter_test(); test_g3_switch(); test_done = 1'b1; end
  initial begin : g6_gap_process    wait (test_index == TEST_G6_GAP);    enter_test(); test_g6_gap();    test_done = 1'b1; end
  initial begin : g4_drift_process  wait (test_index == TEST_G4_DRIFT);  enter_test(); test_g4_drift();  test_done = 1'b1; end
