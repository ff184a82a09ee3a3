// ============================================================================
// tb_guard_tests.svh : degenerate band and repeated revert tests
// ============================================================================

// Included in the testbench module after tb_bandwidth_tests.svh.

  localparam int TEST_NEAR_TONE    = 120;
  localparam int TEST_REVERT_AGAIN = 121;

  initial begin
    extra_tests["near_tone"]    = TEST_NEAR_TONE;
    extra_tests["revert_again"] = TEST_REVERT_AGAIN;
  end

  // ==========================================================================
  // Common steps
  // ==========================================================================

  localparam real FRONT_END_CORNER = 0.5;
  localparam int  STATUS_BAD_RUN   = 8;

  // converter mismatch, offsets in LSB
  real lane_gain      [MAX_LANES];
  real lane_offset    [MAX_LANES];
  real lane_skew      [MAX_LANES];
  real lane_bandwidth [MAX_LANES];

  // Offsets are drawn within 0.5% of the full range of 2^W codes.
  function automatic void draw_converter();
    for (int m = 0; m < L; m++) begin
      lane_gain[m]      = draw_within(0.01);
      lane_offset[m]    = draw_within(0.01 * FULL_SCALE);
      lane_skew[m]      = draw_within(0.003);
      lane_bandwidth[m] = draw_within(0.03);
    end
  endfunction

  function automatic void set_lanes_plain();
    for (int m = 0; m < L; m++) synth.set_lane(m, 1.0 + lane_gain[m], lane_offset[m], lane_skew[m]);
  endfunction

  // A first-order front end of corner 0.5*(1 + bandwidth) acts on a single
  // tone as a gain and a delay, so it is folded into the lane's gain and skew
  // at the tone's frequency. The nominal corner is the same on every lane
  // and is left out, and so is the delay of DC.
  function automatic void set_lanes_at(real frequency);
    real corner;
    real ratio;
    real delay;
    for (int m = 0; m < L; m++) begin
      corner = FRONT_END_CORNER * (1.0 + lane_bandwidth[m]);
      ratio  = $sqrt((1.0 + (frequency / FRONT_END_CORNER) ** 2) /
                     (1.0 + (frequency / corner) ** 2));
      delay  = 0.0;
      if (frequency > 0.0) begin
        delay = ($atan(frequency / FRONT_END_CORNER) - $atan(frequency / corner)) /
                (TWO_PI * frequency);
      end
      synth.set_lane(m, (1.0 + lane_gain[m]) * ratio, lane_offset[m], lane_skew[m] + delay);
    end
  endfunction

  function automatic void clear_tones();
    synth.freq.delete();
    synth.amp.delete();
    synth.phase.delete();
    synth.stale = 1'b1;
  endfunction

  // one tone at -1 dBFS through the converter mismatch
  function automatic void set_single_tone(real frequency);
    clear_tones();
    set_lanes_at(frequency);
    synth.add_tone(frequency, sine_amplitude(-1.0), TWO_PI * uniform());
  endfunction

  // --------------------------------------------------------------------------
  // Blocks with a lane fit of their output
  // --------------------------------------------------------------------------

  longint fit_stop;

  // Waits for block index, fits its words when asked and returns its
  // decision. A fit that starts late misses the first words of the block.
  task automatic decide_block(int index, bit measure, output bit [31:0] verdict);
    wait_block_index(index);
    if (measure) begin
      while (edge_count < blk_start + LATENCY) @(negedge clk);
      fit.clear();
      fit_on = 1'b1;
    end
    fit_stop = blk_next + LATENCY - 1;
    block_verdict(verdict);
  endtask

  // interleaving error of the fitted block against its signal power, in dB
  task automatic fit_result(output real error_db);
    real error;
    while (edge_count < fit_stop) @(negedge clk);
    fit_on   = 1'b0;
    error    = fit.error_power();
    error_db = 10.0 * $log10(error / fit.power_x);
  endtask

  // ==========================================================================
  // near_tone
  // ==========================================================================

  localparam int INSIDE_BLOCKS = 4;

  // One tone at -1 dBFS near k*fs/(2*LANES) (k from +multiple, 1 by default)
  // with gain, offset, skew and bandwidth mismatch, blocks of 2^10 words in
  // both gears, ACQ_UPDATES 16, the other settings at reset, sign mode. The
  // side of the multiple is drawn. A tone +inside away from the multiple
  // (exactly on it by default), within the frozen band of the design
  // specification, section 5.4, must freeze every enabled block as
  // degenerate and leave the reset bank. A tone +distance away (by default
  // 0.01408/LANES, where 1 - cos(2*pi*LANES*d) is 2^-8) must then qualify in
  // at least three blocks of four and bring the interleaving error down by
  // 12 dB within +blocks blocks, which leaves a quarter of the uncorrected
  // error amplitude. A low tone shows the lane delays weakly, so S closes
  // them mostly in tracking, long after the gain and offset errors are gone.
  task automatic test_near_tone();
    int        blocks;
    int        multiple;
    int        first;
    int        qualified;
    int        degenerate;
    real       distance;
    real       in_band;
    real       side;
    real       near_freq;
    real       inside_freq;
    real       before_db;
    real       after_db;
    bit [31:0] verdict;
    bit [31:0] value;
    bit [31:0] counted;
    chg_bank_t zero;
    blocks   = 48;
    multiple = 1;
    distance = 0.01408 / L;
    in_band  = 0.0;
    void'($value$plusargs("blocks=%d", blocks));
    void'($value$plusargs("multiple=%d", multiple));
    void'($value$plusargs("distance=%f", distance));
    void'($value$plusargs("inside=%f", in_band));
    side        = ($urandom_range(1) == 0) ? 1.0 : -1.0;
    near_freq   = multiple / (2.0 * L) + side * distance;
    inside_freq = multiple / (2.0 * L) + side * in_band;
    zero        = '0;

    synth_setup(10);
    fit = new(L);
    draw_converter();
    set_single_tone(near_freq);
    read_value(ADDR_GUARD, value);
    expect_write(ADDR_GUARD, {16'd16, value[15:0]}, 1'b0);
    wait_block_log2(10);
    expect_write(ADDR_CTRL, CTRL_CLEAR, 1'b0);
    $display("near_tone: tone outside the band at %.6f, inside at %.6f of the full rate",
             near_freq, inside_freq);

    // uncorrected error
    decide_block(blk_index + 1, 1'b1, verdict);
    fit_result(before_db);
    $display("near_tone: uncorrected:%s", fit.image());
    expect_write(ADDR_CTRL, CTRL_ENABLE, 1'b0);
    first = blk_index + 1;
    wait_next_block_edge();
    set_single_tone(inside_freq);
    read_value(ADDR_COUNTERS + 12'(4 * COUNT_FRZ_DEGENERATE), counted);

    // inside the band
    for (int b = 0; b < INSIDE_BLOCKS; b++) begin
      decide_block(first + b, 1'b0, verdict);
      if (b == INSIDE_BLOCKS - 1) begin
        wait_next_block_edge();
        set_single_tone(near_freq);
      end
      $display("near_tone: inside, block %0d: %s", first + b, reasons_image(verdict));
      expect_true(blk_enabled, "block began enabled");
      compare(CHECK_SPEC, "QUALIFIED for a tone inside the band", 64'(0),
              64'(verdict[VERDICT_QUALIFIED]));
      compare(CHECK_SPEC, "degenerate reason for a tone inside the band", 64'(1),
              64'(verdict[REASON_DEGENERATE]));
    end
    first += INSIDE_BLOCKS;
    expect_read(ADDR_COUNTERS + 12'(4 * COUNT_UPDATES), 32'h0);
    expect_bank(ADDR_BANK_ACTIVE, zero, "active bank after the tone inside the band");

    // outside the band
    for (int b = 0; b < blocks; b++) begin
      decide_block(first + b, 1'b1, verdict);
      expect_true(blk_enabled, "block began enabled");
      if (verdict[VERDICT_QUALIFIED]) qualified++;
      if (verdict[REASON_DEGENERATE]) degenerate++;
      fit_result(after_db);
      if (trace) $display("near_tone: block %0d, error %.1f dBc: %s", first + b, after_db,
                          reasons_image(verdict));
    end
    $display("near_tone: last block:%s", fit.image());
    read_value(ADDR_COUNTERS + 12'(4 * COUNT_FRZ_DEGENERATE), value);
    value -= counted;
    $display("near_tone: %0d of %0d blocks qualified, %0d degenerate, FRZ_DEGENERATE up %0d",
             qualified, blocks, degenerate, value);
    $display("near_tone: interleaving error %.1f dBc before, %.1f dBc after", before_db,
             after_db);
    compare(CHECK_SPEC, "FRZ_DEGENERATE increase", 64'(INSIDE_BLOCKS + degenerate), 64'(value));
    expect_true(4 * qualified >= 3 * blocks, "three blocks in four qualified outside the band");
    expect_true(after_db <= before_db - 12.0, "interleaving error down 12 dB");
    expect_write(ADDR_CTRL, 32'h0, 1'b0);
  endtask

  // ==========================================================================
  // revert_again
  // ==========================================================================

  localparam int REVERT_AGAIN_COUNT = 4;

  // expected guard state, from the rules of the design specification,
  // section 7, and the bounds as written
  bit [31:0] guard_good_bound;
  bit [31:0] guard_revert_bound;
  bit        guard_armed;
  int        guard_run;

  function automatic void check_guard(int index, bit [31:0] verdict, bit [31:0] metric,
                                      bit [31:0] status);
    bit good;
    bit revert;
    good   = 1'b0;
    revert = 1'b0;
    if (verdict[VERDICT_QUALIFIED]) begin
      good = metric <= guard_good_bound;
      if (good) begin
        guard_armed = 1'b1;
        guard_run   = 0;
      end else if (metric > guard_revert_bound) begin
        if (guard_run < 15) guard_run++;
      end else begin
        guard_run = 0;
      end
      revert = guard_armed && guard_run >= REVERT_AGAIN_COUNT;
      if (revert) guard_run = 0;
    end
    compare(CHECK_SPEC, $sformatf("VERDICT GOOD of block %0d", index), 64'(good),
            64'(verdict[VERDICT_GOOD]));
    compare(CHECK_SPEC, $sformatf("VERDICT REVERT of block %0d", index), 64'(revert),
            64'(verdict[VERDICT_REVERT]));
    compare(CHECK_SPEC, "STATUS BAD_RUN", 64'(guard_run), 64'(status[STATUS_BAD_RUN +: 4]));
    compare(CHECK_SPEC, "STATUS ARMED", 64'(guard_armed), 64'(status[STATUS_ARMED]));
  endfunction

  // the noise of the first phase, kept for its return
  real band_freq  [$];
  real band_amp   [$];
  real band_phase [$];

  function automatic void set_band_noise();
    clear_tones();
    synth.freq  = band_freq;
    synth.amp   = band_amp;
    synth.phase = band_phase;
  endfunction

  // 0.20 + 0.30 is a multiple of fs/LANES on every build
  function automatic void set_image_tones();
    clear_tones();
    synth.add_tone(0.20, 0.3 * $sqrt(2.0) * FULL_SCALE, TWO_PI * uniform());
    synth.add_tone(0.30, 0.3 * $sqrt(2.0) * FULL_SCALE, TWO_PI * uniform());
  endfunction

  // Noise over 0.02 to 0.08 of the full rate at -16 dBFS rms for at least
  // +noise_blocks blocks, until the engine has tracked for eight blocks and a
  // good block has armed the guard, then two tones at 0.20 and 0.30 of the
  // full rate, 0.3 of full scale rms each, which lie on each other's
  // interleaving images, then the same noise again. Blocks of 2^10 words in
  // both gears, ACQ_UPDATES 24, sign mode, gain, offset and skew mismatch. The guard bounds are written: REVERT_COUNT 4, GOOD_BOUND
  // LANES << (C - 1) and REVERT_BOUND LANES << (C + 2) in both gears. Every
  // decision is held to the guard rules. The tones end at the first revert
  // after +tone_blocks blocks. Each revert must put the last-good bank in
  // force, ARMED must stay set, and every REVERT_COUNT bad blocks must
  // revert. The noise then runs +return_blocks blocks, through acquisition
  // into tracking again. Its interleaving error over the last eight blocks,
  // a power mean, must lie within 3 dB of that over the last eight blocks
  // before the tones, the bank's tracking level when the last-good bank was
  // taken, and 20 dB below the uncorrected error. A single block's error
  // swings by several dB in tracking at this block length, and a bank that
  // ran away on the tones lies tens of dB above.
  task automatic test_revert_again();
    int        noise_blocks;
    int        tone_blocks;
    int        return_blocks;
    int        index;
    int        phase;
    int        run;
    int        tone_bad;
    int        tone_reverts;
    int        armed_reverts;
    int        tracked;
    bit        tracking;
    bit        switch_now;
    real       error_db;
    real       uncorrected_db;
    real       good_db;
    real       return_db;
    real       recent [$];
    real       level;
    bit [31:0] verdict;
    bit [31:0] metric;
    bit [31:0] status;
    chg_bank_t good_bank;
    chg_bank_t bank;
    chg_bank_t last_good;
    noise_blocks  = 32;
    tone_blocks   = 40;
    return_blocks = 48;
    void'($value$plusargs("noise_blocks=%d", noise_blocks));
    void'($value$plusargs("tone_blocks=%d", tone_blocks));
    void'($value$plusargs("return_blocks=%d", return_blocks));
    guard_good_bound   = 32'(L) << (C - 1);
    guard_revert_bound = 32'(L) << (C + 2);

    synth_setup(10);
    fit = new(L);
    draw_converter();
    set_lanes_plain();
    synth.add_band(8, 0.02, 0.08, noise_rms(-16.0), 0.01, 1 << 10);
    band_freq  = synth.freq;
    band_amp   = synth.amp;
    band_phase = synth.phase;
    expect_write(ADDR_GUARD, 32'(REVERT_AGAIN_COUNT) | (32'd24 << 16), 1'b0);
    for (int g = 0; g < 2; g++) begin
      expect_write((g == 0 ? ADDR_GEAR_ACQ : ADDR_GEAR_TRK) + 12'h14, guard_good_bound, 1'b0);
      expect_write((g == 0 ? ADDR_GEAR_ACQ : ADDR_GEAR_TRK) + 12'h18, guard_revert_bound, 1'b0);
    end
    wait_block_log2(10);
    expect_write(ADDR_CTRL, CTRL_CLEAR, 1'b0);

    // uncorrected error
    decide_block(blk_index + 1, 1'b1, verdict);
    fit_result(uncorrected_db);
    expect_write(ADDR_CTRL, CTRL_ENABLE, 1'b0);
    index       = blk_index + 1;
    guard_armed = 1'b0;
    guard_run   = 0;
    phase       = 0;
    run         = 0;

    while (phase < 3) begin
      decide_block(index, 1'b1, verdict);
      case (phase)
        0:       switch_now = (run + 1 >= noise_blocks && tracking && tracked >= 7 &&
                               verdict[VERDICT_GOOD]) || run + 1 >= noise_blocks + 200;
        1:       switch_now = (run + 1 >= tone_blocks && verdict[VERDICT_REVERT]) ||
                              run + 1 >= tone_blocks + 4 * REVERT_AGAIN_COUNT;
        default: switch_now = run + 1 >= return_blocks;
      endcase
      if (switch_now && phase < 2) begin
        wait_next_block_edge();
        if (phase == 0) set_image_tones();
        else set_band_noise();
      end
      fit_result(error_db);
      read_value(ADDR_METRIC, metric);
      read_value(ADDR_STATUS, status);
      check_guard(index, verdict, metric, status);
      recent.push_back(10.0 ** (error_db / 10.0));
      if (recent.size() > 8) void'(recent.pop_front());
      level = 0.0;
      foreach (recent[i]) level += recent[i] / recent.size();
      level    = 10.0 * $log10(level);
      tracked  = tracking ? tracked + 1 : 0;
      tracking = status[STATUS_GEAR];
      run++;
      if (trace || phase == 1) begin
        $display("revert_again: phase %0d, block %0d, metric %0d, BAD_RUN %0d, ARMED %0d, error %.1f dBc: %s",
                 phase, index, metric, status[STATUS_BAD_RUN +: 4], status[STATUS_ARMED],
                 error_db, reasons_image(verdict));
      end

      if (phase == 2 && run == 1) begin
        $display("revert_again: %.1f dBc in the first block after the tones", error_db);
      end
      if (phase == 1) begin
        if (verdict[VERDICT_QUALIFIED] && metric > guard_revert_bound) tone_bad++;
        if (verdict[VERDICT_REVERT]) tone_reverts++;
        if (verdict[VERDICT_REVERT] && status[STATUS_ARMED]) armed_reverts++;
      end

      // a revert's swap has landed at the start of the block now running
      if (verdict[VERDICT_REVERT]) begin
        read_bank(ADDR_BANK_ACTIVE, bank);
        read_bank(ADDR_BANK_GOOD, last_good);
        require(bank == last_good,
                $sformatf("the revert of block %0d did not put the last-good bank in force", index));
        if (phase == 1) require(last_good == good_bank,
                                $sformatf("last-good bank changed during the tones, block %0d", index));
      end

      if (switch_now) begin
        case (phase)
          0: begin
            good_db = level;
            read_bank(ADDR_BANK_GOOD, good_bank);
            $display("revert_again: %0d noise blocks, %0d in tracking, armed %0d, error %.1f dBc over the last eight against %.1f dBc uncorrected",
                     run, tracked, status[STATUS_ARMED], good_db, uncorrected_db);
            require(tracked >= 8 && status[STATUS_ARMED] && verdict[VERDICT_GOOD],
                    "the noise never reached eight tracking blocks and a good block");
          end
          1: begin
            $display("revert_again: %0d tone blocks, %0d above REVERT_BOUND, %0d reverts, %0d of them armed after",
                     run, tone_bad, tone_reverts, armed_reverts);
            require(verdict[VERDICT_REVERT], "the tones did not end on a revert");
            require(tone_bad == run, "a tone block was not above REVERT_BOUND");
            compare(CHECK_SPEC, "reverts during the tones", 64'(run / REVERT_AGAIN_COUNT),
                    64'(tone_reverts));
            compare(CHECK_SPEC, "reverts with ARMED kept", 64'(tone_reverts), 64'(armed_reverts));
          end
          default: begin
            return_db = level;
            $display("revert_again: %0d blocks after the noise returned, %0d in tracking, error %.1f dBc over the last eight against %.1f dBc before the tones",
                     run, tracked, return_db, good_db);
            require(tracked >= 8, "fewer than eight tracking blocks after the noise returned");
            expect_true(return_db <= good_db + 3.0,
                        "error within 3 dB of its level before the tones after the noise returned");
            expect_true(return_db <= uncorrected_db - 20.0,
                        "error 20 dB below the uncorrected error after the noise returned");
          end
        endcase
        phase++;
        run = 0;
      end
      index++;
    end
    expect_write(ADDR_CTRL, 32'h0, 1'b0);
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  initial begin : near_tone_process    wait (test_index == TEST_NEAR_TONE);    enter_test(); test_near_tone();    test_done = 1'b1; end
  initial begin : revert_again_process wait (test_index == TEST_REVERT_AGAIN); enter_test(); test_revert_again(); test_done = 1'b1; end
