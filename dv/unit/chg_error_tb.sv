// ============================================================================
// chg_error_tb.sv : error former against the reference model
// ============================================================================

module chg_error_tb #(
  parameter chg_pkg::chg_cfg_t CFG = chg_pkg::CFG_SELECTED
);

  import chg_pkg::*;

`include "chg_types.svh"

  import "DPI-C" function int chg_ref_error_mode(
    input  int     lanes,
    input  int     width,
    input  int     coef_w,
    input  int     block_log2,
    input  int     far_lag,
    input  int     enabled,
    input  int     aborted,
    input  int     clip_count,
    input  longint mean[16],
    input  longint power[16],
    input  longint pair[16],
    input  longint lag[16],
    input  longint alt[16],
    input  longint far_sums[16],
    input  longint near_sum,
    input  longint wide_sum,
    input  int     k_active[16],
    input  int     low_power,
    input  int     degen_shift,
    input  int     coh_shift,
    input  int     mean_shift,
    input  int     clip_limit,
    input  int     b_det_shift,
    input  int     b_sens_shift,
    input  int     s_sens_shift,
    input  int     magnitude,
    output int     e_k[16],
    output int     e_g[16],
    output int     e_s[16],
    output int     e_b[16],
    output int     shift[4],
    output longint metric
  );

  // ==========================================================================
  // Build figures and run length
  // ==========================================================================

  localparam int L         = CFG.lanes;
  localparam int W         = CFG.width;
  localparam int C         = CFG.coef_w;
  localparam int SEQ_LEN   = seq_len(CFG);
  localparam int MAX_LANES = 16;
  localparam int MAX_WORDS = 256;
  localparam int SNAPSHOTS = 500;
  localparam int RESET_AT  = 23;
  localparam int SPREAD_AT = 24;
  localparam int SHOW_MAX  = 20;

  localparam longint SAMPLE_MAX = (longint'(1) << (W - 1)) - 1;
  localparam longint SAMPLE_MIN = -(longint'(1) << (W - 1));

  typedef enum int {
    KIND_NOISE,
    KIND_TONE,
    KIND_ZERO,
    KIND_DC,
    KIND_ALTERNATE,
    KIND_FULL_SCALE,
    KIND_TINY,
    KIND_HUGE,
    KIND_SPARSE,
    KIND_WHITE,
    KIND_LOW_BAND,
    KIND_COUNT
  } kind_t;

  // ==========================================================================
  // Unit under test
  // ==========================================================================

  logic         clk = 1'b0;
  logic         rst_n;
  chg_snap_t    snap;
  logic         snap_valid;
  chg_bank_t    active;
  qual_cfg_t    qual;
  logic         magnitude;
  chg_verdict_t verdict;
  chg_err_t     err;
  logic         busy;
  logic         decide;

  always #5 clk = ~clk;

  chg_error #(
    .CFG       (CFG),
    .snap_t    (chg_snap_t),
    .bank_t    (chg_bank_t),
    .verdict_t (chg_verdict_t),
    .err_t     (chg_err_t)
  ) dut (
    .clk        (clk),
    .rst_n      (rst_n),
    .snap       (snap),
    .snap_valid (snap_valid),
    .active     (active),
    .qual       (qual),
    .magnitude  (magnitude),
    .verdict    (verdict),
    .err        (err),
    .busy       (busy),
    .decide     (decide)
  );

  // ==========================================================================
  // Stimulus and expectations
  // ==========================================================================

  int     samples[MAX_WORDS + 1][MAX_LANES];
  longint mean_sum[MAX_LANES];
  longint power_sum[MAX_LANES];
  longint pair_sum[MAX_LANES];
  longint lag_sum[MAX_LANES];
  longint alt_sum[MAX_LANES];
  longint far_sum[MAX_LANES];
  longint near_total;
  longint wide_total;
  int     k_active[MAX_LANES];

  int     expect_verdict;
  int     expect_e_k[MAX_LANES];
  int     expect_e_g[MAX_LANES];
  int     expect_e_s[MAX_LANES];
  int     expect_e_b[MAX_LANES];
  int     expect_shift[NUM_FIELDS];
  longint expect_metric;

  // sequence tracking, snap_cycle is -1 when no sequence is expected
  longint cycle;
  longint snap_cycle;
  int     verdicts_seen;
  int     beats_seen;

  // results
  int     compared;
  int     mismatches;
  int     sequences;
  int     qualified_seen;
  int     flag_seen[3][2];
  int     directed_seen[3][2];
  int     lag_seen[2];
  int     saturated_seen;
  int     skew_seen;
  int     skew_saturated_seen;
  int     s_shift_min;
  int     s_shift_max;
  int     mode_seen[2];
  int     s_row_moved;
  int     reason_seen[NUM_REASONS];
  int     power_log2_min;
  int     power_log2_max;
  longint verdict_offset;
  longint beat_first;
  longint beat_last;
  string  seed_name;

  // ==========================================================================
  // Checking
  // ==========================================================================

  function automatic void compare(string what, longint seen, longint expected);
    compared++;
    if (seen != expected) begin
      mismatches++;
      if (mismatches <= SHOW_MAX)
        $display("ERROR cycle %0d snapshot %0d: %s is %0d, expected %0d",
                 cycle, sequences, what, seen, expected);
    end
  endfunction

  function automatic bit in_window();
    return snap_cycle >= 0 && cycle > snap_cycle && cycle <= snap_cycle + SEQ_LEN;
  endfunction

  function automatic void check_cycle();
    compare("busy", longint'(busy), longint'(in_window()));
    compare("decide", longint'(decide), longint'(snap_cycle >= 0 && cycle == snap_cycle + SEQ_LEN));

    if (verdict.valid) begin
      compare("verdict inside the sequence", longint'(in_window()), 1);
      compare("verdict before the errors", beats_seen, 0);
      compare("verdict count", verdicts_seen, 0);
      compare("qualified", verdict.qualified, expect_verdict[6]);
      compare("reasons", verdict.reasons, expect_verdict[5:0]);
      compare("b_freeze", verdict.b_freeze, expect_verdict[7]);
      compare("s_freeze", verdict.s_freeze, expect_verdict[8]);
      compare("b_alt_hold", verdict.b_alt_hold, expect_verdict[12]);
      compare("shift_g", verdict.shift_g, expect_shift[FIELD_G]);
      compare("shift_s", verdict.shift_s, expect_shift[FIELD_S]);
      compare("shift_b", verdict.shift_b, expect_shift[FIELD_B]);
      verdict_offset = cycle - snap_cycle;
      verdicts_seen++;
    end

    if (err.valid) begin
      compare("error beat inside the sequence", longint'(in_window()), 1);
      compare("error beat after the verdict", verdicts_seen, 1);
      if (beats_seen < L) begin
        compare("lane", err.lane, beats_seen);
        compare("last", err.last, beats_seen == L - 1);
        compare($sformatf("e_k[%0d]", beats_seen), err.e_k, expect_e_k[beats_seen]);
        compare($sformatf("e_g[%0d]", beats_seen), err.e_g, expect_e_g[beats_seen]);
        compare($sformatf("e_s[%0d]", beats_seen), err.e_s, expect_e_s[beats_seen]);
        compare($sformatf("e_b[%0d]", beats_seen), err.e_b, expect_e_b[beats_seen]);
      end else begin
        compare("error beats", beats_seen + 1, L);
      end
      if (beats_seen == 0)
        beat_first = cycle - snap_cycle;
      beat_last = cycle - snap_cycle;
      beats_seen++;
    end

    if (snap_cycle >= 0 && cycle == snap_cycle + SEQ_LEN) begin
      compare("verdicts in the sequence", verdicts_seen, 1);
      compare("error beats in the sequence", beats_seen, L);
    end
  endfunction

  // outputs are sampled at the falling edge, inputs change after the rising one
  task automatic tick();
    @(negedge clk);
    check_cycle();
    @(posedge clk);
    #1;
    cycle++;
  endtask

  // ==========================================================================
  // Sample sequences
  // ==========================================================================

  function automatic real uniform();
    return real'($urandom) / 4294967296.0;
  endfunction

  function automatic real gauss();
    return uniform() + uniform() + uniform() + uniform() - 2.0;
  endfunction

  function automatic int clip(real value);
    longint whole = longint'(value);
    if (whole > SAMPLE_MAX) return int'(SAMPLE_MAX);
    if (whole < SAMPLE_MIN) return int'(SAMPLE_MIN);
    return int'(whole);
  endfunction

  // Fills words 0..words of samples, word `words` being the word after the
  // window. A directed sequence has a fixed level, no lane mismatch and, for
  // a tone, the given frequency in cycles per sample. A nonzero split makes
  // it two tones of half the level, split apart either side of it.
  function automatic void make_samples(kind_t kind, int pattern, int words, bit directed,
                                       real tone_frequency, real split);
    bit  noisy     = kind inside {KIND_NOISE, KIND_WHITE, KIND_LOW_BAND};
    real amplitude = directed ? 2.0 ** (noisy ? W - 5 : W - 2)
                   : noisy    ? 2.0 ** (real'($urandom_range(3, W - 2)) + uniform())
                              : 2.0 ** (real'($urandom_range(W - 1)) + uniform());
    real pole      = kind == KIND_WHITE ? 0.0 : kind == KIND_LOW_BAND ? 0.9 : 1.9 * uniform() - 0.95;
    real frequency = directed ? tone_frequency : uniform() * 0.5;
    real phase     = directed ? 0.0 : 6.283185307 * uniform();
    real noise     = (directed || uniform() < 0.5) ? 0.0 : amplitude * uniform() * 0.2;
    real gain[MAX_LANES];
    real offset[MAX_LANES];
    real state     = 0.0;
    int  level     = $urandom_range(2) == 0 ? int'(SAMPLE_MIN) : int'(SAMPLE_MAX);

    for (int m = 0; m < L; m++) begin
      gain[m]   = directed ? 1.0 : 1.0 + 0.1 * (uniform() - 0.5);
      offset[m] = (directed || uniform() < 0.5) ? 0.0 : 8.0 * (uniform() - 0.5);
    end
    if (!directed && $urandom_range(3) == 0)
      frequency = real'($urandom_range(L)) / real'(2 * L);

    for (int k = 0; k <= words; k++) begin
      for (int m = 0; m < L; m++) begin
        real instant = real'(k * L + m);
        case (kind)
          KIND_NOISE, KIND_WHITE, KIND_LOW_BAND: begin
            state = pole * state + amplitude * gauss();
            samples[k][m] = clip(state * gain[m] + offset[m]);
          end
          KIND_TONE:
            if (split != 0.0)
              samples[k][m] = clip(0.5 * amplitude * ($cos(6.283185307 * (frequency - split) * instant)
                                                      + $cos(6.283185307 * (frequency + split) * instant
                                                             + phase)));
            else
              samples[k][m] = clip(amplitude * gain[m] * $cos(6.283185307 * frequency * instant + phase)
                                   + noise * gauss() + offset[m]);
          KIND_ZERO, KIND_SPARSE:
            samples[k][m] = 0;
          KIND_DC:
            samples[k][m] = pattern == 0 ? clip(amplitude) : clip(amplitude * gain[m] + offset[m]);
          KIND_ALTERNATE: begin
            bit negative = pattern[0] ? (m % 2 == 1) : ((k + m) % 2 == 1);
            samples[k][m] = clip(negative ? -amplitude : amplitude);
          end
          KIND_FULL_SCALE:
            case (pattern)
              0:       samples[k][m] = int'(SAMPLE_MIN);
              1:       samples[k][m] = level;
              2:       samples[k][m] = (k + m) % 2 == 0 ? int'(SAMPLE_MIN) : int'(SAMPLE_MAX);
              default: samples[k][m] = $urandom_range(1) == 0 ? int'(SAMPLE_MIN) : int'(SAMPLE_MAX);
            endcase
          KIND_TINY:
            samples[k][m] = $urandom_range(15) == 0 ? int'($urandom_range(2)) - 1 : 0;
          default:
            samples[k][m] = $urandom_range(1) == 0 ? int'(SAMPLE_MIN) + int'($urandom_range(3))
                                                   : int'(SAMPLE_MAX) - int'($urandom_range(3));
        endcase
      end
    end

    // L to 2L - 1 unit samples give P = 1
    if (kind == KIND_SPARSE)
      for (int hit = 0; hit < L + pattern % L; hit++)
        samples[4 * hit][$urandom_range(L - 1)] = $urandom_range(1) == 0 ? 1 : -1;
  endfunction

  // Sample at lane position p of word k; positions at or past L are lanes
  // of word k + 1.
  function automatic longint at(int k, int p);
    return p < L ? longint'(samples[k][p]) : longint'(samples[k + 1][p - L]);
  endfunction

  // Sums of a window of 2^n words made of 2^period_log2 words repeated, so a
  // short sequence stands for a long window with consistent sums. d is the
  // far lag.
  function automatic void make_sums(int n, int period_log2, int d);
    int words = 1 << period_log2;
    int scale = n - period_log2;

    for (int m = 0; m < MAX_LANES; m++) begin
      mean_sum[m]  = 0;
      power_sum[m] = 0;
      pair_sum[m]  = 0;
      lag_sum[m]   = 0;
      alt_sum[m]   = 0;
      far_sum[m]   = 0;
    end
    near_total = 0;
    wide_total = 0;

    for (int k = 0; k < words; k++) begin
      for (int m = 0; m < L; m++) begin
        longint y = samples[k][m];
        mean_sum[m]  += y;
        power_sum[m] += y * y;
        pair_sum[m]  += y * at(k, m + 1);
        lag_sum[m]   += y * at(k, m + L);
        alt_sum[m]   += k % 2 == 0 ? y : -y;
        far_sum[m]   += y * at(k, m + d);
        near_total   += y * at(k, m + d - 1);
        if (L > 2)
          wide_total += y * at(k, m + d + 1);
      end
      // lane 1's lag-3 partner is out of reach, so lane 0 counts twice
      if (L == 2)
        wide_total += 2 * longint'(samples[k][0]) * at(k, 3);
    end

    for (int m = 0; m < L; m++) begin
      mean_sum[m]  = mean_sum[m] <<< scale;
      power_sum[m] = power_sum[m] <<< scale;
      pair_sum[m]  = pair_sum[m] <<< scale;
      lag_sum[m]   = lag_sum[m] <<< scale;
      alt_sum[m]   = alt_sum[m] <<< scale;
      far_sum[m]   = far_sum[m] <<< scale;
    end
    near_total = near_total <<< scale;
    wide_total = wide_total <<< scale;
  endfunction

  // Moves the lane means so that their spread is 2^(n + limit_log2), or one
  // less, with the lowest mean kept.
  function automatic void place_spread(int n, int limit_log2, bit below);
    longint target = (longint'(1) << (n + limit_log2)) - longint'(below);
    int     bottom = 0;

    for (int m = 1; m < L; m++)
      if (mean_sum[m] < mean_sum[bottom]) bottom = m;
    for (int m = 0; m < L; m++)
      if (mean_sum[m] - mean_sum[bottom] > target) mean_sum[m] = mean_sum[bottom] + target;
    mean_sum[(bottom + 1) % L] = mean_sum[bottom] + target;
  endfunction

  // ==========================================================================
  // One snapshot
  // ==========================================================================

  function automatic qual_cfg_t random_qual();
    qual_cfg_t setting = qual_reset(CFG);
    if ($urandom_range(9) < 3) begin
      setting.low_power    = 6'($urandom);
      setting.degen_shift  = 5'($urandom);
      setting.coh_shift    = 5'($urandom);
      setting.mean_shift   = 5'($urandom);
      setting.b_det_shift  = 5'($urandom);
      setting.b_sens_shift = 5'($urandom);
      setting.s_sens_shift = 5'($urandom);
    end else if ($urandom_range(1) == 0) begin
      setting.low_power    = 6'(int'($urandom_range(12)) - 4);
      setting.degen_shift  = 5'($urandom_range(2, 10));
      setting.coh_shift    = 5'($urandom_range(8));
      setting.mean_shift   = 5'($urandom_range(4, 10));
      setting.b_det_shift  = 5'($urandom_range(4, 14));
      setting.b_sens_shift = 5'($urandom_range(4, 14));
      setting.s_sens_shift = 5'($urandom_range(4, 14));
    end
    setting.clip_limit   = $urandom_range(3) == 0 ? COUNT_W'($urandom) : COUNT_W'($urandom_range(64));
    setting.revert_count = 4'($urandom);
    setting.acq_updates  = 16'($urandom);
    return setting;
  endfunction

  // The first snapshots are the extremes, the rest are drawn at random.
  function automatic void prepare(input int index, output chg_snap_t next_snap,
                                  output chg_bank_t next_active, output qual_cfg_t next_qual,
                                  output logic next_magnitude);
    kind_t kind        = $urandom_range(1) == 0 ? KIND_NOISE : kind_t'($urandom_range(KIND_COUNT - 1));
    int    n           = $urandom_range(BLOCK_LOG2_MIN, BLOCK_LOG2_MAX);
    int    pattern     = $urandom_range(3);
    int    period_log2;
    int    clip_count;
    int    enabled     = $urandom_range(19) != 0;
    int    aborted     = $urandom_range(19) == 0;
    int    d           = L > 2 ? $urandom_range(FAR_LAG_MIN, FAR_LAG_MAX) : FAR_LAG_MIN;
    bit    directed    = 1'b0;
    real   frequency   = 0.0;
    real   split       = 0.0;
    bit    spread_case = index >= SPREAD_AT && index < SPREAD_AT + 6;
    bit    short_case  = index >= SPREAD_AT + 4;

    if (kind inside {KIND_NOISE, KIND_WHITE, KIND_LOW_BAND} && $urandom_range(2) == 0)
      n = BLOCK_LOG2_MIN;
    if (kind == KIND_FULL_SCALE || kind == KIND_HUGE)
      n = $urandom_range(1) == 0 ? BLOCK_LOG2_MAX : n;
    if (kind == KIND_TINY)
      n = $urandom_range(1) == 0 ? BLOCK_LOG2_MAX : n;
    period_log2 = kind inside {KIND_NOISE, KIND_WHITE, KIND_LOW_BAND} ? 8 : $urandom_range(1, 8);
    if (kind == KIND_SPARSE) begin
      n           = BLOCK_LOG2_MIN;
      period_log2 = BLOCK_LOG2_MIN;
    end

    case (index)
      0: kind = KIND_ZERO;
      1: kind = KIND_DC;
      2: begin kind = KIND_ALTERNATE;  pattern = 0; end
      3: begin kind = KIND_ALTERNATE;  pattern = 1; end
      4: begin kind = KIND_FULL_SCALE; pattern = 0; n = BLOCK_LOG2_MAX; end
      5: begin kind = KIND_FULL_SCALE; pattern = 2; n = BLOCK_LOG2_MAX; end
      6: begin kind = KIND_FULL_SCALE; pattern = 3; n = BLOCK_LOG2_MAX; end
      7: begin kind = KIND_TINY;       n = BLOCK_LOG2_MAX; end
      8: begin kind = KIND_HUGE;       n = BLOCK_LOG2_MAX; end
      9: begin kind = KIND_TINY;       n = BLOCK_LOG2_MIN; end
      10: begin
        kind        = KIND_SPARSE;
        n           = BLOCK_LOG2_MIN;
        period_log2 = BLOCK_LOG2_MIN;
      end
      // Freezes on and off. Two tones either side of fs/4 show B only
      // through the pair sums it shares with S, so they freeze B. With two
      // lanes the lag-3 sum takes even samples only and sees such tones, so
      // a tone at fs/4 that leaves lane 1 at zero stands in for them. The
      // slowest tone of the window also freezes S. A low band observes both.
      // The alternating pattern is held at d = 3 only, which two lanes never
      // take, so there it must stay released.
      11, 12, 13, 14, 15, 16: begin
        kind        = index inside {11, 13} ? KIND_TONE : index inside {12, 14} ? KIND_LOW_BAND
                                                                              : KIND_WHITE;
        frequency   = index == 11 ? 0.25 : 1.0 / real'(L << 8);
        split       = index == 11 && L > 2 ? 1.0 / real'(L << 8) : 0.0;
        d           = L > 2 && index inside {13, 14, 16} ? FAR_LAG_MAX : FAR_LAG_MIN;
        directed    = 1'b1;
        enabled     = 1;
        aborted     = 0;
        n           = 16;
        period_log2 = 8;
      end
      default: ;
    endcase
    if (spread_case) begin
      kind        = KIND_NOISE;
      n           = short_case ? BLOCK_LOG2_MIN : BLOCK_LOG2_MAX;
      enabled     = 1;
      aborted     = 0;
      period_log2 = 8;
    end

    make_samples(kind, pattern, 1 << period_log2, directed, frequency, split);
    if (period_log2 < n)
      for (int m = 0; m < L; m++)
        samples[1 << period_log2][m] = samples[0][m];
    make_sums(n, period_log2, d);

    next_qual      = directed ? qual_reset(CFG) : random_qual();
    // The mode is hashed from the index, not drawn, so that the snapshots keep
    // the random stream that their directed cases were built on.
    next_magnitude = 1'($countones(32'(index) * 32'h9e37_79b9) % 2);

    // The reset S threshold freezes S only on inputs so slow that the
    // degenerate test freezes the block as well, so the low band of case 12
    // takes a threshold of 2^-2 and freezes S in a block that qualifies.
    if (index == 12)
      next_qual.s_sens_shift = 5'd2;

    // Raw mean spread at the coherent limit and one below, K left out. The
    // long blocks stand clear of the noise of the mean sums, and on the short
    // ones that noise can hold the test off.
    if (spread_case) begin
      next_qual.mean_shift = 5'($urandom_range(4, 6));
      place_spread(n, W - int'(next_qual.mean_shift), index % 2 == 1);
    end
    case ($urandom_range(4))
      0:       clip_count = int'($urandom_range(1 << n));
      1:       clip_count = int'(next_qual.clip_limit) + int'($urandom_range(2)) - 1;
      default: clip_count = 0;
    endcase
    if (directed)
      clip_count = 0;
    if (clip_count < 0)
      clip_count = 0;
    if (clip_count > (1 << n))
      clip_count = 1 << n;

    for (int m = 0; m < L; m++) begin
      k_active[m] = 0;
      if ($urandom_range(1) == 1 && !spread_case)
        k_active[m] = int'($urandom) >>> (32 - C + $urandom_range(C - 2));
      next_active[m].k = C'(k_active[m]);
      next_active[m].g = C'($urandom);
      next_active[m].s = C'($urandom);
      next_active[m].b = C'($urandom);
      next_snap.mean[m]  = mean_w(CFG)'(mean_sum[m]);
      next_snap.power[m] = power_w(CFG)'(power_sum[m]);
      next_snap.pair[m]  = pair_w(CFG)'(pair_sum[m]);
      next_snap.lag[m]   = pair_w(CFG)'(lag_sum[m]);
      next_snap.alt[m]     = mean_w(CFG)'(alt_sum[m]);
      next_snap.far_sum[m] = pair_w(CFG)'(far_sum[m]);
    end
    next_snap.near_sum        = cross_w(CFG)'(near_total);
    next_snap.wide_sum        = cross_w(CFG)'(wide_total);
    next_snap.far_lag         = FAR_LAG_W'(d);
    next_snap.clip_count      = COUNT_W'(clip_count);
    next_snap.sat_count       = COUNT_W'($urandom_range(1 << (n < 24 ? n : 24)));
    next_snap.aborted         = aborted[0];
    next_snap.info.enabled    = enabled[0];
    next_snap.info.block_log2 = SHIFT_W'(n);

    expect_verdict = chg_ref_error_mode(L, W, C, n, d, enabled, aborted, clip_count,
                                        mean_sum, power_sum, pair_sum, lag_sum, alt_sum, far_sum,
                                        near_total, wide_total, k_active,
                                        int'(next_qual.low_power), int'(next_qual.degen_shift),
                                        int'(next_qual.coh_shift), int'(next_qual.mean_shift),
                                        int'(next_qual.clip_limit),
                                        int'(next_qual.b_det_shift), int'(next_qual.b_sens_shift),
                                        int'(next_qual.s_sens_shift), int'(next_magnitude),
                                        expect_e_k, expect_e_g, expect_e_s, expect_e_b, expect_shift,
                                        expect_metric);

    // the same block in the other mode, to count blocks where the mode
    // moves r_S
    begin
      int     other_e_k[16], other_e_g[16], other_e_s[16], other_e_b[16];
      int     other_shift[4];
      longint other_metric;
      void'(chg_ref_error_mode(L, W, C, n, d, enabled, aborted, clip_count,
                               mean_sum, power_sum, pair_sum, lag_sum, alt_sum, far_sum,
                               near_total, wide_total, k_active,
                               int'(next_qual.low_power), int'(next_qual.degen_shift),
                               int'(next_qual.coh_shift), int'(next_qual.mean_shift),
                               int'(next_qual.clip_limit),
                               int'(next_qual.b_det_shift), int'(next_qual.b_sens_shift),
                               int'(next_qual.s_sens_shift), int'(!next_magnitude),
                               other_e_k, other_e_g, other_e_s, other_e_b, other_shift,
                               other_metric));
      if (other_shift[FIELD_S] != expect_shift[FIELD_S])
        s_row_moved++;
    end
    mode_seen[next_magnitude]++;
    if (index == 12)
      compare("S frozen in a qualified low band", expect_verdict[6] && expect_verdict[8], 1);
    if (spread_case && !short_case && index % 2 == 0)
      compare("coherent reason at the spread limit", expect_verdict[REASON_COHERENT], 1);
  endfunction

  // lane-average power P of pass 1, from the sums
  function automatic longint block_power(int n);
    longint total = 0;
    for (int m = 0; m < L; m++) begin
      longint mu = mean_sum[m] >>> (n - MEAN_FRAC);
      total += power_sum[m] - ((mu * mu) <<< (n - 2 * MEAN_FRAC));
    end
    return total >>> $clog2(L);
  endfunction

  function automatic void tally(int n, int d);
    int     limit = (1 << (err_w(CFG) - 1)) - 1;
    int     grad_limit = (1 << (grad_w(CFG) - 1)) - 1;
    longint power = block_power(n);
    int     power_log2 = -1;

    while (power > 0) begin
      power >>= 1;
      power_log2++;
    end
    if (power_log2 >= 0 && (power_log2 < power_log2_min || power_log2_min < 0))
      power_log2_min = power_log2;
    if (power_log2 > power_log2_max)
      power_log2_max = power_log2;

    qualified_seen += expect_verdict[6];
    if (power_log2 >= 0) begin
      flag_seen[0][expect_verdict[7]]++;
      flag_seen[1][expect_verdict[8]]++;
      flag_seen[2][expect_verdict[12]]++;
      lag_seen[d - FAR_LAG_MIN]++;
      if (expect_shift[FIELD_S] < s_shift_min)
        s_shift_min = expect_shift[FIELD_S];
      if (expect_shift[FIELD_S] > s_shift_max)
        s_shift_max = expect_shift[FIELD_S];
    end
    for (int reason = 0; reason < NUM_REASONS; reason++)
      reason_seen[reason] += expect_verdict[reason];
    for (int m = 0; m < L; m++) begin
      skew_seen += expect_e_s[m] != 0;
      skew_saturated_seen += expect_e_s[m] == limit || expect_e_s[m] == -limit;
    end
    for (int m = 0; m < L; m++)
      if (expect_e_g[m] == limit || expect_e_g[m] == -limit || expect_e_k[m] == limit
          || expect_e_k[m] == -limit || expect_e_b[m] == grad_limit || expect_e_b[m] == -grad_limit)
        saturated_seen++;
  endfunction

  // ==========================================================================
  // Run
  // ==========================================================================

  function automatic int unsigned hash(string word);
    int unsigned value = 32'h811C_9DC5;
    foreach (word[i]) value = (value ^ word[i]) * 32'h0100_0193;
    return value;
  endfunction

  initial begin
    chg_snap_t next_snap;
    chg_bank_t next_active;
    qual_cfg_t next_qual;
    logic      next_magnitude;
    string     coverage;

    if (!$value$plusargs("seed_name=%s", seed_name))
      seed_name = "default";
    process::self().srandom(hash(seed_name));

    cycle          = 0;
    snap_cycle     = -1;
    power_log2_min = -1;
    power_log2_max = -1;
    s_shift_min    = 1 << 16;
    s_shift_max    = -(1 << 16);
    rst_n      = 1'b0;
    snap       = '0;
    snap_valid = 1'b0;
    active     = '0;
    qual       = qual_reset(CFG);
    magnitude  = 1'b0;
    repeat (3) tick();
    rst_n = 1'b1;
    repeat (2) tick();

    for (int index = 0; index < SNAPSHOTS; index++) begin
      prepare(index, next_snap, next_active, next_qual, next_magnitude);
      tally(int'(next_snap.info.block_log2), int'(next_snap.far_lag));
      if (index >= 11 && index <= 16) begin
        directed_seen[0][expect_verdict[7]]++;
        directed_seen[1][expect_verdict[8]]++;
        directed_seen[2][expect_verdict[12]]++;
      end

      // settings change ahead of the snapshot
      active    = next_active;
      qual      = next_qual;
      magnitude = next_magnitude;
      repeat ($urandom_range(1, 8)) tick();

      snap          = next_snap;
      snap_valid    = 1'b1;
      snap_cycle    = cycle;
      verdicts_seen = 0;
      beats_seen    = 0;
      tick();
      snap_valid = 1'b0;

      // reset in mid-sequence discards the sequence
      if (index == RESET_AT) begin
        repeat ($urandom_range(2, SEQ_LEN - 2)) tick();
        rst_n      = 1'b0;
        snap_cycle = -1;
        repeat (2) tick();
        rst_n = 1'b1;
        repeat (SEQ_LEN + 2) tick();
        continue;
      end

      repeat (SEQ_LEN) tick();
      sequences++;
    end
    repeat (4) tick();

    coverage = $sformatf({"qualified %0d b_freeze %0d/%0d s_freeze %0d/%0d b_alt_hold %0d/%0d",
                          " lag 2/3 %0d/%0d saturated %0d reasons"},
                         qualified_seen, flag_seen[0][1], flag_seen[0][0], flag_seen[1][1],
                         flag_seen[1][0], flag_seen[2][1], flag_seen[2][0], lag_seen[0],
                         lag_seen[1], saturated_seen);
    foreach (reason_seen[reason])
      coverage = {coverage, $sformatf(" %0d", reason_seen[reason])};
    $display("coverage: %s", coverage);
    $display("coverage: L(P) from %0d to %0d", power_log2_min, power_log2_max);
    $display("coverage: e_s nonzero %0d saturated %0d, r_S from %0d to %0d", skew_seen,
             skew_saturated_seen, s_shift_min, s_shift_max);
    $display("schedule: verdict at +%0d, errors from +%0d to +%0d after snap_valid",
             verdict_offset, beat_first, beat_last);
    $display("coverage: sign/magnitude %0d/%0d, mode moves r_S %0d", mode_seen[0], mode_seen[1],
             s_row_moved);

    if (compared == 0 || sequences == 0)
      $display("FAIL chg_error_tb seed %s: nothing compared", seed_name);
    else if (qualified_seen == 0)
      $display("FAIL chg_error_tb seed %s: no qualified block in %0d sequences", seed_name, sequences);
    else if (flag_seen[0][0] == 0 || flag_seen[0][1] == 0 || flag_seen[1][0] == 0
             || flag_seen[1][1] == 0 || flag_seen[2][0] == 0 || (L > 2 && flag_seen[2][1] == 0))
      $display("FAIL chg_error_tb seed %s: a freeze flag kept one value over %0d sequences",
               seed_name, sequences);
    else if (directed_seen[0][0] == 0 || directed_seen[0][1] == 0 || directed_seen[1][0] == 0
             || directed_seen[1][1] == 0 || directed_seen[2][0] == 0
             || (L > 2 && directed_seen[2][1] == 0))
      $display("FAIL chg_error_tb seed %s: a freeze flag kept one value over the directed snapshots",
               seed_name);
    else if (skew_seen == 0 || s_shift_min == s_shift_max)
      $display("FAIL chg_error_tb seed %s: e_s stayed zero or r_S kept one value", seed_name);
    else if (mode_seen[0] == 0 || mode_seen[1] == 0)
      $display("FAIL chg_error_tb seed %s: one mode only over %0d sequences", seed_name, sequences);
    else if (L == 16 && s_row_moved == 0)
      $display("FAIL chg_error_tb seed %s: the mode never moved r_S", seed_name);
    else if (L != 16 && s_row_moved != 0)
      $display("FAIL chg_error_tb seed %s: the mode moved r_S below sixteen lanes", seed_name);
    else if (L > 2 && (lag_seen[0] == 0 || lag_seen[1] == 0))
      $display("FAIL chg_error_tb seed %s: one far lag only over %0d sequences", seed_name, sequences);
    else if (mismatches != 0)
      $display("FAIL chg_error_tb seed %s: %0d of %0d comparisons failed over %0d sequences",
               seed_name, mismatches, compared, sequences);
    else
      $display("PASS chg_error_tb seed %s: %0d comparisons over %0d sequences",
               seed_name, compared, sequences);
    $finish;
  end

endmodule
