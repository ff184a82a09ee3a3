// ============================================================================
// chg_iqc_conv_tests.svh : convergence and qualifier tests of chg_iqc
// ============================================================================

// Included in the testbench module.

  localparam real FULL_SCALE = real'(1 << (W - 1));

  // ==========================================================================
  // Front end and measures
  // ==========================================================================

  // windows of at least 2^10 samples
  function automatic int conv_block_log2();
    int n;
    if ($value$plusargs("block_log2=%d", n)) return n;
    n = 10 - $clog2(S);
    return (n < BLOCK_LOG2_MIN) ? BLOCK_LOG2_MIN : n;
  endfunction

  function automatic int conv_blocks(int fallback);
    int blocks;
    if ($value$plusargs("blocks=%d", blocks)) return blocks;
    return fallback;
  endfunction

  // 2 % gain, 3 degrees, branch filters of different bandwidth, 1 % offsets
  function automatic void default_branches(front_end target, real gain_err = 0.02,
                                           real phase_deg = 3.0);
    target.set_branches(gain_err, phase_deg, '{0.98, 0.02}, '{0.965, 0.035}, 0.01 * FULL_SCALE,
                        -0.008 * FULL_SCALE);
  endfunction

  // one-sided noise over 0.05 to 0.35 of the rate
  task automatic use_front_end(int idle_pct, real noise_rms, bit start = 1'b1);
    front = new(W, seed_of({seed_name, "/front end"}));
    default_branches(front);
    if (noise_rms > 0.0) front.set_noise(0.05, 0.35, noise_rms);
    front_stream          = new(S, W, front);
    front_stream.idle_pct = idle_pct;
    if (start) source = front_stream;
  endtask

  function automatic void bank_taps(chg_iqc_bank_t bank, output cplx_t taps[$]);
    real scale;
    scale = 1.0 / real'(longint'(1) <<< TF);
    taps.delete();
    for (int m = 0; m < T; m++) begin
      taps.push_back(cplx(real'(bank.w[m].re) * scale, real'(bank.w[m].im) * scale));
    end
  endfunction

  // image of a tone at f left by the bank
  function automatic real bank_image_db(chg_iqc_bank_t bank, real f);
    cplx_t taps [$];
    bank_taps(bank, taps);
    return front.image_db(f, taps);
  endfunction

  // mean image over a band
  function automatic real band_image_db(chg_iqc_bank_t bank, real lo, real hi);
    cplx_t taps [$];
    real   sum;
    real   f;
    int    points;
    bank_taps(bank, taps);
    sum    = 0.0;
    points = 32;
    for (int p = 0; p < points; p++) begin
      f   = lo + (hi - lo) * (real'(p) + 0.5) / real'(points);
      sum += $pow(10.0, front.image_db(f, taps) / 10.0);
    end
    return db10(sum / real'(points));
  endfunction

  function automatic real tap_norm(chg_iqc_bank_t bank);
    cplx_t taps [$];
    real   sum;
    bank_taps(bank, taps);
    sum = 0.0;
    foreach (taps[m]) sum += c_abs2(taps[m]);
    return $sqrt(sum);
  endfunction

  task automatic capture(int count, output real z_i[$], output real z_q[$]);
    capture_i.delete();
    capture_q.delete();
    capture_on = 1'b1;
    while (capture_i.size() < count) @(negedge clk);
    capture_on = 1'b0;
    z_i = capture_i[0:count-1];
    z_q = capture_q[0:count-1];
  endtask

  // Hann-windowed DFT power at f
  function automatic real dft_power(real z_i[$], real z_q[$], real f);
    cplx_t sum;
    cplx_t phasor;
    cplx_t step;
    real   window;
    int    count;
    count  = z_i.size();
    sum    = cplx(0.0, 0.0);
    phasor = cplx(1.0, 0.0);
    step   = c_expj(-2.0 * PI * f);
    for (int n = 0; n < count; n++) begin
      window = 0.5 - 0.5 * $cos(2.0 * PI * real'(n) / real'(count));
      sum    = c_add(sum, c_scale(c_mul(cplx(z_i[n], z_q[n]), phasor), window));
      phasor = c_mul(phasor, step);
      if (n % 256 == 255) phasor = c_expj(-2.0 * PI * f * real'(n + 1));
    end
    return c_abs2(sum);
  endfunction

  function automatic real real_abs(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  function automatic real mean_of(real values[$]);
    real sum;
    sum = 0.0;
    foreach (values[n]) sum += values[n];
    return sum / real'(values.size());
  endfunction

  // median power of probes away from avoid
  function automatic real floor_power(real z_i[$], real z_q[$], real avoid[$]);
    real powers [$];
    real f;
    bit  near;
    for (int p = 0; p < 48; p++) begin
      f    = -0.5 + (real'(p) + 0.5) / 48.0;
      near = 1'b0;
      foreach (avoid[a]) begin
        if (f - avoid[a] < 8.0 / real'(z_i.size()) && avoid[a] - f < 8.0 / real'(z_i.size()))
          near = 1'b1;
      end
      if (!near) powers.push_back(dft_power(z_i, z_q, f));
    end
    powers.sort();
    return powers[powers.size() / 2];
  endfunction

  // An image within 12 dB of the median probe passes as floor, since noise
  // alone exceeds that level with a chance near e^-11.
  task automatic tone_image(real f, real avoid[$], int count, output real image_db,
                            output real floor_db);
    real z_i [$];
    real z_q [$];
    real tone;
    capture(count, z_i, z_q);
    for (int i = 0; i < z_i.size(); i++) begin
      z_i[i] = z_i[i];
    end
    tone     = dft_power(z_i, z_q, f);
    image_db = db10(dft_power(z_i, z_q, -f) / tone);
    avoid.push_back(f);
    avoid.push_back(-f);
    avoid.push_back(0.0);
    floor_db = db10(floor_power(z_i, z_q, avoid) / tone);
  endtask

  // image band against signal band, floor from the bins past 0.43
  task automatic band_image(real lo, real hi, int segments, output real image_db,
                            output real floor_db);
    localparam int POINTS = 1024;
    real z_i [$];
    real z_q [$];
    real re [];
    real im [];
    real power [POINTS];
    real f;
    real band;
    real image;
    real quiet;
    int  band_bins;
    int  quiet_bins;
    capture(POINTS * segments, z_i, z_q);
    for (int k = 0; k < POINTS; k++) power[k] = 0.0;
    re = new[POINTS];
    im = new[POINTS];
    for (int segment = 0; segment < segments; segment++) begin
      for (int n = 0; n < POINTS; n++) begin
        real window;
        window = 0.5 - 0.5 * $cos(2.0 * PI * real'(n) / real'(POINTS));
        re[n]  = z_i[segment * POINTS + n] * window;
        im[n]  = z_q[segment * POINTS + n] * window;
      end
      fft(re, im);
      for (int k = 0; k < POINTS; k++) power[k] += re[k] * re[k] + im[k] * im[k];
    end
    band       = 0.0;
    image      = 0.0;
    quiet      = 0.0;
    band_bins  = 0;
    quiet_bins = 0;
    for (int k = 0; k < POINTS; k++) begin
      f = (k < POINTS / 2) ? real'(k) / real'(POINTS) : real'(k - POINTS) / real'(POINTS);
      if (f >= lo && f <= hi) begin
        band += power[k];
        band_bins++;
      end
      if (-f >= lo && -f <= hi) image += power[k];
      if (f >= 0.43 || f <= -0.43) begin
        quiet += power[k];
        quiet_bins++;
      end
    end
    image_db = db10(image / band);
    floor_db = db10(quiet / real'(quiet_bins) * real'(band_bins) / band);
  endtask

  task automatic output_mean(int count, output real mean_i, output real mean_q);
    real z_i [$];
    real z_q [$];
    capture(count, z_i, z_q);
    mean_i = mean_of(z_i);
    mean_q = mean_of(z_q);
  endtask

  task automatic require_no_revert();
    longint    reverts;
    bit [31:0] causes;
    read_counter(COUNT_REVERTS, reverts);
    read_reg(ADDR_IRQ_STATUS, causes);
    require(reverts == 0, $sformatf("%0d reverts, none expected", reverts));
    require(!causes[CAUSE_REVERT], "the REVERT cause is set, no revert expected");
  endtask

  task automatic enable_adaptation(bit magnitude = 1'b1);
    expect_write(ADDR_CTRL, CTRL_ENABLE | (magnitude ? CTRL_MAGNITUDE : 32'h0), 1'b0);
  endtask

  // at most limit blocks
  task automatic run_to_tracking(int limit, output bit reached);
    bit [31:0] status;
    reached = 1'b0;
    for (int block = 0; block < limit && !reached; block++) begin
      wait_results(1);
      read_status(status);
      reached = status[STATUS_GEAR];
    end
  endtask

  function automatic string db_text(real value);
    return $sformatf("%0.1f dB", value);
  endfunction

  // ==========================================================================
  // conv_noise: one-sided noise from reset with the default guard
  // ==========================================================================

  task automatic test_conv_noise();
    int  n;
    int  blocks;
    real start_db;
    real start_floor_db;
    real end_db;
    real end_floor_db;
    real bank_start_db;
    real bank_end_db;
    n      = conv_block_log2();
    blocks = conv_blocks(40);
    watchdog_limit = longint'(blocks + 4) * ((1 << n) + GUARD_BEATS + LEAD) * 2 + 50_000;
    use_front_end(5, 0.25, 1'b0);
    wait_live();
    write_gears(n, n);
    enable_adaptation();
    source        = front_stream;
    bank_start_db = band_image_db('0, 0.05, 0.35);
    band_image(0.05, 0.35, 1, start_db, start_floor_db);
    wait_results(blocks);
    bank_end_db = band_image_db(u_dut.active, 0.05, 0.35);
    band_image(0.05, 0.35, 4, end_db, end_floor_db);
    $display("conv_noise: image of the bank %s from reset, %s after %0d blocks",
             db_text(bank_start_db), db_text(bank_end_db), blocks);
    $display("conv_noise: image on the output %s (floor %s) from reset, %s (floor %s) at the end",
             db_text(start_db), db_text(start_floor_db), db_text(end_db), db_text(end_floor_db));
    // Band-limited noise has slow directions, so the last dB belong to the
    // long runs and the image must fall by 20 dB here.
    require(bank_end_db <= bank_start_db - 20.0,
            $sformatf("image of the bank fell from %s to %s only", db_text(bank_start_db),
                      db_text(bank_end_db)));
    require(end_db <= start_db - 15.0 || end_db <= end_floor_db + 3.0,
            $sformatf("output image fell from %s to %s only", db_text(start_db), db_text(end_db)));
    require_no_revert();
  endtask

  // ==========================================================================
  // conv_tone: a single tone
  // ==========================================================================

  task automatic tone_run(string name, real freq, real amp, int blocks, real target_db,
                          output real bank_db);
    int  n;
    real image_db;
    real floor_db;
    real start_db;
    real avoid [$];
    n = conv_block_log2();
    watchdog_limit = longint'(blocks + 4) * ((1 << n) + GUARD_BEATS + LEAD) * 2 + 50_000;
    use_front_end(5, 0.0, 1'b0);
    front.add_tone(freq, amp);
    wait_live();
    write_gears(n, n);
    enable_adaptation();
    source   = front_stream;
    start_db = bank_image_db('0, freq);
    wait_results(blocks);
    bank_db = bank_image_db(u_dut.active, freq);
    tone_image(freq, avoid, 4096, image_db, floor_db);
    $display("%s: image of a tone at %0.3f, bank %s from reset, %s after %0d blocks", name, freq,
             db_text(start_db), db_text(bank_db), blocks);
    $display("%s: image on the output %s, floor %s", name, db_text(image_db), db_text(floor_db));
    require(bank_db <= target_db, $sformatf("image of the bank %s, at most %s expected",
                                            db_text(bank_db), db_text(target_db)));
    require(image_db <= target_db || image_db <= floor_db + 12.0,
            $sformatf("output image %s, above %s and the floor %s plus 12 dB", db_text(image_db),
                      db_text(target_db), db_text(floor_db)));
  endtask

  task automatic test_conv_tone();
    real bank_db;
    tone_run("conv_tone", 0.11, 0.5, conv_blocks(30), -50.0, bank_db);
    require_no_revert();
  endtask

  // ==========================================================================
  // two_tones: 0.03 and -0.035 of the rate, power ratio 20, default leak
  // ==========================================================================

  // The weak tone's direction has an eigenvalue with a slightly negative real
  // part, which the leakage holds: its image must not grow, while the strong
  // tone's image is removed.
  task automatic test_two_tones();
    int            n;
    int            blocks;
    real           strong_start;
    real           weak_start;
    real           strong_mid;
    real           weak_mid;
    real           strong_end;
    real           weak_end;
    real           norm_mid;
    real           norm_end;
    real           out_strong;
    real           floor_strong;
    real           z_i [$];
    real           z_q [$];
    real           amp_strong;
    real           amp_weak;
    n          = conv_block_log2();
    blocks     = conv_blocks(64);
    amp_strong = 0.4;
    amp_weak   = 0.4 / $sqrt(20.0);
    watchdog_limit = longint'(blocks + 4) * ((1 << n) + GUARD_BEATS + LEAD) * 2 + 50_000;
    use_front_end(5, 0.0, 1'b0);
    front.add_tone(0.03, amp_strong);
    front.add_tone(-0.035, amp_weak);
    wait_live();
    write_gears(n, n);
    enable_adaptation();
    source       = front_stream;
    strong_start = bank_image_db('0, 0.03);
    weak_start   = bank_image_db('0, -0.035);
    wait_results(blocks / 2);
    strong_mid = bank_image_db(u_dut.active, 0.03);
    weak_mid   = bank_image_db(u_dut.active, -0.035);
    norm_mid   = tap_norm(u_dut.active);
    wait_results(blocks - blocks / 2);
    strong_end = bank_image_db(u_dut.active, 0.03);
    weak_end   = bank_image_db(u_dut.active, -0.035);
    norm_end   = tap_norm(u_dut.active);
    capture(8192, z_i, z_q);
    out_strong   = db10(dft_power(z_i, z_q, -0.03) / dft_power(z_i, z_q, 0.03));
    floor_strong = db10(floor_power(z_i, z_q, '{0.03, -0.03, 0.035, -0.035, 0.0}) /
                        dft_power(z_i, z_q, 0.03));
    $display("two_tones: bank image at 0.03 %s, %s, %s; at -0.035 %s, %s, %s (reset, middle, end)",
             db_text(strong_start), db_text(strong_mid), db_text(strong_end), db_text(weak_start),
             db_text(weak_mid), db_text(weak_end));
    $display("two_tones: tap norm %0.5f then %0.5f, output image of the strong tone %s, floor %s",
             norm_mid, norm_end, db_text(out_strong), db_text(floor_strong));
    require(strong_end <= -45.0, $sformatf("image of the strong tone %s at the end, at most -45 dB",
                                           db_text(strong_end)));
    require(out_strong <= -45.0 || out_strong <= floor_strong + 12.0,
            $sformatf("output image of the strong tone %s", db_text(out_strong)));
    require(weak_end <= weak_mid + 3.0 && weak_end <= weak_start + 3.0,
            $sformatf("image of the weak tone grew from %s to %s", db_text(weak_mid),
                      db_text(weak_end)));
    require(norm_end <= 1.25 * norm_mid, $sformatf("taps grew from %0.5f to %0.5f", norm_mid,
                                                   norm_end));
    require_no_revert();
  endtask

  // ==========================================================================
  // Improper inputs: real-valued noise and a tone at half the rate
  // ==========================================================================

  task automatic improper_run(string name, bit half_rate);
    int            n;
    int            blocks;
    chg_iqc_bank_t loaded;
    longint        improper;
    longint        ended;
    longint        tap_updates;
    longint        offset_updates;
    real           mean_i;
    real           mean_q;
    real           start_i;
    real           start_q;
    n      = conv_block_log2();
    blocks = conv_blocks(16);
    watchdog_limit = longint'(blocks + 4) * ((1 << n) + GUARD_BEATS + LEAD) * 2 + 50_000;
    use_front_end(5, 0.0, 1'b0);
    if (half_rate) begin
      front.add_tone(0.5, 0.5);
    end else begin
      front.set_noise(0.05, 0.35, 0.25);
      front.real_valued = 1'b1;
    end
    wait_live();
    write_gears(n, n);

    // taps within 1/64, offsets zero
    loaded     = random_bank(0, C - 5);
    loaded.d_i = '0;
    loaded.d_q = '0;
    load_shadow(loaded);
    expect_write(ADDR_CTRL, CTRL_COMMIT | CTRL_ENABLE | CTRL_MAGNITUDE, 1'b0, 4'hf, "(commit)");
    source = front_stream;
    output_mean(1024, start_i, start_q);
    for (int block = 0; block < blocks; block++) begin
      wait_results(1);
      for (int f = 2; f < NF; f++) begin
        checks[CHECK_SPEC]++;
        if (bank_field(u_dut.active, f) !== bank_field(loaded, f)) begin
          report($sformatf("%s: tap %s moved from %0d to %0d on an improper input", name,
                           field_name(f), bank_field(loaded, f), bank_field(u_dut.active, f)));
        end
      end
    end
    output_mean(4096, mean_i, mean_q);
    read_counter(COUNT_BLOCKS, ended);
    read_counter(COUNT_IMPROPER, improper);
    read_counter(COUNT_TAP_UPDATES, tap_updates);
    read_counter(COUNT_OFFSET_UPDATES, offset_updates);
    $display("%s: %0d blocks, %0d improper, %0d tap updates, %0d offset updates", name, ended,
             improper, tap_updates, offset_updates);
    $display("%s: output mean %0.2f, %0.2f LSB from %0.2f, %0.2f", name, mean_i, mean_q, start_i,
             start_q);
    require(ended >= blocks && improper == ended,
            $sformatf("%0d of %0d blocks frozen as improper", improper, ended));
    require(tap_updates == 0, $sformatf("%0d tap updates on an improper input", tap_updates));
    require(offset_updates == ended, $sformatf("offsets moved in %0d of %0d improper blocks",
                                               offset_updates, ended));
    // Leakage toward the committed zero offsets leaves a residue near the
    // offset times 2^Q_MAX / 2^LEAK_SHIFT.
    require(real_abs(mean_i) <= 0.1 * real_abs(start_i) + 1.0 &&
            real_abs(mean_q) <= 0.1 * real_abs(start_q) + 1.0,
            $sformatf("output mean %0.2f, %0.2f LSB, the offsets %0.2f, %0.2f were not removed",
                      mean_i, mean_q, start_i, start_q));
  endtask

  task automatic test_improper_real();
    improper_run("improper_real", 1'b0);
  endtask

  task automatic test_improper_half();
    improper_run("improper_half", 1'b1);
  endtask

  // ==========================================================================
  // dc_tone: a tone at zero IF is an offset
  // ==========================================================================

  task automatic test_dc_tone();
    int     n;
    int     blocks;
    longint improper;
    real    start_i;
    real    start_q;
    real    mean_i;
    real    mean_q;
    n      = conv_block_log2();
    blocks = conv_blocks(16);
    watchdog_limit = longint'(blocks + 4) * ((1 << n) + GUARD_BEATS + LEAD) * 2 + 50_000;
    use_front_end(5, 0.0, 1'b0);
    front.dc_re = 0.03;
    front.dc_im = -0.02;
    front.set_noise(0.05, 0.35, 0.1);
    wait_live();
    write_gears(n, n);
    enable_adaptation();
    source = front_stream;
    output_mean(1024, start_i, start_q);
    wait_results(blocks);
    output_mean(4096, mean_i, mean_q);
    read_counter(COUNT_IMPROPER, improper);
    $display("dc_tone: output mean %0.2f, %0.2f LSB from %0.2f, %0.2f, %0.0f improper blocks",
             mean_i, mean_q, start_i, start_q, real'(improper));
    require(improper == 0, $sformatf("%0d blocks frozen as improper on a DC tone", improper));
    require(real_abs(mean_i) <= 0.1 * real_abs(start_i) + 1.0 &&
            real_abs(mean_q) <= 0.1 * real_abs(start_q) + 1.0,
            $sformatf("output mean %0.2f, %0.2f LSB, the DC tone was not removed", mean_i, mean_q));
  endtask

  // ==========================================================================
  // weak_offsets: -36 dBFS with the branch offsets at their bound
  // ==========================================================================

  // The weak signal is one-sided noise: a pure tone a few LSB high quantizes
  // into an improper signal of its own, which is not the case under test.
  task automatic test_weak_offsets();
    int     n;
    int     blocks;
    longint improper;
    real    bound;
    real    start_i;
    real    start_q;
    real    mean_i;
    real    mean_q;
    real    start_db;
    real    end_db;
    n      = conv_block_log2();
    blocks = conv_blocks(40);
    watchdog_limit = longint'(blocks + 4) * ((1 << n) + GUARD_BEATS + LEAD) * 2 + 50_000;
    use_front_end(5, $pow(10.0, -36.0 / 20.0), 1'b0);
    bound    = real'(1 << (W - 5));
    front.off_i = 0.95 * bound;
    front.off_q = -0.95 * bound;
    wait_live();
    write_gears(n, n);
    enable_adaptation();
    source   = front_stream;
    start_db = band_image_db('0, 0.05, 0.35);
    output_mean(1024, start_i, start_q);
    wait_results(blocks);
    end_db = band_image_db(u_dut.active, 0.05, 0.35);
    output_mean(4096, mean_i, mean_q);
    read_counter(COUNT_IMPROPER, improper);
    $display("weak_offsets: output mean %0.2f, %0.2f LSB from %0.2f, %0.2f", mean_i, mean_q,
             start_i, start_q);
    $display("weak_offsets: image of the bank %s from reset, %s after %0d blocks, %0d improper",
             db_text(start_db), db_text(end_db), blocks, improper);
    require(improper == 0, $sformatf("%0d blocks frozen as improper", improper));
    require(real_abs(mean_i) <= 0.1 * real_abs(start_i) + 1.0 &&
            real_abs(mean_q) <= 0.1 * real_abs(start_q) + 1.0,
            $sformatf("output mean %0.2f, %0.2f LSB, the offsets were not removed", mean_i,
                      mean_q));
    require(end_db <= start_db - 10.0, $sformatf("image of the bank fell from %s to %s only",
                                                 db_text(start_db), db_text(end_db)));
  endtask

  // ==========================================================================
  // clipping: bursts of overrange samples in the window
  // ==========================================================================

  task automatic test_clipping();
    int     n;
    int     blocks;
    int     clipped_blocks;
    int     burst;
    int     start_pos;
    longint counted;
    bit     stop;
    n      = conv_block_log2();
    blocks = conv_blocks(12);
    watchdog_limit = longint'(blocks + 4) * ((1 << n) + GUARD_BEATS + LEAD) * 2 + 50_000;
    use_front_end(0, 0.25, 1'b0);
    wait_live();
    write_gears(n, n);
    enable_adaptation();
    source = front_stream;
    stop   = 1'b0;
    fork
      begin
        int index;
        index = -1;
        while (!stop) begin
          @(negedge clk);
          if (blk_index == index || blk_index < 0 || start_next) continue;
          index = blk_index;
          // long bursts past the limit, short ones within it
          if ($urandom_range(1) == 0) burst = $urandom_range(60, 24);
          else burst = (16 / S > 1) ? $urandom_range(16 / S, 1) : 1;
          start_pos = LEAD + $urandom_range((1 << blk_n) - burst - 1);
          while (blk_pos < start_pos && blk_index == index) @(negedge clk);
          front.drive = 8.0;
          while (blk_pos < start_pos + burst && blk_index == index) @(negedge clk);
          front.drive = 1.0;
        end
      end
    join_none
    clipped_blocks = 0;
    for (int block = 0; block < blocks; block++) begin
      wait_results(1);
      if (last_snap_expected.clip > 16) begin
        clipped_blocks++;
        require(!decision_last.taps && !decision_last.offsets,
                $sformatf("a block with %0d clipped samples moved its fields",
                          last_snap_expected.clip));
      end else begin
        require(decision_last.offsets,
                $sformatf("a block with %0d clipped samples, %s", last_snap_expected.clip,
                          "within the limit, did not move its offsets"));
      end
    end
    stop = 1'b1;
    read_counter(COUNT_CLIPPING, counted);
    $display("clipping: %0d of %0d blocks past the limit, CLIPPING counter %0d", clipped_blocks,
             blocks, counted);
    require(counted == clipped_blocks, $sformatf("CLIPPING counter %0d, %0d blocks clipped",
                                                 counted, clipped_blocks));
    require(clipped_blocks > 0 && clipped_blocks < blocks,
            "the bursts did not give both clipped and clean blocks");
  endtask

  // ==========================================================================
  // idle_swap: idle beats inside windows and on both sides of each swap
  // ==========================================================================

  task automatic test_idle_swap();
    int     n;
    int     blocks;
    longint swaps;
    n      = conv_block_log2();
    blocks = conv_blocks(10);
    watchdog_limit = longint'(blocks + 4) * ((1 << n) + GUARD_BEATS + LEAD) * 4 + 50_000;
    use_front_end(25, 0.25, 1'b0);
    wait_live();
    write_gears(n, n);
    enable_adaptation();
    idle_around_start = 3;
    source            = front_stream;
    wait_results(blocks);
    read_counter(COUNT_SWAPS, swaps);
    $display("idle_swap: %0d swaps in %0d blocks, %0d beats checked against the filter", swaps,
             blocks, ref_filter_beats);
    require(swaps >= blocks / 2, $sformatf("only %0d swaps in %0d blocks", swaps, blocks));
  endtask

  // ==========================================================================
  // length_commit: a block-length change and commits landing mid-block
  // ==========================================================================

  task automatic wait_position(int position);
    int index;
    index = blk_index;
    while (blk_pos < position && blk_index == index) @(negedge clk);
  endtask

  task automatic expect_block_log2(int expected, string when);
    bit [31:0] status;
    read_status(status);
    require(int'(status[20:16]) == expected,
            $sformatf("STATUS BLOCK_LOG2 %0d %s, %0d expected", status[20:16], when, expected));
  endtask

  task automatic expect_block_enabled(bit expected, string when);
    bit [31:0] status;
    read_status(status);
    require(status[STATUS_BLOCK_ENABLED] == expected,
            $sformatf("STATUS BLOCK_ENABLED %0d %s", status[STATUS_BLOCK_ENABLED], when));
  endtask

  task automatic test_length_commit();
    apb_txn        txn;
    longint        at;
    chg_iqc_bank_t old_bank;
    chg_iqc_bank_t bank;
    chg_iqc_bank_t after;
    watchdog_limit = 200_000;
    use_front_end(0, 0.25, 1'b0);
    valid_hold = 1'b1;
    test_setup(8);
    expect_write(ADDR_CTRL, CTRL_MAGNITUDE, 1'b0);
    source = front_stream;

    // a length written inside the window applies from the next block
    wait_block_start();
    wait_position(LEAD + 40);
    expect_write(ADDR_GEAR_ACQ, gear_word0(9), 1'b0);
    expect_block_log2(8, "after a length write inside the block");
    wait_block_start();
    expect_block_log2(9, "in the block after the length write");

    // a length written in the cycle of a block's first beat
    wait_position(LEAD + 40);
    txn = new(1'b1, ADDR_GEAR_ACQ, gear_word0(8), 4'hf, 0);
    at  = next_start_cycle();
    apb_at(txn, at);
    require(blk_start_cycle == at, "the block start moved while the length was written");
    expect_block_log2(9, "in the block whose first beat met the length write");
    wait_block_start();
    expect_block_log2(8, "in the block after that");

    // a commit inside a disabled block lands at the next block start
    wait_free();
    bank = random_bank(C - 3, C - 5);
    load_shadow(bank);
    wait_position(LEAD + 100);
    old_bank = u_dut.active;
    expect_write(ADDR_CTRL, CTRL_COMMIT | CTRL_ENABLE | CTRL_MAGNITUDE, 1'b0, 4'hf, "(commit)");
    while (!start_next) begin
      @(negedge clk);
      checks[CHECK_SPEC]++;
      if (u_dut.active !== old_bank) begin
        report("the active bank changed before the committed bank's block start");
        break;
      end
    end
    wait_block_start();
    compare_bank("active bank in the landing block start", old_bank, u_dut.active);
    hold_bank(bank, "bank committed inside a block", after);
    expect_block_enabled(1'b1, "in the block after the landing block");
    require(after !== bank, "no update one block after the committed bank landed");

    // a commit in the cycle of a block's first beat
    expect_write(ADDR_CTRL, CTRL_MAGNITUDE, 1'b0);
    wait_free();
    old_bank = u_dut.active;
    bank     = random_bank(C - 3, C - 5);
    load_shadow(bank);
    wait_position(LEAD + 40);
    txn = new(1'b1, ADDR_CTRL, CTRL_COMMIT | CTRL_ENABLE | CTRL_MAGNITUDE, 4'hf, 0);
    at  = next_start_cycle();
    apb_at(txn, at);
    require(!txn.slverr, "the commit in a block's first cycle ended with an error");
    require(blk_start_cycle == at, "the block start moved while the commit was written");
    expect_block_enabled(1'b0, "in the block whose first beat met the commit");
    while (!start_next) begin
      @(negedge clk);
      checks[CHECK_SPEC]++;
      if (u_dut.active !== old_bank) begin
        report("the bank committed in a block's first cycle landed in that block");
        break;
      end
    end
    wait_block_start();
    compare_bank("active bank in the landing block start", old_bank, u_dut.active);
    hold_bank(bank, "bank committed in a block's first cycle", after);
    require(after !== bank, "no update one block after the committed bank landed");
    valid_hold = 1'b0;
  endtask

  // ==========================================================================
  // restart: inside the window, in the guard and in a block's first cycle
  // ==========================================================================

  task automatic test_restart();
    longint        aborted;
    longint        aborted_start;
    longint        ended;
    longint        ended_start;
    chg_iqc_snap_t kept;
    apb_txn        txn;
    longint        at;
    int            index;
    watchdog_limit = 200_000;
    use_front_end(0, 0.25, 1'b0);
    valid_hold = 1'b1;
    test_setup(8);
    enable_adaptation();
    source = front_stream;
    wait_results(1);

    // inside the window: aborted, snapshot kept, no sequence
    wait_block_start();
    wait_position(LEAD + 60);
    read_counter(COUNT_ABORTED, aborted_start);
    read_counter(COUNT_BLOCKS, ended_start);
    kept  = u_dut.snap;
    index = blk_index;
    expect_write(ADDR_CTRL, CTRL_RESTART | CTRL_ENABLE | CTRL_MAGNITUDE, 1'b0);
    read_counter(COUNT_ABORTED, aborted);
    require(aborted == aborted_start + 1, $sformatf("ABORTED %0d after a restart inside the window",
                                                    aborted));
    while (pending_ends.size() == 0 || cycle < pending_ends[0] + SNAP_DELAY - 2) begin
      @(negedge clk);
      checks[CHECK_SPEC]++;
      if (u_dut.snap !== kept) begin
        report("the snapshot changed after its window was aborted");
        break;
      end
    end
    require(blk_index == index + 1, "the restart did not start exactly one block");
    wait_results(1);
    read_counter(COUNT_BLOCKS, ended);
    require(ended == ended_start + 1, $sformatf("BLOCKS %0d, %0d before the aborted window", ended,
                                                ended_start));

    // inside the guard: the block's results still come
    wait_position(LEAD + (1 << blk_n) + 20);
    read_counter(COUNT_BLOCKS, ended_start);
    expect_write(ADDR_CTRL, CTRL_RESTART | CTRL_ENABLE | CTRL_MAGNITUDE, 1'b0);
    wait_results(1);
    read_counter(COUNT_ABORTED, aborted_start);
    read_counter(COUNT_BLOCKS, ended);
    require(aborted_start == aborted, "a restart inside the guard aborted a window");
    require(ended == ended_start + 1, "the results of a block cut in its guard did not come");

    // in the cycle of a block's first beat: that beat is the whole block
    wait_position(LEAD + 40);
    txn   = new(1'b1, ADDR_CTRL, CTRL_RESTART | CTRL_ENABLE | CTRL_MAGNITUDE, 4'hf, 0);
    at    = next_start_cycle();
    apb_at(txn, at);
    index = blk_index;
    require(blk_start_cycle == at, "the block start moved while the restart was written");
    wait_cycles(2);
    require(blk_index == index + 1 && blk_start_cycle == at + 1,
            "the valid beat after a restart in a block's first cycle did not start a block");
    wait_results(2);
    read_counter(COUNT_ABORTED, aborted_start);
    require(aborted_start == aborted, "a restart in a block's first cycle aborted a window");
    valid_hold = 1'b0;
  endtask

  // ==========================================================================
  // restart_results: a block start in the cycle the previous results appear
  // ==========================================================================

  // The previous block was enabled and moves its fields, so its swap request
  // becomes visible in the same cycle as the new block's first beat.
  task automatic test_restart_results();
    int     rounds;
    longint window_end;
    longint swaps_before;
    longint swaps_after;
    apb_txn txn;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 3;
    watchdog_limit = 100_000 * rounds;
    use_front_end(0, 0.25, 1'b0);
    valid_hold = 1'b1;
    test_setup(8);
    enable_adaptation();
    source = front_stream;
    for (int round = 0; round < rounds; round++) begin
      wait_results(1);
      while (pending_ends.size() == 0) @(negedge clk);
      window_end = pending_ends[0];
      read_counter(COUNT_SWAPS, swaps_before);
      txn = new(1'b1, ADDR_CTRL, CTRL_RESTART | CTRL_ENABLE | CTRL_MAGNITUDE, 4'hf, 0);
      apb_at(txn, window_end + DONE_DELAY - 1);
      wait_cycles(2);
      require(blk_start_cycle == window_end + DONE_DELAY,
              $sformatf("block start at cycle %0d, the results of the window ending at %0d at %0d",
                        blk_start_cycle, window_end, window_end + DONE_DELAY));
      wait_results(2);
      read_counter(COUNT_SWAPS, swaps_after);
      note($sformatf("round %0d: %0d swaps over the block start at the results", round,
                     swaps_after - swaps_before));
    end
    valid_hold = 1'b0;
  endtask

  // ==========================================================================
  // reset_conv: reset during convergence, then converge again
  // ==========================================================================

  task automatic test_reset_conv();
    int  n;
    int  blocks;
    real bank_db;
    real start_db;
    n      = conv_block_log2();
    blocks = conv_blocks(40);
    watchdog_limit = longint'(blocks + 16) * ((1 << n) + GUARD_BEATS + LEAD) * 2 + 60_000;
    use_front_end(5, 0.25, 1'b0);
    wait_live();
    write_gears(n, n);
    enable_adaptation();
    source = front_stream;
    wait_results(6 + $urandom_range(4));
    wait_position(LEAD + $urandom_range((1 << n) + GUARD_BEATS - 1));
    note("reset during convergence");
    reset_pulse($urandom_range(3, 1));
    wait_live();
    wait_cycles(2);
    check_reset_registers("(after a reset during convergence)");
    write_gears(n, n);
    enable_adaptation();
    start_db = band_image_db('0, 0.05, 0.35);
    wait_results(blocks);
    bank_db = band_image_db(u_dut.active, 0.05, 0.35);
    $display("reset_conv: image of the bank %s from reset, %s after %0d blocks from the reset",
             db_text(start_db), db_text(bank_db), blocks);
    require(bank_db <= start_db - 20.0,
            $sformatf("image of the bank fell from %s to %s only after the reset",
                      db_text(start_db), db_text(bank_db)));
    require_no_revert();
  endtask

  // ==========================================================================
  // revert: forced error growth with the guard armed
  // ==========================================================================

  // The metric of a tone sums T lags of equal size, so the bounds scale
  // with T: good below 0.031 T, bad above 0.094 T.
  function automatic bit [31:0] tone_good_bound();
    return 32'(T * 32'h0800);
  endfunction

  function automatic bit [31:0] tone_bad_bound();
    return 32'(T * 32'h1800);
  endfunction

  // tone at 0.11, tone bounds in both gears, six acquisition updates
  task automatic tone_guard_setup(int n);
    use_front_end(5, 0.0, 1'b0);
    front.add_tone(0.11, 0.5);
    wait_live();
    write_gears(n, n);
    for (int gear = 0; gear < 2; gear++) begin
      expect_write((gear == 0 ? ADDR_GEAR_ACQ : ADDR_GEAR_TRK) + 12'd20, tone_good_bound(), 1'b0);
      expect_write((gear == 0 ? ADDR_GEAR_ACQ : ADDR_GEAR_TRK) + 12'd24, tone_bad_bound(), 1'b0);
    end
    expect_write(ADDR_QUAL, (qual_reset_word() & 32'h0000_ffff) | (32'd6 << 16), 1'b0);
    expect_write(ADDR_IRQ_ENABLE, 32'(1) << CAUSE_REVERT, 1'b0);
    enable_adaptation();
    source = front_stream;
  endtask

  task automatic arm_in_tracking();
    bit        reached;
    bit [31:0] status;
    longint    reverts;
    run_to_tracking(60, reached);
    require(reached, "the gear never reached tracking");
    for (int block = 0; block < 40; block++) begin
      read_status(status);
      if (status[STATUS_ARMED] && status[STATUS_GEAR]) break;
      wait_results(1);
    end
    require(status[STATUS_ARMED] && status[STATUS_GEAR], "the guard never armed in tracking");
    read_counter(COUNT_REVERTS, reverts);
    require(reverts == 0, "a revert before the input changed");
  endtask

  task automatic test_revert();
    int        n;
    bit [31:0] status;
    bit [31:0] causes;
    longint    reverts;
    bit        reverted;
    n = conv_block_log2();
    watchdog_limit = 140 * longint'((1 << n) + GUARD_BEATS + LEAD) * 2 + 50_000;
    tone_guard_setup(n);
    arm_in_tracking();

    // a larger image: the active bank is now bad
    default_branches(front, 0.14, 7.0);
    note("front end changed to 14 % gain and 7 degrees");
    reverted = 1'b0;
    for (int block = 0; block < 24 && !reverted; block++) begin
      wait_results(1);
      if (decision_last.revert) begin
        reverted = 1'b1;
        compare_taps("shadow taps after a revert, against the last-good bank", u_dut.last_good,
                     u_dut.shadow);
        read_status(status);
        require(!status[STATUS_GEAR] && status[STATUS_ARMED] && status[11:8] == 0,
                $sformatf("STATUS 0x%08h after a revert, %s", status,
                          "acquisition, still armed and no bad run expected"));
        read_reg(ADDR_IRQ_STATUS, causes);
        require(causes[CAUSE_REVERT], "the REVERT cause is not set after a revert");
        require(irq === 1'b1, "irq low with the REVERT cause set and enabled");
      end
    end
    read_counter(COUNT_REVERTS, reverts);
    $display("revert: %0d reverts", reverts);
    require(reverted && reverts >= 1, "the guard never reverted");
  endtask

  // ==========================================================================
  // revert_repeat: a weak tone near the mirror keeps every block bad
  // ==========================================================================

  // The weak tone at -0.11 + delta looks like an image whose phase turns by
  // about a third of a cycle a block, which no bank can follow, so every
  // block stays bad and the taps would wander far from the last-good bank.
  task automatic test_revert_repeat();
    int            n;
    int            blocks;
    int            settle;
    int            period;
    int            revert_count;
    int            bad_run;
    int            bad_blocks;
    int            reverts;
    int            good_blocks;
    int            stretch;
    bit [31:0]     status;
    bit [31:0]     verdict;
    bit [31:0]     metric;
    bit [3:0]      reasons;
    bit            judged;
    bit            bad;
    bit            armed_lost;
    bit            returned;
    chg_iqc_bank_t held;
    real           held_db;
    real           bank_db;
    real           worst_db;
    real           end_db;
    longint        count_before;
    longint        count_after;
    n      = conv_block_log2();
    blocks = conv_blocks(40);
    settle = 8;
    watchdog_limit = longint'(blocks + settle + 100) * ((1 << n) + GUARD_BEATS + LEAD) * 2 +
                     50_000;
    tone_guard_setup(n);
    arm_in_tracking();
    wait_results(16);
    held         = u_dut.last_good;
    held_db      = bank_image_db(held, 0.11);
    revert_count = int'(qual_reset_word() >> 12) & 15;

    // weak tone near the mirror
    period = ((1 << n) + GUARD_BEATS + LEAD) * S;
    front.add_tone(-0.11 + 0.3 / real'(period), 0.05);
    note("weak tone added near -0.11");

    // every revert_count-th bad block reverts, the flag stays armed
    bad_run     = 0;
    bad_blocks  = 0;
    reverts     = 0;
    good_blocks = 0;
    stretch     = 0;
    armed_lost  = 1'b0;
    returned    = 1'b0;
    worst_db    = held_db;
    for (int block = 0; block < blocks + revert_count + 2 && !returned; block++) begin
      wait_results(1);
      stretch++;
      read_reg(ADDR_VERDICT, verdict);
      read_reg(ADDR_METRIC, metric);
      read_status(status);
      reasons  = verdict[3:0];
      judged   = reasons == 4'b0000 || reasons == 4'b1000;
      bad      = judged && metric > tone_bad_bound();
      bank_db  = bank_image_db(u_dut.active, 0.11);
      worst_db = (bank_db > worst_db) ? bank_db : worst_db;
      good_blocks += verdict[VERDICT_GOOD];
      bad_blocks  += bad;
      if (!status[STATUS_ARMED] && !armed_lost) begin
        armed_lost = 1'b1;
        report($sformatf("test %s: ARMED cleared after block %0d of the weak tone (VERDICT 0x%04h)",
                         test_name, block, verdict[15:0]));
      end
      require(verdict[VERDICT_REVERT] == (bad && bad_run + 1 >= revert_count),
              $sformatf("block %0d of the weak tone: REVERT %0d with %0d bad blocks before it, %s",
                        block, verdict[VERDICT_REVERT], bad_run, bad ? "bad" : "not bad"));
      if (verdict[VERDICT_REVERT]) bad_run = 0;
      else if (judged) bad_run = bad ? bad_run + 1 : 0;
      if (bad_run > 15) bad_run = 15;
      require(int'(status[11:8]) == bad_run,
              $sformatf("block %0d of the weak tone: BAD_RUN %0d, %0d expected", block,
                        status[11:8], bad_run));
      if (!verdict[VERDICT_REVERT]) continue;

      // each revert reloads the taps held before the weak tone
      reverts++;
      compare_taps("shadow taps after a revert, against the held last-good bank", held,
                   u_dut.shadow);
      compare_bank("last-good bank at a revert", held, u_dut.last_good);
      if (block >= blocks) begin
        front.clear_signal();
        front.add_tone(0.11, 0.5);
        note("weak tone removed at a revert's results");
        returned = 1'b1;
      end
      wait_block_start();
      wait_cycles(2);
      compare_taps("active taps after a revert, against the held last-good bank", held,
                   u_dut.active);
    end
    require(returned, $sformatf("no revert within %0d blocks after %0d blocks of the weak tone",
                                revert_count + 2, blocks));
    if (!returned) begin
      front.clear_signal();
      front.add_tone(0.11, 0.5);
      note("weak tone removed");
      wait_block_start();
      wait_cycles(2);
      compare_taps("active taps when the weak tone ended, against the held last-good bank", held,
                   u_dut.active);
    end

    // the wanted tone alone again
    read_counter(COUNT_REVERTS, count_before);
    wait_results(settle);
    end_db = bank_image_db(u_dut.active, 0.11);
    read_status(status);
    read_counter(COUNT_REVERTS, count_after);
    $display("revert_repeat: %0d blocks of the weak tone, %0d bad, %0d reverts, %0d good",
             stretch, bad_blocks, reverts, good_blocks);
    $display("revert_repeat: image at 0.11 of the last-good bank %s, worst bank %s, %s %s",
             db_text(held_db), db_text(worst_db), db_text(end_db),
             $sformatf("%0d blocks after the weak tone", settle));
    require(reverts >= bad_blocks / revert_count - 1 && reverts >= 2,
            $sformatf("%0d reverts over %0d bad blocks", reverts, bad_blocks));
    require(good_blocks == 0, $sformatf("%0d good blocks with the weak tone", good_blocks));
    require(status[STATUS_ARMED], "ARMED clear after the weak tone ended");
    require(count_after == count_before,
            $sformatf("%0d reverts after the weak tone ended", count_after - count_before));
    require(end_db <= held_db + 1.0,
            $sformatf("image at 0.11 %s after the weak tone, the last-good bank gave %s",
                      db_text(end_db), db_text(held_db)));
  endtask

  // ==========================================================================
  // revert_offsets: the offsets track while the guard keeps reverting
  // ==========================================================================

  // Real-valued noise after an armed guard makes every block improper only
  // and bad, so the guard reverts every REVERT_COUNT blocks. The front end's
  // offsets move at the switch, and only the taps may go back. The mean is
  // taken over whole blocks, as a block that starts with stale offsets
  // carries the whole step.
  task automatic test_revert_offsets();
    int            n;
    int            blocks;
    int            revert_count;
    int            bad_run;
    int            reverts;
    int            half_from;
    bit [31:0]     status;
    bit [31:0]     verdict;
    bit [31:0]     metric;
    bit            bad;
    bit            revert;
    bit            reached;
    chg_iqc_bank_t held;
    real           half_i [$];
    real           half_q [$];
    real           mean_i;
    real           mean_q;
    real           end_i;
    real           end_q;
    real           error_i;
    real           error_q;
    n            = conv_block_log2();
    blocks       = conv_blocks(96);
    revert_count = 4;
    void'($value$plusargs("revert_count=%d", revert_count));
    watchdog_limit = longint'(blocks + 110) * ((1 << n) + GUARD_BEATS + LEAD) * 2 + 50_000;

    // one-sided noise at -10 dBFS until the guard is armed in tracking
    use_front_end(5, 0.316, 1'b0);
    wait_live();
    write_gears(n, n);
    expect_write(ADDR_QUAL, (qual_reset_word() & ~32'h0000_f000) | (32'(revert_count) << 12), 1'b0);
    enable_adaptation();
    source = front_stream;
    run_to_tracking(60, reached);
    require(reached, "the gear never reached tracking");
    for (int block = 0; block < 40; block++) begin
      read_status(status);
      if (status[STATUS_ARMED] && status[STATUS_GEAR]) break;
      wait_results(1);
    end
    require(status[STATUS_ARMED] && status[STATUS_GEAR], "the guard never armed in tracking");
    held = model_bank(ADDR_BANK_GOOD);

    // Real-valued noise at -16 dBFS, offsets moved by 6 LSB. The real part
    // keeps half the power of the complex noise, hence 0.224 and not 0.158.
    front.set_noise(0.02, 0.40, 0.224);
    front.real_valued = 1'b1;
    front.off_i += 6.0;
    front.off_q -= 6.0;
    note("real-valued noise, front-end offsets moved by +6 and -6 LSB");
    capture_i.delete();
    capture_q.delete();
    capture_on = 1'b1;

    // every block improper only and bad, a revert every revert_count blocks
    bad_run   = int'(status[11:8]);
    reverts   = 0;
    half_from = 0;
    for (int block = 0; block < blocks; block++) begin
      wait_results(1);
      read_reg(ADDR_VERDICT, verdict);
      read_reg(ADDR_METRIC, metric);
      read_status(status);
      bad    = metric > gear_reset_word(verdict[VERDICT_GEAR], 6);
      revert = bad && bad_run + 1 >= revert_count;
      require(verdict[3:0] == 4'b1000 && bad,
              $sformatf("block %0d of the real-valued noise: reasons %b, METRIC 0x%0h, %s", block,
                        verdict[3:0], metric, "improper only and bad expected"));
      require(verdict[VERDICT_REVERT] == revert,
              $sformatf("block %0d of the real-valued noise: REVERT %0d after %0d bad blocks",
                        block, verdict[VERDICT_REVERT], bad_run));
      require(verdict[VERDICT_OFFSETS] && !verdict[VERDICT_TAPS],
              $sformatf("block %0d of the real-valued noise: VERDICT 0x%04h, %s", block,
                        verdict[15:0], "OFFSETS_MOVED alone expected"));
      require(status[STATUS_ARMED], $sformatf("ARMED clear after block %0d of the real-valued noise",
                                              block));
      bad_run = revert ? 0 : (bad_run < 15 ? bad_run + 1 : 15);
      require(int'(status[11:8]) == bad_run,
              $sformatf("block %0d of the real-valued noise: BAD_RUN %0d, %0d expected", block,
                        status[11:8], bad_run));

      // each revert reloads the taps held at the switch
      if (verdict[VERDICT_REVERT]) begin
        reverts++;
        compare_taps("shadow taps after a revert, against the last-good bank", held, u_dut.shadow);
        compare_bank("last-good bank at a revert", held, u_dut.last_good);
      end
      wait_block_start();
      wait_cycles(2);
      if (verdict[VERDICT_REVERT]) begin
        compare_taps("active taps after a revert, against the last-good bank", held, u_dut.active);
      end
      if (block + 1 == blocks / 2) half_from = capture_i.size();
    end
    capture_on = 1'b0;

    // output mean over the stretch and over its second half
    mean_i  = mean_of(capture_i);
    mean_q  = mean_of(capture_q);
    half_i  = capture_i[half_from:$];
    half_q  = capture_q[half_from:$];
    end_i   = mean_of(half_i);
    end_q   = mean_of(half_q);
    error_i = real'(bank_field(u_dut.active, 0)) / real'(1 << F_D) - front.off_i;
    error_q = real'(bank_field(u_dut.active, 1)) / real'(1 << F_D) - front.off_q;
    $display("revert_offsets: REVERT_COUNT %0d, %0d blocks of real-valued noise, %0d reverts",
             revert_count, blocks, reverts);
    $display("revert_offsets: output mean %0.2f, %0.2f LSB over the stretch, %0.2f, %0.2f LSB %s",
             mean_i, mean_q, end_i, end_q, "over its second half");
    $display("revert_offsets: offsets %0.2f, %0.2f LSB from the front end's at the end", error_i,
             error_q);
    require(reverts >= blocks / revert_count - 1 && reverts >= 2,
            $sformatf("%0d reverts in %0d bad blocks", reverts, blocks));
    require(real_abs(end_i) < 1.0 && real_abs(end_q) < 1.0,
            $sformatf("output mean %0.2f, %0.2f LSB over the second half, below 1 LSB expected",
                      end_i, end_q));
  endtask

  // ==========================================================================
  // sym_switch: asymmetric to symmetric noise in tracking keeps the correction
  // ==========================================================================

  // Tracking runs at its design length (n = 16) with a strong leak, so a
  // pull toward zero would visibly erase the learned correction. The
  // one-sided noise covers every frequency pair of the symmetric noise, or
  // the taps would be unset at its edges and the guard would revert.
  task automatic test_sym_switch();
    int            n;
    int            n_trk;
    int            blocks;
    bit            reached;
    chg_iqc_bank_t learned;
    real           image_before;
    real           image_after;
    real           norm_before;
    real           norm_after;
    longint        reverts;
    n      = conv_block_log2();
    n_trk  = 16;
    blocks = conv_blocks(6);
    void'($value$plusargs("block_log2_trk=%d", n_trk));
    watchdog_limit = longint'(60) * ((1 << n) + GUARD_BEATS + LEAD) * 2 +
                     longint'(blocks + 4) * ((1 << n_trk) + GUARD_BEATS + LEAD) * 2 + 50_000;
    use_front_end(5, 0.25, 1'b0);
    front.set_noise(0.01, 0.46, 0.25);
    wait_live();
    write_gears(n, n_trk, 8, 3);
    expect_write(ADDR_QUAL, (qual_reset_word() & 32'h0000_ffff) | (32'd32 << 16), 1'b0);
    enable_adaptation();
    source = front_stream;
    run_to_tracking(60, reached);
    require(reached, "the gear never reached tracking");
    wait_results(2);
    learned      = u_dut.active;
    image_before = band_image_db(learned, 0.05, 0.38);
    norm_before  = tap_norm(learned);

    front.set_noise(-0.4, 0.4, 0.25);
    note("noise over -0.4 to 0.4 of the rate");
    wait_results(blocks);
    image_after = band_image_db(u_dut.active, 0.05, 0.38);
    norm_after  = tap_norm(u_dut.active);
    read_counter(COUNT_REVERTS, reverts);
    $display("sym_switch: image over 0.05 to 0.38 %s learned, %s after %0d blocks %s",
             db_text(image_before), db_text(image_after), blocks, "of symmetric noise");
    $display("sym_switch: tap norm %0.5f learned, %0.5f after, %0d reverts", norm_before,
             norm_after, reverts);
    require(image_before <= -45.0, $sformatf("the learned image %s, at most -45 dB expected",
                                             db_text(image_before)));
    require(norm_after >= 0.7 * norm_before, "the learned correction decayed on symmetric noise");
    require(reverts == 0, $sformatf("%0d reverts on symmetric noise", reverts));
    require(image_after <= image_before + 6.0,
            $sformatf("image over the asymmetric band rose from %s to %s on symmetric noise",
                      db_text(image_before), db_text(image_after)));
  endtask
