// ============================================================================
// chg_iqc_sequence.svh : reference of the per-block sequence
// ============================================================================

// Included in the testbench module.

  // The reference follows the guard and step state from reset. After the
  // first difference that state can no longer be trusted, so the reference
  // reports the difference once and stops.

  // ==========================================================================
  // Settings of a block, taken at its first beat
  // ==========================================================================

  function automatic blk_settings_t settings_now();
    blk_settings_t settings;
    settings.n          = 0;
    settings.ctrl       = mirror_value(ADDR_CTRL);
    settings.qual       = mirror_value(ADDR_QUAL);
    settings.clip_limit = mirror_value(ADDR_CLIP_LIMIT);
    for (int gear = 0; gear < 2; gear++) begin
      for (int word = 0; word < 7; word++) begin
        settings.gear[gear][word] = mirror_value((gear == 0 ? ADDR_GEAR_ACQ : ADDR_GEAR_TRK) +
                                                 12'(4 * word));
      end
    end
    return settings;
  endfunction

  // ==========================================================================
  // Arithmetic helpers
  // ==========================================================================

  // x / 2^s toward zero for s >= 0, x * 2^-s otherwise
  function automatic longint tz(longint x, int s);
    longint magnitude;
    if (s < 0) return x <<< (-s);
    magnitude = (x < 0) ? -x : x;
    magnitude = magnitude >> s;
    return (x < 0) ? -magnitude : magnitude;
  endfunction

  // position of the most significant one of x > 0, and L(0) = 0
  function automatic int lead_one(longint x);
    int position;
    position = 0;
    for (int b = 0; b < 63; b++) if (x[b]) position = b;
    return position;
  endfunction

  function automatic longint p2(longint x);
    if (x <= 0) return 0;
    return longint'(1) <<< lead_one(x);
  endfunction

  function automatic longint labs(longint x);
    return (x < 0) ? -x : x;
  endfunction

  function automatic int sgn(longint x);
    return (x > 0) ? 1 : (x < 0) ? -1 : 0;
  endfunction

  // ==========================================================================
  // Reference state
  // ==========================================================================

  typedef struct {
    bit            valid;
    bit [3:0]      reasons;
    longint        metric;
    bit            taps;
    bit            offsets;
    bit            good;
    bit            revert;
    bit            gear;
    bit            new_gear;
    bit            armed;
    int            bad_run;
    bit            writes_shadow;
    chg_iqc_bank_t shadow;
    chg_iqc_bank_t last_good;
    int            q [NF];
    int            sign [NF];
    int            run [NF];
    int            count;
    string         inputs;
  } seq_result_t;

  longint    seq_ref_blocks;
  int        seq_q [NF];
  int        seq_sign [NF];
  int        seq_run [NF];
  bit        seq_gear;
  bit        seq_armed;
  int        seq_bad_run;
  int        seq_count;
  seq_result_t seq_expected;

  function automatic void seq_reset();
    for (int f = 0; f < NF; f++) begin
      seq_q[f]    = 0;
      seq_sign[f] = 0;
      seq_run[f]  = 0;
    end
    seq_gear      = 1'b0;
    seq_armed     = 1'b0;
    seq_bad_run   = 0;
    seq_count     = 0;
    seq_expected.valid = 1'b0;
  endfunction

  // A commit can meet only the sequence of a block that was not enabled,
  // which changes no guard state, so it clears the pending results too.
  function automatic void seq_commit();
    seq_armed   = 1'b0;
    seq_bad_run = 0;
    if (seq_expected.valid) begin
      seq_expected.armed   = 1'b0;
      seq_expected.bad_run = 0;
    end
  endfunction

  function automatic void seq_stop(string message);
    report($sformatf("specification sequence: %s", message));
    if (seq_expected.inputs != "") $display("  inputs of the block: %s", seq_expected.inputs);
    seq_ref_on = 1'b0;
    $display("  the specification sequence stops here");
  endfunction

  // ==========================================================================
  // One block
  // ==========================================================================

  function automatic void seq_predict(snap_expected_t snap, blk_settings_t settings, int n,
                                      bit [31:0] info, chg_iqc_bank_t active,
                                      chg_iqc_bank_t good, longint low[2], longint high[2]);
    seq_result_t result;
    int        m;
    longint    mu_i;
    longint    mu_q;
    longint    e_di;
    longint    e_dq;
    longint    ii;
    longint    qq;
    longint    iq;
    longint    qi;
    longint    cr [T];
    longint    ci [T];
    longint    rr [T];
    longint    ri [T];
    longint    power;
    longint    h;
    longint    sum;
    int        low_power;
    int        improper_shift;
    int        revert_count;
    int        acq_updates;
    bit        enabled;
    bit        magnitude;
    bit        qualified;
    bit        judged;
    bit        bad;
    int        d_mode;
    bit [31:0] gear_words [7];
    int        up_run;
    int        leak;
    longint    error;
    int        shift;
    int        cls;
    int        word;
    int        q_min;
    int        q_max;
    int        s;
    int        q_new;
    int        run_new;
    longint    inc;
    longint    a;
    longint    b;
    longint    g;
    longint    d;
    longint    bound;
    bit        moves;

    m         = n + $clog2(S);
    enabled   = info[8];
    magnitude = info[9];

    // means and offset errors
    mu_i = snap.si >>> (m - 4);
    mu_q = snap.sq >>> (m - 4);
    e_di = tz(snap.si, m - F_D);
    e_dq = tz(snap.sq, m - F_D);

    // correlations
    for (int k = 0; k < T; k++) begin
      ii    = snap.ii[k] - ((mu_i * mu_i) <<< (m - 8));
      qq    = snap.qq[k] - ((mu_q * mu_q) <<< (m - 8));
      iq    = snap.iq[k] - ((mu_i * mu_q) <<< (m - 8));
      qi    = snap.qi[k] - ((mu_i * mu_q) <<< (m - 8));
      cr[k] = ii - qq;
      ci[k] = iq + qi;
      rr[k] = ii + qq;
      ri[k] = qi - iq;
    end
    power = rr[0];
    h     = 0;
    sum   = 0;
    for (int k = 0; k < T; k++) begin
      h   += labs(rr[k]) + labs(ri[k]);
      sum += labs(cr[k]) + labs(ci[k]);
    end
    h = 2 * h;

    // metric and qualifier
    result.metric = 0;
    if (power > 0) begin
      result.metric = tz(sum, lead_one(power) - METRIC_FRAC);
      if (result.metric > longint'(32'hffff_ffff)) result.metric = longint'(32'hffff_ffff);
    end
    low_power      = int'($signed(settings.qual[6:0]));
    improper_shift = int'(settings.qual[11:8]);
    revert_count   = int'(settings.qual[15:12]);
    acq_updates    = int'(settings.qual[31:16]);
    result.reasons   = '0;
    result.reasons[REASON_DISABLED]  = !enabled;
    result.reasons[REASON_LOW_POWER] = power <= 0 || lead_one(power) - m < low_power;
    result.reasons[REASON_CLIPPING]  = snap.clip > longint'(settings.clip_limit[27:0]);
    result.reasons[REASON_IMPROPER]  = power > 0 &&
                                     labs(cr[0]) + labs(ci[0]) > (power >>> improper_shift);

    if (trace_blocks) begin
      note($sformatf("figures: M %0d mu %0d %0d P %0d c(0) %0d %0d h %0d sum %0d %s", m, mu_i,
                     mu_q, power, cr[0], ci[0], h, sum,
                     $sformatf("metric 0x%0h reasons %b", result.metric, result.reasons)));
    end

    // guard, in the gear of the sequence
    gear_words = settings.gear[seq_gear];
    qualified  = result.reasons == '0;
    judged     = qualified || result.reasons == (4'b1 << REASON_IMPROPER);
    bad        = judged && result.metric > longint'(gear_words[6]);
    result.gear   = seq_gear;
    result.revert = seq_armed && bad && revert_count != 0 && seq_bad_run + 1 >= revert_count;
    result.good   = qualified && !result.revert && result.metric <= longint'(gear_words[5]);
    result.taps    = qualified && !result.revert;
    result.offsets = !result.reasons[REASON_DISABLED] && !result.reasons[REASON_CLIPPING];

    // field updates
    up_run = int'(gear_words[0][10:8]);
    leak   = int'(gear_words[0][20:16]);
    d_mode = magnitude ? -1 : 1;
    result.q    = seq_q;
    result.sign = seq_sign;
    result.run  = seq_run;
    result.shadow = active;
    for (int f = 0; f < NF; f++) begin
      cls   = field_class(f);
      moves = (cls == CLASS_OFFSET) ? result.offsets : result.taps;
      if (!moves) continue;
      if (f == 0) begin
        error = e_di;
        shift = 0;
      end else if (f == 1) begin
        error = e_dq;
        shift = 0;
      end else begin
        error = (f % 2 == 0) ? -cr[(f - 2) / 2] : -ci[(f - 2) / 2];
        shift = lead_one(h) - C;
      end
      if (error == 0) continue;
      // gear words 1 to 4: offset sign, tap sign, offset magnitude, tap magnitude
      word  = 1 + cls + (magnitude ? 2 : 0);
      q_min = int'(gear_words[word][4:0]);
      q_max = int'(gear_words[word][12:8]);
      s     = sgn(error);
      if (seq_sign[f] != 0 && s != seq_sign[f]) begin
        q_new   = seq_q[f] - d_mode;
        run_new = 1;
      end else if (seq_run[f] + 1 >= up_run) begin
        q_new   = seq_q[f] + d_mode;
        run_new = 0;
      end else begin
        q_new   = seq_q[f];
        run_new = seq_run[f] + 1;
      end
      if (q_new < q_min) q_new = q_min;
      if (q_new > q_max) q_new = q_max;
      result.q[f]    = q_new;
      result.run[f]  = run_new;
      result.sign[f] = s;
      if (magnitude) begin
        inc = tz(error, shift + q_new);
      end else begin
        inc = longint'(s) * ((longint'(1) <<< q_new) < p2(labs(tz(error, shift))) ?
                             (longint'(1) <<< q_new) : p2(labs(tz(error, shift))));
      end
      bound = longint'(1) <<< (C + 1);
      if (inc < -bound) inc = -bound;
      if (inc > bound - 1) inc = bound - 1;
      a = longint'(bank_field(active, f));
      g = longint'(bank_field(good, f));
      b = a + inc;
      if (leak != 0) begin
        d = b - g;
        b = b - longint'(sgn(d)) * (labs(d) >> leak);
      end
      if (b < low[cls]) b = low[cls];
      if (b > high[cls]) b = high[cls];
      result.shadow = bank_with(result.shadow, f, C'(b));
      if (trace) begin
        note($sformatf("sequence %s: error %0d shift %0d q %0d -> %0d run %0d -> %0d %s",
                       field_name(f), error, shift, seq_q[f], q_new, seq_run[f], run_new,
                       $sformatf("sign %0d -> %0d inc %0d a %0d g %0d -> %0d", seq_sign[f], s,
                                 inc, a, g, b)));
      end
    end

    // guard state after the block
    result.armed    = seq_armed;
    result.bad_run  = seq_bad_run;
    result.new_gear = seq_gear;
    result.count    = seq_count;
    if (result.revert) begin
      result.bad_run  = 0;
      result.new_gear = 1'b0;
      result.count    = 0;
    end else begin
      if (judged) result.bad_run = bad ? ((seq_bad_run + 1 > 15) ? 15 : seq_bad_run + 1) : 0;
      if (result.good) result.armed = 1'b1;
      if (result.taps && !seq_gear) begin
        result.count++;
        if (result.count >= acq_updates) begin
          result.new_gear = 1'b1;
          result.count    = 0;
        end
      end
    end
    if (result.revert || result.new_gear != seq_gear) begin
      for (int f = 0; f < NF; f++) begin
        word         = 1 + field_class(f) + (magnitude ? 2 : 0);
        result.q[f]    = int'(settings.gear[result.new_gear][word][20:16]);
        result.sign[f] = 0;
        result.run[f]  = 0;
      end
    end

    // bank actions
    result.last_good     = result.good ? active : good;
    result.writes_shadow = result.revert || result.taps || result.offsets;
    if (result.revert) begin
      for (int f = 0; f < NF; f++) begin
        if (field_class(f) == CLASS_TAP) begin
          result.shadow = bank_with(result.shadow, f, bank_field(good, f));
        end
      end
    end

    result.inputs = {$sformatf("n %0d, SI %0d, SQ %0d, II(0) %0d, QQ(0) %0d, IQ(0) %0d, ", n,
                                snap.si, snap.sq, snap.ii[0], snap.qq[0], snap.iq[0]),
                     $sformatf("QI(0) %0d, clip %0d, P %0d, h %0d, sum %0d, %s mode, ", snap.qi[0],
                               snap.clip, power, h, sum, magnitude ? "magnitude" : "sign"),
                     $sformatf("gear %0d, enabled %0d, armed %0d, bad run %0d", seq_gear,
                               enabled, seq_armed, seq_bad_run)};
    result.valid = 1'b1;
    seq_expected   = result;
  endfunction

  string seq_diffs;

  function automatic void seq_compare_field(string what, longint expected, longint seen);
    checks[CHECK_SPEC]++;
    if (expected != seen) seq_diffs = {seq_diffs, $sformatf("\n    %s expected %0d seen %0d", what,
                                                            expected, seen)};
  endfunction

  // the block, then the model, at the block's results
  function automatic void seq_check();
    seq_result_t     result;
    bit [31:0]     verdict;
    bit [31:0]     status;
    result = seq_expected;
    if (!seq_ref_on || !result.valid) return;
    seq_expected.valid = 1'b0;
    seq_ref_blocks++;
    seq_diffs = "";

    seq_compare_field("decision taps", result.taps, decision_last.taps);
    seq_compare_field("decision offsets", result.offsets, decision_last.offsets);
    seq_compare_field("decision good", result.good, decision_last.good);
    seq_compare_field("decision revert", result.revert, decision_last.revert);
    seq_compare_field("decision gear", result.gear, decision_last.gear);
    seq_compare_field("decision new gear", result.new_gear, decision_last.new_gear);
    seq_compare_field("gear", result.new_gear, s_gear);
    // Software may write the shadow bank and commit during the sequence of a
    // block that was not enabled, so these banks are compared only where the
    // block writes them.
    for (int f = 0; f < NF; f++) begin
      if (result.writes_shadow) begin
        seq_compare_field($sformatf("shadow bank %s", field_name(f)),
                          longint'(bank_field(result.shadow, f)),
                          longint'(bank_field(s_shadow, f)));
      end
      if (result.good) begin
        seq_compare_field($sformatf("last-good bank %s", field_name(f)),
                          longint'(bank_field(result.last_good, f)),
                          longint'(bank_field(s_good, f)));
      end
    end
    if (seq_diffs != "") begin
      seq_stop({$sformatf("the block differs from the specification in block %0d",
                          seq_ref_blocks - 1),
                ":", seq_diffs});
      return;
    end

    // the model's register view
    verdict = model_read(ADDR_VERDICT);
    status  = model_read(ADDR_STATUS);
    seq_compare_field("model METRIC", result.metric, longint'(model_read(ADDR_METRIC)));
    seq_compare_field("model VERDICT reasons", longint'(result.reasons), longint'(verdict[3:0]));
    seq_compare_field("model VERDICT TAPS_MOVED", result.taps, verdict[VERDICT_TAPS]);
    seq_compare_field("model VERDICT OFFSETS_MOVED", result.offsets, verdict[VERDICT_OFFSETS]);
    seq_compare_field("model VERDICT GOOD", result.good, verdict[VERDICT_GOOD]);
    seq_compare_field("model VERDICT REVERT", result.revert, verdict[VERDICT_REVERT]);
    seq_compare_field("model STATUS ARMED", result.armed, status[STATUS_ARMED]);
    seq_compare_field("model STATUS BAD_RUN", result.bad_run, longint'(status[11:8]));
    if (seq_diffs != "") begin
      seq_stop({$sformatf("the model differs from the specification in block %0d",
                          seq_ref_blocks - 1),
                ":", seq_diffs});
      return;
    end

    seq_q       = result.q;
    seq_sign    = result.sign;
    seq_run     = result.run;
    seq_gear    = result.new_gear;
    seq_armed   = result.armed;
    seq_bad_run = result.bad_run;
    seq_count   = result.count;
  endfunction
