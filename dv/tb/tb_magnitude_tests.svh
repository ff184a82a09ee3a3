// ============================================================================
// tb_magnitude_tests.svh : magnitude-mode tone residual test
// ============================================================================

// Included in the testbench module after tb_guard_tests.svh.

  localparam int TEST_SIXTEEN_MAG_TONE = 130;

  initial begin
    extra_tests["sixteen_mag_tone"] = TEST_SIXTEEN_MAG_TONE;
  end

  // ==========================================================================
  // Interleaving spur of a tone
  // ==========================================================================

  // Tones lie on a grid of 2^16 bins of the full rate, and spurs are taken
  // over 2^16 words, so every tone and image falls on a whole bin.
  localparam int  TONE_GRID      = 1 << 16;
  localparam int  TONE_WORDS     = 1 << 16;
  localparam real TONE_EXCESS_DB = 1.5;

  real tone_cos [];
  real tone_sin [];

  function automatic int fold_bin(int bin);
    bin = bin & (TONE_GRID - 1);
    return (bin > TONE_GRID / 2) ? TONE_GRID - bin : bin;
  endfunction

  // one-sided power of a bin, the series taken lane after lane
  function automatic real bin_power(ref int series [], input int bin);
    real re;
    real im;
    real scale;
    int  index;
    if (tone_cos.size() == 0) begin
      tone_cos = new[TONE_GRID];
      tone_sin = new[TONE_GRID];
      for (int i = 0; i < TONE_GRID; i++) begin
        tone_cos[i] = $cos(TWO_PI * i / TONE_GRID);
        tone_sin[i] = $sin(TWO_PI * i / TONE_GRID);
      end
    end
    re    = 0.0;
    im    = 0.0;
    index = 0;
    foreach (series[n]) begin
      re   += series[n] * tone_cos[index];
      im   -= series[n] * tone_sin[index];
      index = (index + bin) & (TONE_GRID - 1);
    end
    scale = (bin == 0 || bin == TONE_GRID / 2) ? 1.0 : 2.0;
    return scale * (re * re + im * im) / (real'(series.size()) * real'(series.size()));
  endfunction

  // Images of the tone and offset tones at multiples of fs/LANES, against
  // the tone, as the C-model gate counts them
  function automatic real tone_spur_db(ref int series [], input int bin);
    bit  spur_bins [int];
    int  step;
    real spur;
    step = TONE_GRID / L;
    for (int k = 1; k < L; k++) begin
      spur_bins[fold_bin(k * step + bin)] = 1'b1;
      spur_bins[fold_bin(k * step - bin)] = 1'b1;
      spur_bins[fold_bin(k * step)]       = 1'b1;
    end
    spur_bins.delete(0);
    spur_bins.delete(fold_bin(bin));
    spur = 0.0;
    foreach (spur_bins[b]) spur += bin_power(series, b);
    return 10.0 * $log10(spur / bin_power(series, bin) + 1e-300);
  endfunction

  // ==========================================================================
  // Least-squares bank of a tone
  // ==========================================================================

  // A single tone cannot tell B from G, so B is held at zero and G, S and K
  // are fitted, as the gate fits them. Fields are in field LSB.
  function automatic bit tone_bank(lane_record record, output longint field [MAX_LANES][3]);
    bank_fit fit_of;
    int      pick [3];
    real     a [3][4];
    real     factor;
    real     swap;
    int      pivot;
    pick   = '{0, 1, 3};
    fit_of = new(L);
    foreach (record.code[i]) fit_of.add(record.code[i], record.ideal[i]);
    for (int m = 0; m < L; m++) begin
      for (int i = 0; i < 3; i++) begin
        for (int j = 0; j < 3; j++) a[i][j] = fit_of.gram[m][pick[i]][pick[j]];
        a[i][3] = fit_of.target_sum[m][pick[i]];
      end
      for (int c = 0; c < 3; c++) begin
        pivot = c;
        for (int r = c + 1; r < 3; r++) begin
          if (abs_real(a[r][c]) > abs_real(a[pivot][c])) pivot = r;
        end
        if (a[pivot][c] == 0.0) return 1'b0;
        for (int j = 0; j < 4; j++) begin
          swap        = a[c][j];
          a[c][j]     = a[pivot][j];
          a[pivot][j] = swap;
        end
        for (int r = 0; r < 3; r++) begin
          if (r == c) continue;
          factor = a[r][c] / a[c][c];
          for (int j = c; j < 4; j++) a[r][j] -= factor * a[c][j];
        end
      end
      field[m][0] = longint'(a[0][3] / a[0][0] * real'(longint'(1) << TF));
      field[m][1] = longint'(a[1][3] / a[1][1] * real'(longint'(1) << TF));
      field[m][2] = longint'(a[2][3] / a[2][2] * real'(longint'(1) << KF));
    end
    return 1'b1;
  endfunction

  // Recorded words 1 to size - 2 through G, S and K in field LSB, B at zero
  function automatic void tone_filter(lane_record record, longint field [MAX_LANES][3],
                                      ref int series []);
    longint rounded;
    longint previous;
    longint following;
    bit     saturated;
    series = new[(record.code.size() - 2) * L];
    for (int i = 1; i + 1 < record.code.size(); i++) begin
      for (int m = 0; m < L; m++) begin
        previous  = longint'((m == 0) ? record.code[i - 1][L - 1] : record.code[i][m - 1]);
        following = longint'((m == L - 1) ? record.code[i + 1][0] : record.code[i][m + 1]);
        filter_word(previous, longint'(record.code[i][m]), following, field[m][0], field[m][1],
                    0, field[m][2], rounded, saturated);
        series[(i - 1) * L + m] = int'(rounded);
      end
    end
  endfunction

  // ==========================================================================
  // sixteen_mag_tone
  // ==========================================================================

  // One tone at -1 dBFS on bin +bin of 2^16 (3297 by default, the gate's low
  // tone) with gain, offset, skew and bandwidth mismatch, reset gears,
  // magnitude mode from reset. After +words words (2^21, the settling
  // target) the spur over the last 2^16 output words must lie within 1.5 dB
  // of the spur of the same input through its least-squares bank.
  task automatic test_sixteen_mag_tone();
    int        bin;
    longint    run_words;
    longint    enable_edge;
    longint    captured;
    real       before_db;
    real       optimum_db;
    real       after_db;
    real       fitted_mean;
    real       engine_mean;
    int        input_words [];
    int        optimum_words [];
    int        output_words [];
    longint    field [MAX_LANES][3];
    longint    none [MAX_LANES][3];
    chg_bank_t bank;
    bit [31:0] updates;
    bit [31:0] reverts;
    bin       = 3297;
    run_words = longint'(1) << 21;
    none      = '{default: 0};
    void'($value$plusargs("bin=%d", bin));
    void'($value$plusargs("words=%d", run_words));

    synth    = new(L, W);
    directed = new(L, W, synth);
    adc_src  = directed;
    draw_converter();
    set_single_tone(real'(bin) / TONE_GRID);
    wait_out_of_reset();
    $display("sixteen_mag_tone: tone at %0d/%0d of the full rate", bin, TONE_GRID);
    for (int m = 0; m < L; m++) begin
      $display("sixteen_mag_tone: lane %0d gain %.4f%%, offset %.2f LSB, skew %.4f%%, bandwidth %.3f%%",
               m, 100.0 * lane_gain[m], lane_offset[m], 100.0 * lane_skew[m],
               100.0 * lane_bandwidth[m]);
    end

    // uncorrected input and its least-squares correction
    synth.record = new();
    while (synth.record.code.size() < TONE_WORDS + 2) @(negedge clk);
    tone_filter(synth.record, none, input_words);
    before_db = tone_spur_db(input_words, bin);
    require(tone_bank(synth.record, field), "least-squares fit of the tone is singular");
    tone_filter(synth.record, field, optimum_words);
    optimum_db   = tone_spur_db(optimum_words, bin);
    synth.record = null;

    expect_write(ADDR_CTRL, CTRL_ENABLE | CTRL_MAGNITUDE, 1'b0);
    expect_read(ADDR_CTRL, CTRL_ENABLE | CTRL_MAGNITUDE);
    enable_edge    = edge_count;
    watchdog_limit = enable_edge + run_words + 4 * ((longint'(1) << 16) + GUARD_WORDS);

    // last 2^16 output words of the run
    wait_edge(enable_edge + run_words - TONE_WORDS);
    output_words = new[TONE_WORDS * L];
    captured     = 0;
    while (captured < TONE_WORDS) begin
      @(negedge clk);
      if (s_tvalid !== 1'b1) continue;
      for (int m = 0; m < L; m++) output_words[captured * L + m] = int'(out_sample(m));
      captured++;
    end
    after_db = tone_spur_db(output_words, bin);

    read_bank(ADDR_BANK_ACTIVE, bank);
    fitted_mean = 0.0;
    for (int m = 0; m < L; m++) fitted_mean += real'(field[m][1]) / L;
    engine_mean = field_mean(bank, FIELD_S);
    for (int m = 0; m < L; m++) begin
      $display("sixteen_mag_tone: lane %0d S %.1f LSB against the lane mean, least squares %.1f",
               m, real'(bank[m].s) - engine_mean, real'(field[m][1]) - fitted_mean);
    end
    read_value(ADDR_COUNTERS + 12'(4 * COUNT_UPDATES), updates);
    read_value(ADDR_COUNTERS + 12'(4 * COUNT_REVERTS), reverts);
    $display("sixteen_mag_tone: %0d updates, %0d reverts in %0d words", updates, reverts,
             edge_count - enable_edge);
    $display("sixteen_mag_tone: spur %.2f dBc before, %.2f dBc after, least-squares bank %.2f dBc, excess %.2f dB",
             before_db, after_db, optimum_db, after_db - optimum_db);
    expect_true(after_db <= optimum_db + TONE_EXCESS_DB,
                $sformatf("spur %.2f dBc within %.1f dB of the least-squares bank's %.2f dBc",
                          after_db, TONE_EXCESS_DB, optimum_db));
    expect_write(ADDR_CTRL, 32'h0, 1'b0);
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  initial begin : sixteen_mag_tone_process wait (test_index == TEST_SIXTEEN_MAG_TONE); enter_test(); test_sixteen_mag_tone(); test_done = 1'b1; end
