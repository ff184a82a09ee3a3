// ============================================================================
// chg_iqc_tests.svh : register, stream and bank tests of chg_iqc
// ============================================================================

// Included in the testbench module.

  random_source noise_stream;
  front_end     front;
  front_source  front_stream;

  // ==========================================================================
  // Register values
  // ==========================================================================

  // (q_min, q_max, q_init) per class, sign-mode figures for C = 18
  function automatic int step_bound(bit tracking, bit magnitude, int cls, int which);
    int sign_acq [2][3] = '{'{0, 10, 8}, '{2, 12, 10}};
    int sign_trk [2][3] = '{'{0, 3, 2}, '{2, 5, 4}};
    int mag_acq  [2][3] = '{'{0, 3, 0}, '{0, 3, 0}};
    int mag_trk  [2][3] = '{'{2, 4, 3}, '{2, 4, 3}};
    int value;
    if (magnitude) value = tracking ? mag_trk[cls][which] : mag_acq[cls][which];
    else value = (tracking ? sign_trk[cls][which] : sign_acq[cls][which]) + C - 18;
    if (value < 0) value = 0;
    if (value > C - 2) value = C - 2;
    return value;
  endfunction

  function automatic bit [31:0] gear_word0(int block_log2, int up_run = 3, int leak_shift = 8);
    return 32'(block_log2) | (32'(up_run) << 8) | (32'(leak_shift) << 16);
  endfunction

  // gear words 1 to 4: offset sign, tap sign, offset magnitude, tap magnitude
  function automatic bit [31:0] gear_reset_word(bit tracking, int word);
    bit magnitude;
    int cls;
    if (word == 0) return gear_word0(tracking ? 16 : 12);
    if (word == 5) return tracking ? 32'h0000_1000 : 32'h0000_4000;
    if (word == 6) return tracking ? 32'h0000_2000 : 32'h0001_0000;
    magnitude = word >= 3;
    cls       = (word == 1 || word == 3) ? CLASS_OFFSET : CLASS_TAP;
    return 32'(step_bound(tracking, magnitude, cls, 0)) |
           (32'(step_bound(tracking, magnitude, cls, 1)) << 8) |
           (32'(step_bound(tracking, magnitude, cls, 2)) << 16);
  endfunction

  function automatic bit [31:0] clamp_reset_word(int word);
    return (word % 2 == 0) ? 32'(field_min()) : 32'(field_max());
  endfunction

  function automatic bit [31:0] qual_reset_word();
    return 32'((2 * W - 17) & 32'h7f) | (32'd2 << 8) | (32'd4 << 12) | (32'd48 << 16);
  endfunction

  // reset value of a mapped word
  function automatic bit reset_value(bit [11:0] addr, output bit [31:0] value);
    value = 32'h0;
    case (addr)
      ADDR_ID:         value = 32'h4348_5101;
      ADDR_CONFIG:     value = 32'(S) | (32'(W) << 8) | (32'(T) << 16) | (32'(C) << 24);
      ADDR_TIMING:     value = 32'(LATENCY) | (32'(LEAD) << 8) | (32'(GUARD_BEATS) << 16) |
                               (32'(DONE_DELAY) << 24);
      ADDR_CTRL:       value = CTRL_MAGNITUDE;
      ADDR_QUAL:       value = qual_reset_word();
      ADDR_CLIP_LIMIT: value = 32'd16;
      default: ;
    endcase
    if (addr >= ADDR_GEAR_ACQ && addr < ADDR_GEAR_ACQ + 12'd28) begin
      value = gear_reset_word(1'b0, int'(addr - ADDR_GEAR_ACQ) / 4);
    end
    if (addr >= ADDR_GEAR_TRK && addr < ADDR_GEAR_TRK + 12'd28) begin
      value = gear_reset_word(1'b1, int'(addr - ADDR_GEAR_TRK) / 4);
    end
    if (addr >= ADDR_CLAMP && addr < ADDR_CLAMP + 12'd16) begin
      value = clamp_reset_word(int'(addr - ADDR_CLAMP) / 4);
    end
    if (addr >= ADDR_CLAMP_FORCE && addr < ADDR_CLAMP_FORCE + 12'd16) begin
      value = clamp_reset_word(int'(addr - ADDR_CLAMP_FORCE) / 4);
    end
    return reg_kind(addr) != REG_NONE;
  endfunction

  function automatic void mapped_words(output bit [11:0] words[$]);
    words.delete();
    for (int a = 0; a < 4096; a += 4) begin
      if (reg_kind(12'(a)) != REG_NONE) words.push_back(12'(a));
    end
  endfunction

  // value read back after a write
  function automatic bit [31:0] written_value(bit [11:0] addr, bit [31:0] data);
    int word;
    int block_log2;
    int bound;
    bit [31:0] value;
    case (addr)
      ADDR_CTRL:       return data & 32'h3;
      ADDR_IRQ_ENABLE: return data & 32'h7f;
      ADDR_QUAL:       return data & 32'hffff_ff7f;
      ADDR_CLIP_LIMIT: return data & 32'h0fff_ffff;
      default: ;
    endcase
    if ((addr >= ADDR_GEAR_ACQ && addr < ADDR_GEAR_ACQ + 12'd28) ||
        (addr >= ADDR_GEAR_TRK && addr < ADDR_GEAR_TRK + 12'd28)) begin
      word = int'(addr[4:0]) / 4;
      if (word == 0) begin
        block_log2 = int'(data[4:0]);
        if (block_log2 < BLOCK_LOG2_MIN) block_log2 = BLOCK_LOG2_MIN;
        if (block_log2 > BLOCK_LOG2_MAX) block_log2 = BLOCK_LOG2_MAX;
        return 32'(block_log2) | (data & 32'h001f_0700);
      end
      if (word >= 5) return data;
      value = '0;
      for (int which = 0; which < 3; which++) begin
        bound = int'(data[8 * which +: 5]);
        if (bound > C - 2) bound = C - 2;
        value[8 * which +: 5] = 5'(bound);
      end
      return value;
    end
    return 32'($signed(data[C-1:0]));
  endfunction

  // ==========================================================================
  // Common steps
  // ==========================================================================

  function automatic int signed_random(int bits);
    if (bits >= 31) return int'($urandom);
    return int'($urandom_range((1 << (bits + 1)) - 1)) - (1 << bits);
  endfunction

  function automatic longint limit_to(longint value, longint low, longint high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  // fields within +-2^bits of their LSB
  function automatic chg_iqc_bank_t random_bank(int offset_bits, int tap_bits);
    chg_iqc_bank_t bank;
    int            bits;
    bank = '0;
    for (int f = 0; f < NF; f++) begin
      bits = (f < 2) ? offset_bits : tap_bits;
      if (bits > C - 1) bits = C - 1;
      bank = bank_with(bank, f, C'(limit_to(signed_random(bits), field_min(), field_max())));
    end
    return bank;
  endfunction

  function automatic chg_iqc_bank_t bank_saturate(chg_iqc_bank_t bank, longint low[2],
                                                  longint high[2]);
    int cls;
    for (int f = 0; f < NF; f++) begin
      cls  = field_class(f);
      bank = bank_with(bank, f, C'(limit_to(longint'(bank_field(bank, f)), low[cls], high[cls])));
    end
    return bank;
  endfunction

  // garbage above the field bits
  function automatic bit [31:0] field_word(longint value);
    bit [31:0] word;
    word = 32'(value);
    if ($urandom_range(3) == 0) word[31:C] = (32 - C)'($urandom);
    return word;
  endfunction

  task automatic write_gears(int block_log2_acq, int block_log2_trk, int leak_acq = 8,
                             int leak_trk = 8);
    expect_write(ADDR_GEAR_ACQ, gear_word0(block_log2_acq, 3, leak_acq), 1'b0);
    expect_write(ADDR_GEAR_TRK, gear_word0(block_log2_trk, 3, leak_trk), 1'b0);
  endtask

  task automatic test_setup(int block_log2);
    wait_live();
    write_gears(block_log2, block_log2);
  endtask

  task automatic load_shadow(chg_iqc_bank_t bank, bit expected_err = 1'b0);
    for (int f = 0; f < NF; f++) begin
      expect_write(ADDR_BANK_SHADOW + 12'(4 * f), field_word(longint'(bank_field(bank, f))),
                   expected_err, 4'hf, $sformatf("(shadow %s)", field_name(f)));
    end
  endtask

  task automatic write_clamps(longint low[2], longint high[2], bit expected_err = 1'b0);
    for (int cls = 0; cls < 2; cls++) begin
      expect_write(ADDR_CLAMP + 12'(8 * cls), field_word(low[cls]), expected_err);
      expect_write(ADDR_CLAMP + 12'(8 * cls + 4), field_word(high[cls]), expected_err);
    end
  endtask

  task automatic read_bank(bit [11:0] base, output chg_iqc_bank_t bank);
    bit [31:0] data;
    bank = '0;
    for (int f = 0; f < NF; f++) begin
      read_reg(base + 12'(4 * f), data);
      bank = bank_with(bank, f, C'(longint'($signed(data))));
    end
  endtask

  task automatic expect_bank(bit [11:0] base, chg_iqc_bank_t expected, string what);
    for (int f = 0; f < NF; f++) begin
      expect_read(base + 12'(4 * f), 32'(bank_field(expected, f)), '1, 1'b0,
                  $sformatf("(%s %s)", what, field_name(f)));
    end
  endtask

  task automatic read_status(output bit [31:0] status);
    read_reg(ADDR_STATUS, status);
  endtask

  task automatic read_counter(int index, output longint count);
    bit [31:0] data;
    read_reg(ADDR_COUNTERS + 12'(4 * index), data);
    count = longint'(data);
  endtask

  // until the shadow bank is free
  task automatic wait_free();
    bit [31:0] status;
    longint    give_up;
    give_up = cycle + 8 * ((1 << BLOCK_LOG2_MAX) + GUARD_BEATS);
    do begin
      read_status(status);
    end while ((status[STATUS_ENGINE_OWNS] || status[STATUS_SWAP_PENDING]) && cycle < give_up);
    require(!status[STATUS_ENGINE_OWNS] && !status[STATUS_SWAP_PENDING],
            "the shadow bank never became free");
  endtask

  function automatic bit banks_equal(chg_iqc_bank_t a, chg_iqc_bank_t b);
    return a === b;
  endfunction

  function automatic void compare_bank(string what, chg_iqc_bank_t expected, chg_iqc_bank_t seen);
    checks[CHECK_SPEC]++;
    if (seen === expected) return;
    for (int f = 0; f < NF; f++) begin
      if (bank_field(seen, f) !== bank_field(expected, f)) begin
        report($sformatf("%s %s expected %0d seen %0d", what, field_name(f),
                         bank_field(expected, f), bank_field(seen, f)));
      end
    end
  endfunction

  function automatic void compare_taps(string what, chg_iqc_bank_t expected, chg_iqc_bank_t seen);
    checks[CHECK_SPEC]++;
    for (int f = 0; f < NF; f++) begin
      if (field_class(f) == CLASS_TAP && bank_field(seen, f) !== bank_field(expected, f)) begin
        report($sformatf("%s %s expected %0d seen %0d", what, field_name(f),
                         bank_field(expected, f), bank_field(seen, f)));
      end
    end
  endfunction

  task automatic use_noise(int unsigned idle_max = 30);
    noise_stream          = new(S, W);
    noise_stream.idle_max = idle_max;
    source             = noise_stream;
  endtask

  // ==========================================================================
  // latency
  // ==========================================================================

  // With the reset bank the filter is the identity, so every output beat
  // must equal its input beat.
  task automatic test_latency();
    int cycles;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 4000;
    use_noise();
    identity_check = 1'b1;
    wait_live();
    wait_cycles(cycles);
    source = null;
    wait_cycles(LATENCY + 2);
    require(latency_matched > cycles / 4, $sformatf("only %0d output beats", latency_matched));
    require(latency_queue.size() == 0, $sformatf("%0d input beats never came out",
                                                  latency_queue.size()));
    if (latency_low == latency_high) $display("latency %0d cycles", latency_low);
    else $display("latency %0d to %0d cycles", latency_low, latency_high);
    require(latency_low == LATENCY && latency_high == LATENCY,
            $sformatf("latency %0d to %0d cycles, the specification gives %0d", latency_low,
                      latency_high,
                      LATENCY));
  endtask

  // ==========================================================================
  // regmap
  // ==========================================================================

  task automatic test_regmap();
    bit [11:0]     words [$];
    bit [11:0]     rw_words [$];
    bit [11:0]     ro_words [$];
    bit [11:0]     unmapped [$];
    bit [31:0]     value;
    bit [31:0]     data;
    bit [31:0]     expected;
    bit            err;
    longint        low [2];
    longint        high [2];
    chg_iqc_bank_t shadow;
    chg_iqc_bank_t committed;
    longint        e_i;
    longint        e_q;
    beat_t         beat;
    longint        count;
    int            log2_values [9];
    int            q_values [5];

    log2_values = '{0, 1, 7, 8, 9, 23, 24, 25, 31};
    q_values    = '{0, C - 3, C - 2, C - 1, 31};
    wait_live();
    mapped_words(words);

    // reset values of every mapped word
    foreach (words[w]) begin
      void'(reset_value(words[w], value));
      expect_read(words[w], value, '1, 1'b0, "(reset value)");
    end

    // unmapped words and unaligned addresses
    unmapped = '{12'h030, 12'h03C, 12'h05C, 12'h07C, 12'h0B0, 12'h0BC, 12'h0E0, 12'h0FC, 12'h11C,
                 12'h1FC, 12'h7FC, 12'h87C, 12'h8FC, 12'h97C, 12'h990, 12'h9FC, 12'hA00,
                 12'hFFC, 12'h001, 12'h00E, 12'h803, 12'h882};
    unmapped.push_back(ADDR_STAT_LAG + 12'(32 * T));
    unmapped.push_back(ADDR_BANK_ACTIVE + 12'(4 * NF));
    unmapped.push_back(ADDR_BANK_SHADOW + 12'(4 * NF));
    unmapped.push_back(ADDR_BANK_GOOD + 12'(4 * NF));
    foreach (unmapped[u]) begin
      if (reg_kind(unmapped[u]) != REG_NONE) continue;
      expect_read(unmapped[u], 32'h0, 32'h0, 1'b1, "(unmapped)");
      expect_write(unmapped[u], $urandom, 1'b1, 4'hf, "(unmapped)");
    end
    for (int i = 0; i < 40; i++) begin
      bit [11:0] addr;
      addr = 12'($urandom);
      if (reg_kind(addr) != REG_NONE) continue;
      expect_read(addr, 32'h0, 32'h0, 1'b1, "(unmapped)");
      expect_write(addr, $urandom, 1'b1, 4'hf, "(unmapped)");
    end

    // read-only words ignore writes
    foreach (words[w]) begin
      if (reg_kind(words[w]) == REG_RO) ro_words.push_back(words[w]);
      else rw_words.push_back(words[w]);
    end
    foreach (ro_words[w]) begin
      if ($urandom_range(3) != 0 && ro_words[w] >= ADDR_STAT_BLOCK) continue;
      expect_write(ro_words[w], $urandom, 1'b1, 4'hf, "(read-only)");
      void'(reset_value(ro_words[w], value));
      expect_read(ro_words[w], value, '1, 1'b0, "(read-only after a write)");
    end

    // RW words
    for (int round = 0; round < 3; round++) begin
      foreach (rw_words[w]) begin
        bit [11:0] addr;
        addr = rw_words[w];
        if (addr == ADDR_IRQ_STATUS || addr == ADDR_OVR_STICKY) continue;
        data = $urandom;
        if (addr == ADDR_CTRL) data[10:8] = 3'b000;
        expect_write(addr, data, 1'b0);
        expect_read(addr, written_value(addr, data), '1, 1'b0, $sformatf("(written 0x%08h)", data));
        // partial strobes
        expect_write(addr, ~data, 1'b1, 4'(1 + $urandom_range(13)), "(partial strobes)");
        expect_read(addr, written_value(addr, data), '1, 1'b0, "(after a refused write)");
      end
    end

    // limits of the gear fields
    foreach (log2_values[i]) begin
      data = gear_word0(log2_values[i], $urandom_range(7), $urandom_range(31));
      expect_write(ADDR_GEAR_TRK, data, 1'b0);
      expect_read(ADDR_GEAR_TRK, written_value(ADDR_GEAR_TRK, data), '1, 1'b0,
                  $sformatf("(BLOCK_LOG2 written %0d)", log2_values[i]));
    end
    for (int word = 1; word <= 4; word++) begin
      foreach (q_values[i]) begin
        data = 32'(q_values[i]) | (32'(31 - q_values[i]) << 8) | (32'(q_values[i]) << 16);
        expect_write(ADDR_GEAR_ACQ + 12'(4 * word), data, 1'b0);
        expect_read(ADDR_GEAR_ACQ + 12'(4 * word),
                    written_value(ADDR_GEAR_ACQ + 12'(4 * word), data), '1, 1'b0,
                    $sformatf("(step bounds written 0x%08h)", data));
      end
    end

    // CTRL pulses read zero
    expect_write(ADDR_CTRL, CTRL_MAGNITUDE | CTRL_CLEAR, 1'b0);
    expect_read(ADDR_CTRL, CTRL_MAGNITUDE, '1, 1'b0, "(after CLEAR_COUNTERS)");

    // settings back to reset
    foreach (rw_words[w]) begin
      if (rw_words[w] == ADDR_IRQ_STATUS || rw_words[w] == ADDR_OVR_STICKY) continue;
      void'(reset_value(rw_words[w], value));
      expect_write(rw_words[w], value, 1'b0);
    end
    write_gears(8, 8);

    // commit with no beat to land it
    low[CLASS_OFFSET]  = -(longint'(1) <<< (C - 3));
    high[CLASS_OFFSET] = (longint'(1) <<< (C - 4)) + 5;
    low[CLASS_TAP]     = -(longint'(1) <<< (C - 2)) + 3;
    high[CLASS_TAP]    = longint'(1) <<< (C - 3);
    write_clamps(low, high);
    shadow = random_bank(C - 1, C - 1);
    load_shadow(shadow);
    expect_bank(ADDR_BANK_SHADOW, shadow, "shadow as written");
    expect_read(ADDR_CLAMP_FORCE, clamp_reset_word(0), '1, 1'b0, "(clamps staged, not in force)");
    committed = bank_saturate(shadow, low, high);
    expect_write(ADDR_CTRL, CTRL_COMMIT | CTRL_MAGNITUDE, 1'b0, 4'hf, "(commit)");
    read_status(data);
    require(data[STATUS_SWAP_PENDING] && data[STATUS_COMMIT_PENDING],
            $sformatf("STATUS 0x%08h after a commit shows no pending commit", data));
    for (int cls = 0; cls < 2; cls++) begin
      expect_read(ADDR_CLAMP_FORCE + 12'(8 * cls), 32'(low[cls]), '1, 1'b0, "(clamp in force)");
      expect_read(ADDR_CLAMP_FORCE + 12'(8 * cls + 4), 32'(high[cls]), '1, 1'b0,
                  "(clamp in force)");
    end
    expect_bank(ADDR_BANK_SHADOW, committed, "shadow saturated by the commit");
    expect_bank(ADDR_BANK_GOOD, committed, "last good after a commit");
    expect_bank(ADDR_BANK_ACTIVE, '0, "active before the swap");

    // refused while the swap waits
    expect_write(ADDR_BANK_SHADOW, field_word(1), 1'b1, 4'hf, "(shadow while a swap waits)");
    expect_write(ADDR_CLAMP, field_word(-1), 1'b1, 4'hf, "(clamp while a swap waits)");
    expect_write(ADDR_CTRL, CTRL_COMMIT | CTRL_ENABLE, 1'b1, 4'hf, "(commit while a swap waits)");
    expect_read(ADDR_CTRL, CTRL_MAGNITUDE, '1, 1'b0, "(after a refused commit)");
    expect_bank(ADDR_BANK_SHADOW, committed, "shadow after refused writes");
    expect_read(ADDR_CLAMP, 32'(low[CLASS_OFFSET]), '1, 1'b0,
                "(staged clamp after a refused write)");
    expect_write(ADDR_CTRL, CTRL_MAGNITUDE | CTRL_ENABLE, 1'b0, 4'hf,
                 "(enable while a swap waits)");
    expect_write(ADDR_CTRL, CTRL_MAGNITUDE, 1'b0);

    // one beat lands the swap
    expect_write(ADDR_IRQ_ENABLE, 32'h0000_0022, 1'b0);
    beat       = garbage_beat();
    beat.valid = 1'b1;
    beat.ovr   = '0;
    beat.ovr[S - 1] = 1'b1;
    for (int s = 0; s < S; s++) begin
      beat.i[s] = signed_random(W - 2);
      beat.q[s] = signed_random(W - 2);
    end
    source = null;
    beat_queue.push_back(beat);
    wait_cycles(4);
    read_status(data);
    require(!data[STATUS_SWAP_PENDING] && !data[STATUS_COMMIT_PENDING],
            $sformatf("STATUS 0x%08h after the first beat still shows the swap", data));
    require(data[20:16] == 5'd8, $sformatf("STATUS BLOCK_LOG2 %0d after the first beat, 8 written",
                                           data[20:16]));
    expect_bank(ADDR_BANK_ACTIVE, committed, "active after the swap");
    econst_of(committed, e_i, e_q);
    expect_read(ADDR_ECONST, 32'(e_i), '1, 1'b0, "(eI low)");
    expect_read(ADDR_ECONST + 12'd4, 32'(e_i >>> 32), '1, 1'b0, "(eI high)");
    expect_read(ADDR_ECONST + 12'd8, 32'(e_q), '1, 1'b0, "(eQ low)");
    expect_read(ADDR_ECONST + 12'd12, 32'(e_q >>> 32), '1, 1'b0, "(eQ high)");
    expect_read(ADDR_IRQ_STATUS, 32'h0000_0022, 32'h0000_0062, 1'b0, "(swap and overrange causes)");
    expect_read(ADDR_OVR_STICKY, 32'(1) << (S - 1), '1, 1'b0, "(sticky overrange)");
    expect_read(ADDR_COUNTERS + 12'(4 * COUNT_SWAPS), 32'd1, '1, 1'b0, "(swap count)");
    expect_read(ADDR_COUNTERS + 12'(4 * COUNT_OVERRANGE), 32'd1, '1, 1'b0, "(overrange count)");
    require(irq === 1'b1, "irq low with the swap and overrange causes enabled");

    // write one to clear
    expect_write(ADDR_IRQ_STATUS, 32'h0000_0002, 1'b0);
    expect_read(ADDR_IRQ_STATUS, 32'h0000_0020, 32'h0000_0062, 1'b0, "(swap cause cleared)");
    expect_write(ADDR_IRQ_STATUS, 32'hffff_ffff, 1'b0);
    expect_read(ADDR_IRQ_STATUS, 32'h0, '1, 1'b0, "(every cause cleared)");
    require(irq === 1'b0, "irq high with every cause cleared");
    expect_write(ADDR_OVR_STICKY, 32'hffff_ffff, 1'b0);
    expect_read(ADDR_OVR_STICKY, 32'h0, '1, 1'b0, "(sticky overrange cleared)");

    // counters clear
    expect_write(ADDR_CTRL, CTRL_MAGNITUDE | CTRL_CLEAR, 1'b0);
    for (int c = 0; c < NUM_COUNTERS; c++) begin
      expect_read(ADDR_COUNTERS + 12'(4 * c), 32'h0, '1, 1'b0, "(after CLEAR_COUNTERS)");
    end

    // one block of traffic
    use_noise(10);
    wait_results(1);
    wait_cycles(3);
    read_counter(COUNT_BLOCKS, count);
    require(count == 1, $sformatf("BLOCKS %0d after one block", count));
    read_counter(COUNT_DISABLED, count);
    require(count == 1, $sformatf("DISABLED %0d after one disabled block", count));
    read_reg(ADDR_VERDICT, data);
    require(data[0] && data[VERDICT_DONE] && !data[VERDICT_TAPS] && !data[VERDICT_OFFSETS],
            $sformatf("VERDICT 0x%08h of a disabled block", data));
    read_reg(ADDR_STAT_BLOCK + 12'd24, data);
    require(data[4:0] == 5'd8 && !data[8] && data[9],
            $sformatf("STAT info 0x%08h of a disabled block of 2^8 beats in magnitude mode", data));
    foreach (words[w]) begin
      if (words[w] >= ADDR_STAT_BLOCK && words[w] < ADDR_BANK_ACTIVE &&
          $urandom_range(3) == 0) begin
        read_reg(words[w], data);
      end
    end
  endtask

  // ==========================================================================
  // random
  // ==========================================================================

  int unsigned random_refused_owned;
  int unsigned random_commits;
  bit          random_stop;

  function automatic bit [11:0] random_mapped();
    bit [11:0] addr;
    do addr = 12'($urandom_range(4095)) & 12'hffc; while (reg_kind(addr) == REG_NONE);
    return addr;
  endfunction

  function automatic bit [11:0] random_unmapped();
    bit [11:0] addr;
    do addr = 12'($urandom); while (reg_kind(addr) != REG_NONE);
    return addr;
  endfunction

  task automatic random_access(int long_gap_pct = 3);
    apb_txn    txn;
    int        pick;
    bit [11:0] addr;
    bit [31:0] data;
    bit [3:0]  strb;
    bit        write;
    int        word;
    bit [31:0] status;

    pick  = $urandom_range(99);
    write = 1'b1;
    strb  = 4'hf;
    data  = $urandom;
    if (pick < 24) begin
      write = 1'b0;
      addr  = random_mapped();
    end else if (pick < 28) begin
      write = 1'b0;
      addr  = random_unmapped();
    end else if (pick < 38) begin
      addr       = ADDR_CTRL;
      data       = '0;
      data[0]    = $urandom_range(99) < 60;
      data[1]    = $urandom_range(99) < 70;
      data[8]    = $urandom_range(99) < 25;
      data[9]    = $urandom_range(99) < 10;
      data[10]   = $urandom_range(99) < 5;
      data[31:11] = ($urandom_range(3) == 0) ? 21'($urandom) : '0;
      if (data[8]) random_commits++;
    end else if (pick < 52) begin
      addr = ADDR_BANK_SHADOW + 12'(4 * $urandom_range(NF - 1));
      data = field_word(signed_random($urandom_range(C - 1, 2)));
    end else if (pick < 56) begin
      word = $urandom_range(3);
      addr = ADDR_CLAMP + 12'(4 * word);
      if ($urandom_range(2) != 0) data = field_word(longint'($signed(clamp_reset_word(word))));
      else if (word % 2 == 0) data = field_word(-longint'($urandom_range((1 << (C - 1)) - 1)));
      else data = field_word(longint'($urandom_range((1 << (C - 1)) - 1)));
    end else if (pick < 60) begin
      addr = ADDR_QUAL;
      data = 32'(signed_random(4) & 32'h7f) | (32'($urandom_range(4)) << 8) |
             (32'($urandom_range(6)) << 12) | (32'($urandom_range(30, 1)) << 16);
    end else if (pick < 62) begin
      addr = ADDR_CLIP_LIMIT;
      data = $urandom_range(64);
    end else if (pick < 68) begin
      addr = ($urandom_range(1) == 0) ? ADDR_GEAR_ACQ : ADDR_GEAR_TRK;
      addr = addr + 12'(4 * $urandom_range(6));
      word = int'(addr[4:0]) / 4;
      if (word == 0) data = gear_word0($urandom_range(10), $urandom_range(7), $urandom_range(12));
      else if (word >= 5) data = $urandom_range(32'h0002_0000);
      else data = $urandom;
    end else if (pick < 72) begin
      addr = ADDR_IRQ_ENABLE;
    end else if (pick < 77) begin
      addr = ($urandom_range(2) == 0) ? ADDR_OVR_STICKY : ADDR_IRQ_STATUS;
    end else if (pick < 83) begin
      do addr = random_mapped(); while (reg_kind(addr) != REG_RO);
    end else if (pick < 89) begin
      addr = random_mapped();
      if (addr == ADDR_CTRL) data[10:8] = '0;
      if (reg_kind(addr) == REG_RW && addr >= ADDR_GEAR_ACQ && addr < ADDR_COUNTERS &&
          addr[4:0] == 5'h0) begin
        data = gear_word0($urandom_range(10), $urandom_range(7), $urandom_range(12));
      end
      strb = 4'($urandom_range(14));
    end else if (pick < 93) begin
      addr = random_unmapped();
    end else begin
      write = 1'b0;
      addr  = ADDR_STATUS;
    end
    txn = new(write, addr, data, strb,
              ($urandom_range(99) < long_gap_pct) ? $urandom_range(60) : random_idle());
    apb_run(txn);
    if (write && txn.slverr && (reg_kind(addr) == REG_OWNED ||
                                (addr == ADDR_CTRL && data[8])) && strb == 4'hf) begin
      random_refused_owned++;
    end
  endtask

  task automatic test_random();
    longint cycles;
    longint stop_at;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 40_000;
    watchdog_limit = cycles + 50_000;
    test_setup(8);
    use_noise();
    stop_at = cycle + cycles;
    while (cycle < stop_at) random_access();
    $display("random: %0d APB transfers, %0d errors, %0d commits asked, %0d refused as owned",
             apb_completions, apb_errors_seen, random_commits, random_refused_owned);
    $display("random: %0d blocks, %0d windows aborted", results_done, windows_aborted);
    require(results_done > 0, "no block ended");
    if (cycles >= 20_000) begin
      require(random_refused_owned > 0, "no write met the engine owning the shadow bank");
      require(apb_errors_seen > 0, "no access ended with an error");
    end
  endtask

  // ==========================================================================
  // reset_mid
  // ==========================================================================

  task automatic background_traffic();
    random_stop = 1'b0;
    while (!random_stop) random_access(0);
  endtask

  task automatic check_reset_registers(string when);
    bit [11:0] addr_list [$];
    bit [31:0] value;
    addr_list = '{ADDR_CTRL, ADDR_IRQ_ENABLE, ADDR_IRQ_STATUS, ADDR_VERDICT, ADDR_METRIC, ADDR_QUAL,
                  ADDR_CLIP_LIMIT, ADDR_GEAR_ACQ, ADDR_GEAR_TRK + 12'd4, ADDR_GEAR_TRK + 12'd24,
                  ADDR_CLAMP, ADDR_CLAMP + 12'd12, ADDR_CLAMP_FORCE + 12'd4,
                  ADDR_COUNTERS + 12'(4 * COUNT_BLOCKS), ADDR_COUNTERS + 12'(4 * COUNT_SWAPS),
                  ADDR_COUNTERS + 12'(4 * COUNT_ABORTED), ADDR_STAT_BLOCK, ADDR_STAT_BLOCK + 12'd24,
                  ADDR_STAT_LAG + 12'(32 * (T - 1) + 28), ADDR_ECONST};
    for (int f = 0; f < NF; f += 1 + $urandom_range(2)) begin
      addr_list.push_back(ADDR_BANK_ACTIVE + 12'(4 * f));
      addr_list.push_back(ADDR_BANK_SHADOW + 12'(4 * f));
      addr_list.push_back(ADDR_BANK_GOOD + 12'(4 * f));
    end
    foreach (addr_list[a]) begin
      void'(reset_value(addr_list[a], value));
      expect_read(addr_list[a], value, '1, 1'b0, when);
    end
    compare_bank("active bank after reset", '0, s_active);
    compare_bank("shadow bank after reset", '0, s_shadow);
    compare_bank("last-good bank after reset", '0, s_good);
  endtask

  task automatic test_reset_mid();
    int     rounds;
    int     mode;
    longint release_cycle;
    apb_txn first;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 6;
    watchdog_limit = 20_000 * rounds + 20_000;
    for (int round = 0; round < rounds; round++) begin
      source = null;
      test_setup(8);
      expect_write(ADDR_CTRL, CTRL_ENABLE | (($urandom_range(1) == 0) ? CTRL_MAGNITUDE : 0), 1'b0);
      expect_write(ADDR_IRQ_ENABLE, 32'h7f, 1'b0);
      use_noise(20);
      noise_stream.ovr_max = 0;
      fork
        background_traffic();
      join_none
      mode = $urandom_range(2);
      case (mode)
        0: wait_cycles($urandom_range(3000, 200));
        1: begin
          // inside a block's sequence
          wait_results(1);
          while (pending_ends.size() == 0 || cycle <= pending_ends[0] + 1) @(negedge clk);
          wait_cycles($urandom_range(DONE_DELAY - 10));
        end
        default: begin
          // inside an access phase
          wait_cycles($urandom_range(2000, 300));
          while (!(psel === 1'b1 && penable === 1'b1)) @(negedge clk);
        end
      endcase
      random_stop = 1'b1;
      if (mode != 2) wait fork;
      note($sformatf("reset in round %0d (%s)", round,
                     (mode == 0) ? "anywhere" : (mode == 1) ? "in a sequence" : "in an access"));
      @(posedge clk);
      #(1 + $urandom_range(HALF_PERIOD * 2 - 3));
      rst_n = 1'b0;
      wait_cycles($urandom_range(4, 1));
      release_cycle = cycle;
      #2 rst_n = 1'b1;

      // a beat and an access in the first cycle after reset
      valid_after_reset = 1'b1;
      if (mode != 2) begin
        first = new(1'b0, ($urandom_range(1) == 0) ? ADDR_ID : ADDR_CTRL, '0, 4'h0, 0);
        if ($urandom_range(1) == 0) apb_at(first, release_cycle + 4);
        else apb_at(first, release_cycle + 5);
      end else begin
        wait fork;
      end
      wait_live();
      wait_cycles(2);
      valid_after_reset = 1'b0;
      require(live_since == release_cycle + 3,
              $sformatf("the block left reset before cycle %0d, rst_n rose after cycle %0d",
                        live_since, release_cycle));
      check_reset_registers($sformatf("(after reset in round %0d)", round));
    end
    wait_cycles(200);
  endtask

  // ==========================================================================
  // Banks loaded over APB
  // ==========================================================================

  // Called in the landing block's first cycle. The bank loads at the edge
  // that ends the next cycle and must hold until the next block's first beat
  // has entered R1.
  task automatic hold_bank(chg_iqc_bank_t expected, string what, output chg_iqc_bank_t after);
    int index;
    bit differs;
    index   = blk_index;
    differs = 1'b0;
    @(negedge clk);
    compare_bank($sformatf("%s once loaded", what), expected, u_dut.active);
    forever begin
      @(negedge clk);
      if (blk_index != index) break;
      checks[CHECK_SPEC]++;
      if (!differs && u_dut.active !== expected) begin
        differs = 1'b1;
        compare_bank($sformatf("%s inside its first block", what), expected, u_dut.active);
      end
    end
    compare_bank($sformatf("%s in the next block's first cycle", what), expected, u_dut.active);
    @(negedge clk);
    after = u_dut.active;
  endtask

  task automatic commit_round(chg_iqc_bank_t bank, string what);
    chg_iqc_bank_t after;
    wait_free();
    load_shadow(bank);
    expect_write(ADDR_CTRL, CTRL_COMMIT | CTRL_ENABLE | CTRL_MAGNITUDE, 1'b0, 4'hf, "(commit)");
    expect_bank(ADDR_BANK_GOOD, bank, {"last good after the commit of ", what});
    wait_block_start();
    expect_block_enabled(1'b1, {"in the landing block of ", what});
    hold_bank(bank, {"bank of ", what}, after);
    require(after !== bank, {"the first update after ", what, " did not land one block later"});
    expect_write(ADDR_CTRL, CTRL_MAGNITUDE, 1'b0);
  endtask

  task automatic test_fg_bank();
    int            rounds;
    chg_iqc_bank_t bank;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 3;
    watchdog_limit = 20_000 * rounds + 20_000;
    use_front_end(2, 0.25, 1'b0);
    test_setup(8);
    source = front_stream;
    wait_block_start();
    bank = '0;
    for (int round = 0; round < rounds; round++) begin
      // taps within 1/64, offsets within a quarter of their range
      bank = random_bank(C - 3, C - 5);
      commit_round(bank, $sformatf("the commit of round %0d", round));
      // the same taps with new offsets
      bank.d_i = C'(signed_random(C - 3));
      bank.d_q = C'(signed_random(C - 3));
      commit_round(bank, $sformatf("the offset commit of round %0d", round));
    end
  endtask

  // ==========================================================================
  // clamp
  // ==========================================================================

  function automatic bit bank_within(chg_iqc_bank_t bank, longint low[2], longint high[2]);
    longint value;
    for (int f = 0; f < NF; f++) begin
      value = longint'(bank_field(bank, f));
      if (value < low[field_class(f)] || value > high[field_class(f)]) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic test_clamp();
    longint        low [2];
    longint        high [2];
    longint        wide_low [2];
    longint        wide_high [2];
    chg_iqc_bank_t shadow;
    chg_iqc_bank_t committed;
    int            blocks;
    int            pinned;
    int            beyond;
    bit            stop;
    longint        outside;
    bit     [31:0] status;

    if (!$value$plusargs("blocks=%d", blocks)) blocks = 10;
    watchdog_limit = 2_000 * blocks * (1 << conv_block_log2()) / 256 + 40_000;
    use_front_end(2, 0.25, 1'b0);
    test_setup(conv_block_log2());

    // narrow clamps: offsets of 2 LSB, taps of 1/256
    low[CLASS_OFFSET]  = -(longint'(2) <<< F_D);
    high[CLASS_OFFSET] = (longint'(2) <<< F_D);
    low[CLASS_TAP]     = -(longint'(1) <<< (TF - 8));
    high[CLASS_TAP]    = (longint'(1) <<< (TF - 8)) - 1;
    wide_low[0]        = field_min();
    wide_low[1]        = field_min();
    wide_high[0]       = field_max();
    wide_high[1]       = field_max();

    // a commit over a staged minimum above its maximum is refused
    write_clamps(high, low);
    expect_write(ADDR_CTRL, CTRL_COMMIT | CTRL_MAGNITUDE, 1'b1, 4'hf, "(commit over inverted clamps)");
    read_status(status);
    require(!status[STATUS_SWAP_PENDING], "a refused commit left a swap pending");

    write_clamps(low, high);
    shadow    = random_bank(C - 2, C - 3);
    committed = bank_saturate(shadow, low, high);
    load_shadow(shadow);
    expect_write(ADDR_CTRL, CTRL_COMMIT | CTRL_ENABLE | CTRL_MAGNITUDE, 1'b0, 4'hf, "(commit)");
    expect_bank(ADDR_BANK_SHADOW, committed, "shadow saturated by the commit");
    expect_bank(ADDR_BANK_GOOD, committed, "last good after the commit");
    for (int cls = 0; cls < 2; cls++) begin
      expect_read(ADDR_CLAMP_FORCE + 12'(8 * cls), 32'(low[cls]), '1, 1'b0, "(clamp in force)");
      expect_read(ADDR_CLAMP_FORCE + 12'(8 * cls + 4), 32'(high[cls]), '1, 1'b0,
                  "(clamp in force)");
    end
    source = front_stream;

    // banks within the clamps at every clock
    wait_block_start();
    wait_cycles(1);
    compare_bank("active bank after the commit's swap", committed, u_dut.active);
    stop    = 1'b0;
    outside = 0;
    fork
      begin
        while (!stop) begin
          @(negedge clk);
          checks[CHECK_SPEC] += 3;
          if (!bank_within(u_dut.active, low, high) || !bank_within(u_dut.last_good, low, high) ||
              !bank_within(u_dut.shadow, low, high)) begin
            outside++;
            if (outside <= 3) report("a bank lies outside the clamps in force");
          end
        end
      end
    join_none
    wait_results(blocks);
    pinned = 0;
    for (int f = 0; f < NF; f++) begin
      if (longint'(bank_field(u_dut.active, f)) == low[field_class(f)] ||
          longint'(bank_field(u_dut.active, f)) == high[field_class(f)]) pinned++;
    end
    note($sformatf("%0d of %0d fields at a clamp", pinned, NF));
    require(pinned > 0, "no field reached a clamp, the test does not press against them");

    // wide clamps again
    expect_write(ADDR_CTRL, CTRL_MAGNITUDE, 1'b0);
    wait_free();
    stop = 1'b1;
    write_clamps(wide_low, wide_high);
    expect_write(ADDR_CTRL, CTRL_COMMIT | CTRL_ENABLE | CTRL_MAGNITUDE, 1'b0, 4'hf, "(commit)");
    for (int cls = 0; cls < 2; cls++) begin
      expect_read(ADDR_CLAMP_FORCE + 12'(8 * cls), 32'(wide_low[cls]), '1, 1'b0,
                  "(clamp in force)");
      expect_read(ADDR_CLAMP_FORCE + 12'(8 * cls + 4), 32'(wide_high[cls]), '1, 1'b0,
                  "(clamp in force)");
    end
    wait_results(blocks);
    beyond = 0;
    for (int f = 0; f < NF; f++) begin
      if (longint'(bank_field(u_dut.active, f)) < low[field_class(f)] ||
          longint'(bank_field(u_dut.active, f)) > high[field_class(f)]) beyond++;
    end
    note($sformatf("%0d of %0d fields beyond the old clamps", beyond, NF));
    require(beyond > 0, "no field left the old clamps once they were widened");
  endtask

  // ==========================================================================
  // measure
  // ==========================================================================

  // register writes, one beat a line, output beats, bank and counters
  bit measure_on;
  int measure_fd;

  always @(posedge clk) begin : measure_record
    if (measure_on && live && m_axis_tvalid === 1'b1) begin
      for (int s = 0; s < 2 * S; s++) begin
        logic signed [SLOT-1:0] value;
        value = m_axis_tdata[s * SLOT +: SLOT];
        if (s > 0) $fwrite(measure_fd, " ");
        $fwrite(measure_fd, "%0d", value);
      end
      $fwrite(measure_fd, "\n");
    end
  end

  task automatic test_measure();
    string      stim_path;
    string      out_path;
    string      regs_path;
    int         regs_fd;
    int         addr;
    int         data;
    file_source file;
    bit [31:0]  value;
    longint     lines;
    if (!$value$plusargs("stim_file=%s", stim_path)) begin
      report("measure: +stim_file is missing");
      return;
    end
    if (!$value$plusargs("out_file=%s", out_path)) begin
      report("measure: +out_file is missing");
      return;
    end
    watchdog_limit = 1_000_000_000;
    wait_live();
    if ($value$plusargs("regs_file=%s", regs_path)) begin
      regs_fd = $fopen(regs_path, "r");
      if (regs_fd == 0) begin
        report($sformatf("measure: cannot open %s", regs_path));
        return;
      end
      while ($fscanf(regs_fd, "%h %h", addr, data) == 2) begin
        bit err;
        reg_write(12'(addr), 32'(data), err);
        if (err) note($sformatf("measure: write 0x%03h <= 0x%08h ended with an error", addr, data));
      end
      $fclose(regs_fd);
    end
    measure_fd = $fopen(out_path, "w");
    if (measure_fd == 0) begin
      report($sformatf("measure: cannot open %s", out_path));
      return;
    end
    file = new(S, W, stim_path);
    slot_garbage = 1'b0;
    @(negedge clk);
    measure_on = 1'b1;
    source     = file;
    while (!file.done) @(negedge clk);
    source = null;
    wait_cycles(LATENCY + 2);
    measure_on = 1'b0;
    watchdog_limit = cycle + 100_000;
    for (int f = 0; f < NF; f++) begin
      read_reg(ADDR_BANK_ACTIVE + 12'(4 * f), value);
      $fwrite(measure_fd, "# BANK %0d %0d\n", f, $signed(value));
    end
    $fwrite(measure_fd, "# COUNTERS");
    for (int c = 0; c < NUM_COUNTERS; c++) begin
      read_reg(ADDR_COUNTERS + 12'(4 * c), value);
      $fwrite(measure_fd, " %0d", value);
    end
    $fwrite(measure_fd, "\n");
    $fclose(measure_fd);
    note($sformatf("measure: %0d stimulus lines", file.lines));
  endtask
