// ============================================================================
// tb_tests.svh : directed and random tests of chg_tiadc
// ============================================================================

// Included in the testbench module.

  adc_random noise;
  adc_queue  directed;

  // ==========================================================================
  // Common steps
  // ==========================================================================

  localparam logic [31:0] GEAR_WORD0_FIXED = 32'(UP_RUN_RESET) << 8;

  function automatic int signed_random(int bits);
    if (bits >= 31) return int'($urandom);
    return int'($urandom_range((1 << (bits + 1)) - 1)) - (1 << bits);
  endfunction

  // every field drawn within +-2^bits, limited to C bits
  function automatic chg_bank_t random_bank(int bits);
    chg_bank_t bank;
    int        value;
    for (int m = 0; m < L; m++) begin
      for (int f = 0; f < NUM_FIELDS; f++) begin
        value = (bits >= C - 1) ? signed_random(C - 1) : signed_random(bits);
        if (value > (1 << (C - 1)) - 1) value = (1 << (C - 1)) - 1;
        if (value < -(1 << (C - 1))) value = -(1 << (C - 1));
        bank[m] = coef_with(bank[m], f, C'(value));
      end
    end
    return bank;
  endfunction

  // Coefficients whose products fall exactly between two output codes, so the
  // half-to-even rounding is taken: K of half an output LSB ties every sample,
  // a quarter tap ties one sample in four.
  function automatic chg_bank_t tie_bank();
    chg_bank_t bank;
    int        half_k;
    int        quarter_tap;
    half_k      = 1 << (C - W + 3);
    quarter_tap = 1 << (C - 2);
    bank        = '0;
    for (int m = 0; m < L; m++) begin
      case ($urandom_range(3))
        0:       bank[m].k = C'(($urandom_range(1) == 0) ? half_k : -half_k);
        1:       bank[m].g = C'(quarter_tap);
        2:       bank[m].b = C'(($urandom_range(1) == 0) ? quarter_tap : -quarter_tap);
        default: begin
          bank[m].s = C'(($urandom_range(1) == 0) ? quarter_tap : -quarter_tap);
          bank[m].k = C'(half_k);
        end
      endcase
    end
    return bank;
  endfunction

  // low C bits carry the value, the bits above are ignored by the block
  function automatic bit [31:0] coef_word(logic signed [C-1:0] value);
    bit [31:0] word;
    word = sext_coef(value);
    if ($urandom_range(3) == 0) word[31:C] = (32 - C)'($urandom);
    return word;
  endfunction

  task automatic test_setup(int block_log2);
    noise    = new(L, W);
    directed = new(L, W, noise);
    adc_src  = directed;
    wait_out_of_reset();
    expect_write(ADDR_GEAR_ACQ, GEAR_WORD0_FIXED | 32'(block_log2), 1'b0);
    expect_write(ADDR_GEAR_TRK, GEAR_WORD0_FIXED | 32'(block_log2), 1'b0);
  endtask

  task automatic wait_block_log2(int block_log2);
    do wait_block_start(); while (blk_n != block_log2);
  endtask

  task automatic load_shadow(chg_bank_t bank, bit expected_err);
    apb_txn txns[$];
    apb_txn txn;
    for (int m = 0; m < L; m++) begin
      for (int f = 0; f < NUM_FIELDS; f++) begin
        txn = new(1'b1, bank_addr(ADDR_BANK_SHADOW, m, f), coef_word(coef_field(bank[m], f)),
                  4'hf, ($urandom_range(3) == 0) ? random_idle() : 0);
        txns.push_back(txn);
      end
    end
    apb_burst(txns);
    foreach (txns[i]) begin
      compare(CHECK_SPEC, $sformatf("pslverr of shadow %s", txns[i].image()),
              64'(expected_err), 64'(txns[i].slverr));
    end
  endtask

  task automatic expect_bank(bit [11:0] base, chg_bank_t expected, string what);
    apb_txn txns[$];
    apb_txn txn;
    for (int m = 0; m < L; m++) begin
      for (int f = 0; f < NUM_FIELDS; f++) begin
        txn = new(1'b0, bank_addr(base, m, f), '0, 4'h0, 0);
        txns.push_back(txn);
      end
    end
    apb_burst(txns);
    for (int m = 0; m < L; m++) begin
      for (int f = 0; f < NUM_FIELDS; f++) begin
        txn = txns[m * NUM_FIELDS + f];
        compare(CHECK_SPEC, $sformatf("%s lane %0d %s read", what, m, field_name(f)),
                64'(sext_coef(coef_field(expected[m], f))), 64'(txn.rdata), 1'b1);
        compare(CHECK_SPEC, $sformatf("%s lane %0d %s pslverr", what, m, field_name(f)),
                64'(0), 64'(txn.slverr));
      end
    end
  endtask

  task automatic status_read(output bit [31:0] status, output longint act);
    apb_txn txn;
    txn = new(1'b0, ADDR_STATUS, '0, 4'h0, 0);
    apb_run(txn);
    status = txn.rdata;
    act    = txn.act_edge();
  endtask

  // pending bits of a STATUS read whose acting edge was act, for a swap that
  // landed at edge landed
  function automatic void check_pending(bit [31:0] status, longint act, longint landed,
                                        bit commit);
    bit pending;
    pending = act <= landed;
    compare(CHECK_SPEC, $sformatf("STATUS SWAP_PENDING read at edge %0d, swap at %0d", act,
                                  landed), 64'(pending), 64'(status[STATUS_SWAP_PENDING]));
    compare(CHECK_SPEC, $sformatf("STATUS COMMIT_PENDING read at edge %0d, swap at %0d", act,
                                  landed), 64'(pending && commit),
            64'(status[STATUS_COMMIT_PENDING]));
    if (pending) compare(CHECK_SPEC, "STATUS ENGINE_OWNS while a swap is pending", 64'(1),
                         64'(status[STATUS_ENGINE_OWNS]));
  endfunction

  // swap point that a request acting at edge act lands at, asked no later
  // than the response, while act lies in the current block or just before it
  function automatic longint swap_point_after(longint act);
    if (act < blk_start + 2) return blk_start + 2;
    return blk_next + 2;
  endfunction

  // ==========================================================================
  // latency
  // ==========================================================================

  task automatic test_latency();
    int     rounds;
    int     values [];
    longint count_before;
    rounds = 24;
    void'($value$plusargs("rounds=%d", rounds));
    test_setup(ACQ_BLOCK_LOG2_RESET);
    directed.after = null;
    values = new[L];

    for (int round = 0; round < rounds; round++) begin
      directed.push_idle(LATENCY + 2 + $urandom_range(6));
      wait_cycles(directed.words.size() + 1);
      count_before = tvalid_count;
      for (int m = 0; m < L; m++) begin
        values[m] = ($urandom_range(3) == 0) ? (($urandom_range(1) == 0) ? noise.lowest() :
                                                noise.highest()) : signed_random(W - 2);
      end
      directed.push_samples(values, L'($urandom));
      directed.push_idle(2 * LATENCY);
      while (directed.words.size() > 0) @(negedge clk);
      wait_cycles(2);
      compare(CHECK_SPEC, "output words for one input word", 64'(1),
              64'(tvalid_count - count_before));
      compare(CHECK_SPEC, "latency in cycles", 64'(LATENCY),
              64'(last_tvalid_edge - last_taken_edge));
    end
    $display("latency: %0d isolated words, each seen %0d cycles after it was presented", rounds,
             last_tvalid_edge - last_taken_edge);

    // the reset bank passes every word unchanged
    directed.after = noise;
    noise.set_rough(25, 10, 20);
    wait_cycles(2000);
    require(ref_data_checks > 1000, "too few words checked against the reference filter");
  endtask

  // ==========================================================================
  // two_lanes
  // ==========================================================================

  // Impulses on one lane show which neighbor each outer tap takes. With two
  // lanes both outer samples of a lane are the other lane.
  task automatic test_two_lanes();
    chg_bank_t bank;
    int        values [];
    int        amplitude;
    test_setup(8);
    noise.set_rough(5, 2, 20);
    values    = new[L];
    amplitude = 1 << (W - 3);

    bank = random_bank(C - 3);
    load_shadow(bank, 1'b0);
    expect_write(ADDR_CTRL, CTRL_COMMIT, 1'b0);
    wait_swap_landed();
    expect_bank(ADDR_BANK_ACTIVE, ref_active, "active bank");

    for (int lane = 0; lane < L; lane++) begin
      foreach (values[m]) values[m] = 0;
      directed.push_samples(values);
      values[lane] = ($urandom_range(1) == 0) ? amplitude : -amplitude;
      directed.push_samples(values);
      values[lane] = 0;
      directed.push_samples(values);
      directed.push_samples(values);
    end
    for (int lane = 0; lane < L; lane++) begin
      foreach (values[m]) values[m] = (m == lane) ? noise.highest() : noise.lowest();
      directed.push_samples(values);
      directed.push_idle(1);
    end
    wait_cycles(4 * L + 2 * L + 3000);

    load_shadow(tie_bank(), 1'b0);
    expect_write(ADDR_CTRL, CTRL_COMMIT, 1'b0);
    wait_swap_landed();
    wait_cycles(1000);
    require(ref_swaps >= 2, "the loaded banks never landed");
    require(ref_data_checks > 2000, "too few words checked against the reference filter");
  endtask

  // ==========================================================================
  // fg_bank
  // ==========================================================================

  task automatic test_fg_bank();
    int        rounds;
    chg_bank_t bank;
    bit [31:0] status;
    longint    status_act;
    longint    commit_act;
    longint    landing;
    apb_txn    txn;
    rounds = 5;
    void'($value$plusargs("rounds=%d", rounds));
    test_setup(8);
    noise.set_rough(5, 2, 10);
    wait_block_log2(8);

    for (int round = 0; round < rounds; round++) begin
      case (round % 3)
        0:       bank = random_bank(C - 4);
        1:       bank = random_bank(C - 1);
        default: bank = tie_bank();
      endcase
      load_shadow(bank, 1'b0);
      expect_bank(ADDR_BANK_SHADOW, ref_shadow, "shadow bank after writes");
      wait_cycles($urandom_range(300));

      txn = new(1'b1, ADDR_CTRL, CTRL_COMMIT, 4'hf, 0);
      apb_run(txn);
      commit_act = txn.act_edge();
      compare(CHECK_SPEC, "pslverr of commit", 64'(0), 64'(txn.slverr));
      landing = swap_point_after(commit_act);
      status_read(status, status_act);
      wait_swap_landed();
      compare(CHECK_SPEC, "commit landing at the first swap point after it", 64'(landing),
              64'(ref_swap_edge));
      check_pending(status, status_act, landing, 1'b1);

      expect_bank(ADDR_BANK_ACTIVE, ref_active, "active bank after commit");
      expect_bank(ADDR_BANK_GOOD, ref_active, "last-good bank after commit");
      expect_bank(ADDR_BANK_SHADOW, ref_active, "shadow bank after commit");
      expect_read(ADDR_IRQ_STATUS, 32'h6, 32'h6);
      expect_write(ADDR_IRQ_STATUS, 32'h6, 1'b0);
      expect_read(ADDR_IRQ_STATUS, 32'h0, 32'h6);
      wait_cycles($urandom_range(400));
    end
    require(ref_swaps >= rounds, "fewer swaps landed than commits made");
    require(ref_data_checks > 1000, "too few words checked against the reference filter");
  endtask

  // ==========================================================================
  // commit_edges
  // ==========================================================================

  // Commits acting around a block start: on the last word of the previous
  // block, on the block start, between it and the swap point, on the swap
  // point itself (landing one block later), after it, and mid-block.
  task automatic test_commit_edges();
    int        offsets [$];
    int        offset;
    int        rounds;
    chg_bank_t bank;
    apb_txn    txn;
    longint    target;
    longint    landing;
    bit [31:0] status;
    longint    status_act;
    rounds  = 2;
    void'($value$plusargs("rounds=%d", rounds));
    offsets = {};
    for (int round = 0; round < rounds; round++) begin
      offsets = {offsets, -1, 0, 1, 2, 3, 100};
    end
    offsets.shuffle();
    test_setup(8);
    noise.set_rough(2, 1, 10);
    wait_block_log2(8);

    foreach (offsets[i]) begin
      offset = offsets[i];
      wait_block_start();
      bank = random_bank(C - 2);
      load_shadow(bank, 1'b0);
      if (offset == 100) begin
        target = edge_count + 4 + $urandom_range(40);
        while (seq_busy_at(target)) target++;
      end else begin
        target = blk_next + offset;
      end

      txn = new(1'b1, ADDR_CTRL, CTRL_COMMIT, 4'hf, 0);
      apb_at(txn, target);
      compare(CHECK_SPEC, $sformatf("pslverr of commit at block offset %0d", offset), 64'(0),
              64'(txn.slverr));
      landing = swap_point_after(txn.act_edge());

      // STATUS read acting on the landing edge still shows the swap pending
      if (landing - 2 > edge_count) begin
        txn = new(1'b0, ADDR_STATUS, '0, 4'h0, 0);
        apb_at(txn, landing);
        check_pending(txn.rdata, txn.act_edge(), landing, 1'b1);
        status_read(status, status_act);
        check_pending(status, status_act, landing, 1'b1);
      end
      wait_swap_landed();
      compare(CHECK_SPEC, $sformatf("landing edge of a commit at block offset %0d", offset),
              64'(landing), 64'(ref_swap_edge));
      expect_bank(ADDR_BANK_ACTIVE, ref_active, "active bank after commit");
    end
    require(ref_swaps >= offsets.size(), "fewer swaps landed than commits made");
    require(ref_data_checks > 1000, "too few words checked against the reference filter");
  endtask

  // ==========================================================================
  // r5_enable
  // ==========================================================================

  // Load, commit and enable in one block: the loaded bank runs through the
  // next block unchanged, and only that block's update may replace it.
  task automatic test_r5_enable();
    chg_bank_t bank;
    apb_txn    txns[$];
    apb_txn    txn;
    int        order;
    longint    block_end;
    longint    commit_act;
    longint    checks_before;
    int        rounds;
    rounds = 2;
    void'($value$plusargs("rounds=%d", rounds));
    test_setup(9);
    noise.set_clean();
    wait_block_log2(9);

    for (int round = 0; round < rounds; round++) begin
      wait_block_start();
      block_end = blk_next;
      bank      = random_bank(C - 4);
      load_shadow(bank, 1'b0);

      order = $urandom_range(2);
      txns  = {};
      case (order)
        0: begin
          txn = new(1'b1, ADDR_CTRL, CTRL_COMMIT, 4'hf, 0);
          txns.push_back(txn);
          txn = new(1'b1, ADDR_CTRL, CTRL_ENABLE, 4'hf, 0);
          txns.push_back(txn);
        end
        1: begin
          txn = new(1'b1, ADDR_CTRL, CTRL_ENABLE, 4'hf, 0);
          txns.push_back(txn);
          txn = new(1'b1, ADDR_CTRL, CTRL_ENABLE | CTRL_COMMIT, 4'hf, 0);
          txns.push_back(txn);
        end
        default: begin
          txn = new(1'b1, ADDR_CTRL, CTRL_ENABLE | CTRL_COMMIT, 4'hf, 0);
          txns.push_back(txn);
        end
      endcase
      txn = new(1'b1, bank_addr(ADDR_BANK_SHADOW, $urandom_range(L - 1), $urandom_range(3)),
                $urandom, 4'hf, 0);
      txns.push_back(txn);
      apb_burst(txns);
      for (int i = 0; i < txns.size() - 1; i++) begin
        compare(CHECK_SPEC, $sformatf("pslverr of %s (order %0d)", txns[i].image(), order),
                64'(0), 64'(txns[i].slverr));
        if (txns[i].wdata[8]) commit_act = txns[i].act_edge();
      end
      compare(CHECK_SPEC, "pslverr of a shadow write after the commit", 64'(1),
              64'(txns[txns.size() - 1].slverr));
      require(txns[txns.size() - 1].act_edge() < block_end,
              "load, commit and enable did not fit in one block");

      // the next block is enabled and filters with the loaded bank throughout
      wait_block_start();
      compare(CHECK_SPEC, "block after the enable began enabled", 64'(1), 64'(blk_enabled));
      checks_before = ref_data_checks;
      block_end     = blk_next;
      wait_cycles(4);
      expect_read(ADDR_STATUS, 32'h21, 32'h27);
      expect_bank(ADDR_BANK_ACTIVE, bank, "active bank in the enabled block");
      wait_edge(block_end + LATENCY + 2);
      compare(CHECK_SPEC, "words of the enabled block checked with the loaded bank",
              64'(1), 64'(ref_data_checks - checks_before >= (longint'(1) << 9) + GUARD_WORDS));
      expect_write(ADDR_CTRL, 32'h0, 1'b0);
      wait_cycles(2 * ((1 << 9) + GUARD_WORDS));

      // back to a known reference for the next round
      if (round + 1 < rounds) begin
        reset_pulse(2 + $urandom_range(4));
        test_setup(9);
        noise.set_clean();
        wait_block_log2(9);
      end
    end
  endtask

  // ==========================================================================
  // r5_disable
  // ==========================================================================

  // Adaptation is disabled while an update waits for its swap point: shadow
  // writes and commits are refused until the swap lands, accepted after.
  task automatic test_r5_disable();
    bit [31:0] status;
    longint    status_act;
    longint    landing;
    longint    give_up;
    bit        seen;
    apb_txn    txn;
    int        refused_writes;
    int        refused_commits;
    int        accepted_writes;
    int        accepted_commits;
    bit        done;
    test_setup(8);
    noise.set_clean();
    wait_block_log2(8);
    expect_write(ADDR_CTRL, CTRL_ENABLE, 1'b0);

    for (int attempt = 0; attempt < 6 && !done; attempt++) begin
      seen    = 1'b0;
      give_up = edge_count + 3 * ((1 << 8) + GUARD_WORDS);
      while (!seen && edge_count < give_up) begin
        status_read(status, status_act);
        seen = status[STATUS_SWAP_PENDING];
      end
      if (!seen) continue;
      landing = swap_point_after(status_act);

      txn = new(1'b1, ADDR_CTRL, 32'h0, 4'hf, 0);
      apb_run(txn);
      compare(CHECK_SPEC, "pslverr of clearing ENABLE with a swap pending", 64'(0),
              64'(txn.slverr));
      if (txn.act_edge() >= landing - 12) begin
        expect_write(ADDR_CTRL, CTRL_ENABLE, 1'b0);
        continue;
      end

      // refused up to and including the landing edge
      give_up = landing + 200;
      while (accepted_writes == 0 && accepted_commits == 0 && edge_count < give_up) begin
        txn = new(1'b1, bank_addr(ADDR_BANK_SHADOW, $urandom_range(L - 1), $urandom_range(3)),
                  $urandom, 4'hf, 0);
        apb_run(txn);
        compare(CHECK_SPEC, $sformatf("pslverr of a shadow write at edge %0d, swap at %0d",
                                      txn.act_edge(), landing),
                64'(txn.act_edge() <= landing), 64'(txn.slverr));
        if (txn.slverr) refused_writes++;
        else accepted_writes++;
        if (accepted_writes > 0) break;

        txn = new(1'b1, ADDR_CTRL, CTRL_COMMIT, 4'hf, 0);
        apb_run(txn);
        compare(CHECK_SPEC, $sformatf("pslverr of a commit at edge %0d, swap at %0d",
                                      txn.act_edge(), landing),
                64'(txn.act_edge() <= landing), 64'(txn.slverr));
        if (txn.slverr) refused_commits++;
        else accepted_commits++;
      end

      // the engine has let go, so a commit is taken and then blocks writes
      if (accepted_commits == 0) begin
        expect_write(ADDR_CTRL, CTRL_COMMIT, 1'b0);
        accepted_commits++;
      end
      txn = new(1'b1, bank_addr(ADDR_BANK_SHADOW, 0, FIELD_G), $urandom, 4'hf, 0);
      apb_run(txn);
      compare(CHECK_SPEC, "pslverr of a shadow write with a commit pending", 64'(1),
              64'(txn.slverr));
      status_read(status, status_act);
      compare(CHECK_SPEC, "STATUS COMMIT_PENDING after the commit", 64'(1),
              64'(status[STATUS_COMMIT_PENDING]));
      compare(CHECK_SPEC, "STATUS BLOCK_ENABLED after disabling", 64'(0),
              64'(status[STATUS_BLOCK_ENABLED]));
      done = 1'b1;
    end
    require(done, "no update swap was seen pending with adaptation enabled");
    require(refused_writes > 0, "no shadow write was refused while the swap was pending");
    require(accepted_writes + accepted_commits > 0, "nothing was accepted after the swap");
    wait_cycles(2 * ((1 << 8) + GUARD_WORDS));
  endtask

  // ==========================================================================
  // r13_clamp
  // ==========================================================================

  // Narrowed clamps take force at the commit's swap only, and every bank is
  // saturated to them there.
  task automatic test_r13_clamp();
    chg_bank_t  wide;
    chg_bank_t  expected;
    chg_clamp_t narrow;
    chg_clamp_t prior;
    apb_txn     txn;
    apb_txn     txns[$];
    int         bad_field;
    longint     commit_act;
    bit [31:0]  word;
    test_setup(8);
    noise.set_rough(5, 2, 20);
    wait_block_log2(8);

    wide = random_bank(C - 1);
    load_shadow(wide, 1'b0);
    expect_write(ADDR_CTRL, CTRL_COMMIT, 1'b0);
    wait_swap_landed();
    prior = ref_force;

    // staged clamps, narrower than the loaded values
    for (int f = 0; f < NUM_FIELDS; f++) begin
      narrow[f].min = C'(-int'($urandom_range(1, 1 << (C - 2))));
      narrow[f].max = C'($urandom_range(0, 1 << (C - 2)));
      expect_write(clamp_addr(ADDR_CLAMP, f, 1'b0), coef_word(narrow[f].min), 1'b0);
      expect_write(clamp_addr(ADDR_CLAMP, f, 1'b1), coef_word(narrow[f].max), 1'b0);
    end
    for (int f = 0; f < NUM_FIELDS; f++) begin
      expect_read(clamp_addr(ADDR_CLAMP, f, 1'b0), sext_coef(narrow[f].min));
      expect_read(clamp_addr(ADDR_CLAMP, f, 1'b1), sext_coef(narrow[f].max));
      expect_read(clamp_addr(ADDR_CLAMP_FORCE, f, 1'b0), sext_coef(prior[f].min));
      expect_read(clamp_addr(ADDR_CLAMP_FORCE, f, 1'b1), sext_coef(prior[f].max));
    end

    // a staged minimum above its maximum refuses the commit, settings kept
    bad_field = $urandom_range(NUM_FIELDS - 1);
    expect_write(clamp_addr(ADDR_CLAMP, bad_field, 1'b0), sext_coef(narrow[bad_field].max) + 1,
                 1'b0);
    expect_write(ADDR_CTRL, CTRL_COMMIT | CTRL_MAGNITUDE, 1'b1);
    expect_read(ADDR_CTRL, 32'h0);
    expect_read(ADDR_STATUS, 32'h0, 32'h6);
    expect_write(clamp_addr(ADDR_CLAMP, bad_field, 1'b0), coef_word(narrow[bad_field].min), 1'b0);

    // the commit, and a clamp write and CLAMP_FORCE read right behind it
    txns = {};
    txn  = new(1'b1, ADDR_CTRL, CTRL_COMMIT, 4'hf, $urandom_range(200));
    txns.push_back(txn);
    txn = new(1'b1, clamp_addr(ADDR_CLAMP, 0, 1'b1), sext_coef(narrow[0].max), 4'hf, 0);
    txns.push_back(txn);
    for (int f = 0; f < NUM_FIELDS; f++) begin
      txn = new(1'b0, clamp_addr(ADDR_CLAMP_FORCE, f, 1'b0), '0, 4'h0, 0);
      txns.push_back(txn);
    end
    apb_burst(txns);
    commit_act = txns[0].act_edge();
    compare(CHECK_SPEC, "pslverr of the clamp commit", 64'(0), 64'(txns[0].slverr));
    wait_swap_landed();
    compare(CHECK_SPEC, "pslverr of a clamp write with the commit pending",
            64'(txns[1].act_edge() <= ref_swap_edge), 64'(txns[1].slverr));
    for (int f = 0; f < NUM_FIELDS; f++) begin
      txn  = txns[2 + f];
      word = (txn.act_edge() <= ref_swap_edge) ? sext_coef(prior[f].min) :
             sext_coef(narrow[f].min);
      compare(CHECK_SPEC, $sformatf("CLAMP_FORCE %s min read at edge %0d, swap at %0d",
                                    field_name(f), txn.act_edge(), ref_swap_edge),
              64'(word), 64'(txn.rdata), 1'b1);
    end

    // clamps in force and every bank saturated to them
    for (int f = 0; f < NUM_FIELDS; f++) begin
      expect_read(clamp_addr(ADDR_CLAMP_FORCE, f, 1'b0), sext_coef(narrow[f].min));
      expect_read(clamp_addr(ADDR_CLAMP_FORCE, f, 1'b1), sext_coef(narrow[f].max));
    end
    expected = bank_saturate(wide, narrow);
    expect_bank(ADDR_BANK_ACTIVE, expected, "active bank after the clamp commit");
    expect_bank(ADDR_BANK_SHADOW, expected, "shadow bank after the clamp commit");
    expect_bank(ADDR_BANK_GOOD, expected, "last-good bank after the clamp commit");

    // software writes saturate to the new clamps
    load_shadow(random_bank(C - 1), 1'b0);
    expect_bank(ADDR_BANK_SHADOW, ref_shadow, "shadow bank written beyond the clamps");
    expect_write(ADDR_CTRL, CTRL_COMMIT, 1'b0);
    wait_swap_landed();
    wait_cycles((1 << 8) + GUARD_WORDS);
    require(ref_swaps >= 3, "fewer swaps landed than commits made");
  endtask

  // ==========================================================================
  // adapt
  // ==========================================================================

  task automatic set_bounds(bit [31:0] good, bit [31:0] revert);
    expect_write(ADDR_GEAR_ACQ + 12'h14, good, 1'b0);
    expect_write(ADDR_GEAR_ACQ + 12'h18, revert, 1'b0);
    expect_write(ADDR_GEAR_TRK + 12'h14, good, 1'b0);
    expect_write(ADDR_GEAR_TRK + 12'h18, revert, 1'b0);
  endtask

  task automatic read_counter(int index, output bit [31:0] value);
    bit err;
    reg_read(ADDR_COUNTERS + 12'(4 * index), value, err);
  endtask

  // Adaptation on clean noise from a skewed bank: every block good until the
  // gear changes, then every block bad until the guard reverts.
  task automatic test_adapt();
    int        rounds;
    bit [31:0] updates;
    bit [31:0] reverts;
    bit [31:0] status;
    bit [31:0] causes;
    bit [31:0] seen_causes;
    longint    status_act;
    rounds = 2;
    void'($value$plusargs("rounds=%d", rounds));
    test_setup(8);
    noise.set_clean();
    load_shadow(random_bank(C - 5), 1'b0);
    expect_write(ADDR_CTRL, CTRL_COMMIT, 1'b0);
    wait_swap_landed();
    expect_write(ADDR_GUARD, 32'd2 | (32'd6 << 8) | (32'd4 << 16), 1'b0);
    expect_write(ADDR_IRQ_ENABLE, 32'h1ff, 1'b0);
    wait_block_log2(8);

    for (int round = 0; round < rounds; round++) begin
      expect_write(ADDR_CTRL, CTRL_ENABLE | (($urandom_range(1) == 0) ? CTRL_MAGNITUDE : 0),
                   1'b0);
      set_bounds('1, '1);
      repeat (8) wait_block_start();
      status_read(status, status_act);
      read_counter(1, updates);
      if (updates >= 4) compare(CHECK_SPEC, "STATUS GEAR after ACQ_UPDATES good blocks", 64'(1),
                                64'(status[STATUS_GEAR]));
      expect_read(ADDR_VERDICT, 32'h800, 32'h800);
      reg_read(ADDR_IRQ_STATUS, causes, status[31]);
      seen_causes |= causes;
      expect_write(ADDR_IRQ_STATUS, causes, 1'b0);

      set_bounds('0, '0);
      repeat (6) wait_block_start();
      read_counter(2, reverts);
      reg_read(ADDR_IRQ_STATUS, causes, status[31]);
      seen_causes |= causes;
      expect_write(ADDR_IRQ_STATUS, causes, 1'b0);
      set_bounds(32'(L) << (C - 1), 32'(L) << (C + 2));
      repeat (3) wait_block_start();
    end
    expect_write(ADDR_CTRL, 32'h0, 1'b0);
    wait_cycles(2 * ((1 << 8) + GUARD_WORDS));
    $display("adapt: %0d updates, %0d reverts, causes seen 0x%03h", updates, reverts, seen_causes);
    require(updates > 0, "no block updated the bank");
    require(reverts > 0, "the guard never reverted");
    require(seen_causes[CAUSE_GEAR_CHANGE], "the gear never changed");
    require(seen_causes[CAUSE_SWAP], "no swap landed");
    require(irq_seen, "irq never rose");
  endtask

  // ==========================================================================
  // reset_mid
  // ==========================================================================

  task automatic check_after_reset();
    expect_read(ADDR_CTRL, 32'h0);
    expect_read(ADDR_GEAR_ACQ, GEAR_WORD0_FIXED | 32'(ACQ_BLOCK_LOG2_RESET));
    expect_read(bank_addr(ADDR_BANK_ACTIVE, L - 1, FIELD_B), 32'h0);
    expect_read(bank_addr(ADDR_BANK_GOOD, 0, FIELD_K), 32'h0);
    expect_read(clamp_addr(ADDR_CLAMP_FORCE, FIELD_S, 1'b1), (32'h1 << (C - 1)) - 1);
  endtask

  // Resets land in mid-traffic. After some of them an APB access and a
  // converter word are placed in the first cycle after reset, or a transfer
  // started during reset is left waiting for its end.
  task automatic test_reset_mid();
    int        rounds;
    int        variant;
    int        first_variant;
    int        values [];
    longint    release_edge;
    apb_txn    txn;
    apb_txn    done;
    bit [31:0] word;
    rounds = 4;
    void'($value$plusargs("rounds=%d", rounds));
    values        = new[L];
    first_variant = $urandom_range(2);
    test_setup(8);
    noise.set_rough(10, 5, 10);

    for (int round = 0; round < rounds; round++) begin
      load_shadow(random_bank(C - 3), 1'b0);
      expect_write(ADDR_CTRL, CTRL_COMMIT | (($urandom_range(1) == 0) ? CTRL_ENABLE : 0), 1'b0);
      wait_cycles(50 + $urandom_range(1500));
      variant = (round + first_variant) % 3;

      case (variant)
        0: begin
          reset_pulse(1 + $urandom_range(5));
          wait_out_of_reset();
        end
        1: begin
          @(posedge clk);
          #(1 + $urandom_range(HALF_PERIOD - 2));
          rst_n = 1'b0;
          wait_cycles(1 + $urandom_range(5));
          #2;
          rst_n        = 1'b1;
          release_edge = edge_count;
          directed.words.delete();
          foreach (values[m]) values[m] = signed_random(W - 1);
          directed.push_samples(values, L'($urandom));
          foreach (values[m]) values[m] = signed_random(W - 1);
          directed.push_samples(values, L'($urandom));
          @(negedge clk);
          txn = new(1'b0, ADDR_ID, '0, 4'h0, 0);
          apb_run(txn);
          wait_cycles(LATENCY + 2);
          compare(CHECK_SPEC, "block 0 start after the release", 64'(release_edge + 3),
                  64'(blk_start));
          compare(CHECK_SPEC, "acting edge of an access in the first cycle after reset",
                  64'(release_edge + 3), 64'(txn.act_edge()));
          compare(CHECK_SPEC, "ID read in the first cycle after reset", 64'(ID_VALUE),
                  64'(txn.rdata), 1'b1);
          compare(CHECK_SPEC, "first output word after reset", 64'(release_edge + 3 + LATENCY),
                  64'(first_tvalid_edge));
        end
        default: begin
          @(posedge clk);
          #(1 + $urandom_range(HALF_PERIOD - 2));
          rst_n = 1'b0;
          @(negedge clk);
          txn = new(1'b0, ADDR_GEAR_ACQ, '0, 4'h0, 0);
          apb_requests.put(txn);
          wait_cycles(3 + $urandom_range(4));
          #2;
          rst_n        = 1'b1;
          release_edge = edge_count;
          apb_responses.get(done);
          if (done != txn) report("APB responses came back out of order");
          compare(CHECK_SPEC, "acting edge of an access held through reset",
                  64'(release_edge + 3), 64'(txn.act_edge()));
          compare(CHECK_SPEC, "GEAR_ACQ read held through reset",
                  64'(GEAR_WORD0_FIXED | 32'(ACQ_BLOCK_LOG2_RESET)), 64'(txn.rdata), 1'b1);
        end
      endcase

      check_after_reset();
      expect_write(ADDR_GEAR_ACQ, GEAR_WORD0_FIXED | 32'd8, 1'b0);
      wait_cycles(200 + $urandom_range(400));
    end
    require(ref_data_checks > 1000, "too few words checked against the reference filter");
  endtask

  // ==========================================================================
  // regmap
  // ==========================================================================

  typedef struct {
    bit [11:0] addr;
    bit [31:0] value;
    bit [31:0] mask;
  } reg_image_t;

  task automatic expect_image(reg_image_t image[$], string what);
    apb_txn txns[$];
    apb_txn txn;
    foreach (image[i]) begin
      txn = new(1'b0, image[i].addr, '0, 4'h0, 0);
      txns.push_back(txn);
    end
    apb_burst(txns);
    foreach (image[i]) begin
      compare(CHECK_SPEC, $sformatf("%s 0x%03h", what, image[i].addr),
              64'(image[i].value & image[i].mask), 64'(txns[i].rdata & image[i].mask), 1'b1);
      compare(CHECK_SPEC, $sformatf("%s 0x%03h pslverr", what, image[i].addr), 64'(0),
              64'(txns[i].slverr));
    end
  endtask

  function automatic void add_image(ref reg_image_t image[$], input bit [11:0] addr,
                                    input bit [31:0] value, input bit [31:0] mask = '1);
    reg_image_t entry;
    entry.addr  = addr;
    entry.value = value;
    entry.mask  = mask;
    image.push_back(entry);
  endfunction

  function automatic bit [31:0] step_word(int q_min, int q_max, int q_init);
    return 32'(q_min) | (32'(q_max) << 8) | (32'(q_init) << 16);
  endfunction

  function automatic void reset_image(ref reg_image_t image[$]);
    bit [31:0] good_bound;
    bit [31:0] revert_bound;
    good_bound   = 32'(L) << (C - 1);
    revert_bound = 32'(L) << (C + 2);
    add_image(image, ADDR_ID, 32'h4348_4701);
    add_image(image, ADDR_CONFIG, 32'(L) | (32'(W) << 8) | (32'(C) << 16) | (32'd8 << 24));
    add_image(image, ADDR_CTRL, 32'h0);
    add_image(image, ADDR_STATUS, 32'd12 << 16);
    add_image(image, ADDR_IRQ_STATUS, 32'h0);
    add_image(image, ADDR_IRQ_ENABLE, 32'h0);
    add_image(image, ADDR_OVR_STICKY, 32'h0);
    add_image(image, ADDR_VERDICT, 32'h0);
    add_image(image, ADDR_METRIC, 32'h0);
    add_image(image, ADDR_QUAL, 32'd4 | (32'd6 << 8) | (32'd4 << 16) | (32'd2 << 24));
    add_image(image, ADDR_CLIP_LIMIT, 32'd16);
    add_image(image, ADDR_GUARD, 32'd4 | (32'd6 << 8) | (32'd64 << 16));
    add_image(image, ADDR_GEAR_ACQ, 32'd12 | (32'd3 << 8));
    add_image(image, ADDR_GEAR_TRK, 32'd16 | (32'd3 << 8));
    for (int f = 0; f < NUM_FIELDS; f++) begin
      add_image(image, ADDR_GEAR_ACQ + 12'(4 + 4 * f), step_word(0, 10, 6));
      add_image(image, ADDR_GEAR_TRK + 12'(4 + 4 * f), step_word(0, 0, 0));
    end
    add_image(image, ADDR_GEAR_ACQ + 12'h14, good_bound);
    add_image(image, ADDR_GEAR_ACQ + 12'h18, revert_bound);
    add_image(image, ADDR_GEAR_TRK + 12'h14, good_bound);
    add_image(image, ADDR_GEAR_TRK + 12'h18, revert_bound);
    for (int i = 0; i < NUM_COUNTERS; i++) add_image(image, ADDR_COUNTERS + 12'(4 * i), 32'h0);
    for (int f = 0; f < NUM_FIELDS; f++) begin
      add_image(image, clamp_addr(ADDR_CLAMP, f, 1'b0), -(32'h1 << (C - 1)));
      add_image(image, clamp_addr(ADDR_CLAMP, f, 1'b1), (32'h1 << (C - 1)) - 1);
      add_image(image, clamp_addr(ADDR_CLAMP_FORCE, f, 1'b0), -(32'h1 << (C - 1)));
      add_image(image, clamp_addr(ADDR_CLAMP_FORCE, f, 1'b1), (32'h1 << (C - 1)) - 1);
    end
    for (int i = 0; i < 7; i++) add_image(image, ADDR_STAT_GLOBAL + 12'(4 * i), 32'h0);
    for (int m = 0; m < L; m++) begin
      for (int i = 0; i < 10; i++) add_image(image, ADDR_STAT_LANE + 12'(64 * m + 4 * i), 32'h0);
      for (int f = 0; f < NUM_FIELDS; f++) begin
        add_image(image, bank_addr(ADDR_BANK_ACTIVE, m, f), 32'h0);
        add_image(image, bank_addr(ADDR_BANK_SHADOW, m, f), 32'h0);
        add_image(image, bank_addr(ADDR_BANK_GOOD, m, f), 32'h0);
      end
    end
  endfunction

  // read-write registers: address, implemented bits, checked bits
  function automatic void rw_image(ref reg_image_t image[$]);
    add_image(image, ADDR_IRQ_ENABLE, 32'h0000_01ff);
    // bits 7:6 of QUAL may carry LOW_POWER's sign, left to the model
    add_image(image, ADDR_QUAL, 32'h1f1f_1f3f, 32'hffff_ff3f);
    add_image(image, ADDR_CLIP_LIMIT, 32'h01ff_ffff);
    add_image(image, ADDR_GUARD, 32'hffff_1f0f);
    add_image(image, ADDR_GEAR_ACQ, 32'h001f_071f);
    add_image(image, ADDR_GEAR_TRK, 32'h001f_071f);
    for (int f = 0; f < NUM_FIELDS; f++) begin
      add_image(image, ADDR_GEAR_ACQ + 12'(4 + 4 * f), 32'h001f_1f1f);
      add_image(image, ADDR_GEAR_TRK + 12'(4 + 4 * f), 32'h001f_1f1f);
    end
    add_image(image, ADDR_GEAR_ACQ + 12'h14, 32'hffff_ffff);
    add_image(image, ADDR_GEAR_ACQ + 12'h18, 32'hffff_ffff);
    add_image(image, ADDR_GEAR_TRK + 12'h14, 32'hffff_ffff);
    add_image(image, ADDR_GEAR_TRK + 12'h18, 32'hffff_ffff);
  endfunction

  function automatic bit [31:0] legal_log2_word(bit [31:0] word);
    word[4:0] = 5'(BLOCK_LOG2_MIN + $urandom_range(4));
    return word;
  endfunction

  task automatic test_regmap();
    reg_image_t image[$];
    reg_image_t entry;
    apb_txn     txns[$];
    apb_txn     txn;
    bit [31:0]  data;
    bit [31:0]  word;
    bit [31:0]  prior;
    bit [11:0]  addr;
    bit [11:0]  unmapped[$];
    bit [L-1:0] ovr_mask;
    bit         err;
    int         values [];
    int         lane;

    noise    = new(L, W);
    directed = new(L, W, null);
    adc_src  = directed;
    values   = new[L];
    apb_idle_max = 0;
    wait_out_of_reset();

    // reset values
    reset_image(image);
    expect_image(image, "reset value of");

    // read-write registers
    apb_idle_max = 2;
    image = {};
    rw_image(image);
    foreach (image[i]) begin
      entry = image[i];
      word  = $urandom;
      if (entry.addr == ADDR_GEAR_ACQ || entry.addr == ADDR_GEAR_TRK) word = legal_log2_word(word);
      expect_write(entry.addr, word, 1'b0);
      expect_read(entry.addr, word & entry.value, entry.mask);
    end
    if (blk_next - edge_count > 100) begin
      word = $urandom & ~(CTRL_COMMIT | CTRL_CLEAR);
      expect_write(ADDR_CTRL, word, 1'b0);
      expect_read(ADDR_CTRL, word & 32'h3);
      expect_write(ADDR_CTRL, 32'h0, 1'b0);
    end
    for (int f = 0; f < NUM_FIELDS; f++) begin
      for (int upper = 0; upper < 2; upper++) begin
        word = $urandom;
        expect_write(clamp_addr(ADDR_CLAMP, f, upper[0]), word, 1'b0);
        expect_read(clamp_addr(ADDR_CLAMP, f, upper[0]), sext_coef(word[C-1:0]));
      end
    end
    for (int i = 0; i < 2 * L; i++) begin
      addr = bank_addr(ADDR_BANK_SHADOW, $urandom_range(L - 1), $urandom_range(3));
      word = $urandom;
      expect_write(addr, word, 1'b0);
      expect_read(addr, sext_coef(word[C-1:0]));
    end
    expect_write(ADDR_IRQ_ENABLE, 32'h0, 1'b0);
    expect_write(ADDR_GEAR_ACQ, GEAR_WORD0_FIXED | 32'd8, 1'b0);
    expect_write(ADDR_GEAR_TRK, GEAR_WORD0_FIXED | 32'd8, 1'b0);

    // read-only registers refuse writes and keep their value
    image = {};
    add_image(image, ADDR_ID, 32'h4348_4701);
    add_image(image, ADDR_CONFIG, 32'(L) | (32'(W) << 8) | (32'(C) << 16) | (32'd8 << 24));
    add_image(image, ADDR_STATUS, '0, '0);
    add_image(image, ADDR_VERDICT, '0, '0);
    add_image(image, ADDR_METRIC, '0, '0);
    for (int i = 0; i < NUM_COUNTERS; i++) add_image(image, ADDR_COUNTERS + 12'(4 * i), '0, '0);
    for (int i = 0; i < 8; i++) add_image(image, ADDR_CLAMP_FORCE + 12'(4 * i), '0, '0);
    for (int i = 0; i < 7; i++) add_image(image, ADDR_STAT_GLOBAL + 12'(4 * i), '0, '0);
    for (int i = 0; i < 10; i++) begin
      add_image(image, ADDR_STAT_LANE + 12'(64 * $urandom_range(L - 1) + 4 * i), '0, '0);
    end
    for (int f = 0; f < NUM_FIELDS; f++) begin
      add_image(image, bank_addr(ADDR_BANK_ACTIVE, $urandom_range(L - 1), f), '0, '0);
      add_image(image, bank_addr(ADDR_BANK_GOOD, $urandom_range(L - 1), f), '0, '0);
    end
    foreach (image[i]) begin
      reg_read(image[i].addr, prior, err);
      expect_write(image[i].addr, $urandom, 1'b1);
      if (image[i].mask != 0) expect_read(image[i].addr, image[i].value);
      else if ((image[i].addr >= ADDR_CLAMP_FORCE && image[i].addr < ADDR_STAT_GLOBAL) ||
               image[i].addr >= ADDR_BANK_ACTIVE) expect_read(image[i].addr, prior);
    end

    // unmapped addresses, lanes past L and unaligned addresses
    unmapped = {12'h030, 12'h034, 12'h038, 12'h03c, 12'h05c, 12'h07c, 12'h0b0, 12'h0b4, 12'h0b8,
                12'h0bc, 12'h11c, 12'h3fc, 12'hb00, 12'hffc};
    for (int i = 0; i < 6; i++) begin
      unmapped.push_back(12'h120 + 12'(4 * $urandom_range(183)));
      unmapped.push_back(12'hb00 + 12'(4 * $urandom_range(319)));
      unmapped.push_back(ADDR_STAT_LANE + 12'(64 * $urandom_range(L - 1) + 40 +
                                              4 * $urandom_range(5)));
      unmapped.push_back(12'(4 * $urandom_range(1023)) | 12'($urandom_range(1, 3)));
    end
    for (int m = L; m < MAX_LANES; m++) begin
      unmapped.push_back(ADDR_STAT_LANE + 12'(64 * m + 4 * $urandom_range(9)));
      unmapped.push_back(bank_addr(ADDR_BANK_ACTIVE, m, $urandom_range(3)));
      unmapped.push_back(bank_addr(ADDR_BANK_SHADOW, m, $urandom_range(3)));
      unmapped.push_back(bank_addr(ADDR_BANK_GOOD, m, $urandom_range(3)));
    end
    foreach (unmapped[i]) begin
      expect_read(unmapped[i], 32'h0, '1, 1'b1);
      expect_write(unmapped[i], $urandom, 1'b1);
    end

    // strobes other than 4'b1111 refuse a write, reads take any
    image = {};
    add_image(image, ADDR_IRQ_ENABLE, '0);
    add_image(image, ADDR_CLIP_LIMIT, '0);
    add_image(image, ADDR_GEAR_ACQ + 12'h14, '0);
    add_image(image, clamp_addr(ADDR_CLAMP, FIELD_G, 1'b1), '0);
    add_image(image, bank_addr(ADDR_BANK_SHADOW, L - 1, FIELD_S), '0);
    add_image(image, ADDR_CTRL, '0);
    foreach (image[i]) begin
      reg_read(image[i].addr, prior, err);
      expect_write(image[i].addr, (image[i].addr == ADDR_CTRL) ? CTRL_ENABLE : $urandom, 1'b1,
                   4'($urandom_range(14)));
      expect_read(image[i].addr, prior);
      txn = new(1'b0, image[i].addr, '0, 4'h0, 0);
      txn.strb = 4'($urandom_range(1, 15));
      apb_run(txn);
      compare(CHECK_SPEC, $sformatf("pslverr of a read with strobes %b", txn.strb), 64'(0),
              64'(txn.slverr));
      compare(CHECK_SPEC, $sformatf("read 0x%03h with strobes %b", txn.addr, txn.strb),
              64'(prior), 64'(txn.rdata), 1'b1);
    end

    // sticky overrange, stream gap and their W1C clears
    ovr_mask = L'($urandom_range(1, (1 << L) - 1));
    foreach (values[m]) values[m] = signed_random(W - 2);
    directed.push_samples(values, ovr_mask);
    directed.push_samples(values);
    directed.push_idle(2);
    directed.push_samples(values);
    directed.push_idle(4);
    wait_cycles(LATENCY + 12);
    expect_read(ADDR_OVR_STICKY, 32'(ovr_mask));
    expect_read(ADDR_IRQ_STATUS, 32'hc0, 32'h1c0);
    expect_read(ADDR_COUNTERS + 12'h28, 32'd2);
    lane = $urandom_range(L - 1);
    expect_write(ADDR_OVR_STICKY, 32'h1 << lane, 1'b0);
    expect_read(ADDR_OVR_STICKY, 32'(ovr_mask) & ~(32'h1 << lane));
    expect_write(ADDR_OVR_STICKY, 32'h0, 1'b0);
    expect_read(ADDR_OVR_STICKY, 32'(ovr_mask) & ~(32'h1 << lane));
    expect_write(ADDR_IRQ_STATUS, 32'h40, 1'b0);
    expect_read(ADDR_IRQ_STATUS, 32'h80, 32'hc0);

    // irq follows IRQ_ENABLE from the cycle after the write
    txn = new(1'b1, ADDR_IRQ_ENABLE, 32'h80, 4'hf, 0);
    apb_run(txn);
    compare(CHECK_SPEC, "irq in the cycle after enabling a set cause", 64'(1), 64'(s_irq));
    txn = new(1'b1, ADDR_IRQ_STATUS, 32'h80, 4'hf, 0);
    apb_run(txn);
    compare(CHECK_SPEC, "irq in the cycle after clearing its cause", 64'(0), 64'(s_irq));
    expect_write(ADDR_IRQ_ENABLE, 32'h0, 1'b0);

    // counter clear
    expect_write(ADDR_CTRL, CTRL_CLEAR, 1'b0);
    expect_read(ADDR_COUNTERS + 12'h28, 32'd0);
    expect_read(ADDR_CTRL, 32'h0);

    // traffic to the end of a few short blocks, for the model's sake
    directed.after = noise;
    noise.set_rough(10, 5, 10);
    wait_cycles(3 * ((1 << 8) + GUARD_WORDS));
  endtask

  // ==========================================================================
  // random
  // ==========================================================================

  function automatic bit [11:0] random_mapped_addr();
    case ($urandom_range(9))
      0:       return 12'(4 * $urandom_range(11));
      1:       return ADDR_GEAR_ACQ + 12'(4 * $urandom_range(6));
      2:       return ADDR_GEAR_TRK + 12'(4 * $urandom_range(6));
      3:       return ADDR_COUNTERS + 12'(4 * $urandom_range(NUM_COUNTERS - 1));
      4:       return ADDR_CLAMP + 12'(4 * $urandom_range(15));
      5:       return ADDR_STAT_GLOBAL + 12'(4 * $urandom_range(6));
      6:       return ADDR_STAT_LANE + 12'(64 * $urandom_range(L - 1) + 4 * $urandom_range(9));
      default: return bank_addr(ADDR_BANK_ACTIVE + 12'(256 * $urandom_range(2)),
                                $urandom_range(L - 1), $urandom_range(3));
    endcase
  endfunction

  // qualifier settings that let noise blocks through most of the time
  function automatic bit [31:0] qual_word();
    return 32'(6'(signed_random(2))) | (32'($urandom_range(5, 8)) << 8) |
           (32'($urandom_range(2, 5)) << 16) | (32'($urandom_range(0, 3)) << 24);
  endfunction

  // guard bounds near their reset values
  function automatic bit [31:0] bound_word();
    return (32'(L) << (C - 1)) << $urandom_range(6) >> $urandom_range(6);
  endfunction

  function automatic apb_txn random_txn(apb_mix mix);
    apb_txn      txn;
    int unsigned pick;
    bit [11:0]   addr;
    bit [31:0]   word;
    pick = $urandom_range(mix.total() - 1);
    txn  = new(1'b0, random_mapped_addr(), '0, 4'h0, $urandom_range(mix.idle_max));
    if (pick < mix.read_weight) begin
      if ($urandom_range(9) == 0) txn.addr = 12'($urandom);
      return txn;
    end
    pick -= mix.read_weight;
    txn.write = 1'b1;
    txn.strb  = 4'hf;
    txn.wdata = $urandom;

    if (pick < mix.setting_weight) begin
      case ($urandom_range(5))
        0: begin
          txn.addr = ADDR_QUAL;
          if ($urandom_range(3) != 0) txn.wdata = qual_word();
        end
        1: begin
          txn.addr  = ADDR_CLIP_LIMIT;
          txn.wdata = $urandom_range(64);
        end
        2: begin
          txn.addr  = ADDR_GUARD;
          txn.wdata = {16'($urandom_range(2, 12)), 16'($urandom)};
        end
        3, 4: begin
          txn.addr = ((pick % 2 == 0) ? ADDR_GEAR_ACQ : ADDR_GEAR_TRK) + 12'(4 * $urandom_range(6));
          if (txn.addr[4:0] == 5'h00) txn.wdata = legal_log2_word($urandom) & 32'hffff_fff9;
          if (txn.addr[4:0] >= 5'h14 && $urandom_range(3) != 0) txn.wdata = bound_word();
        end
        default: txn.addr = ADDR_IRQ_ENABLE;
      endcase
      return txn;
    end
    pick -= mix.setting_weight;

    if (pick < mix.shadow_weight) begin
      txn.addr  = bank_addr(ADDR_BANK_SHADOW, $urandom_range(L - 1), $urandom_range(3));
      txn.wdata = 32'(signed_random($urandom_range(2, C - 1)));
      return txn;
    end
    pick -= mix.shadow_weight;

    if (pick < mix.clamp_weight) begin
      addr      = ADDR_CLAMP + 12'(4 * $urandom_range(7));
      word      = 32'(signed_random(C - 1));
      // mostly wide clamps, so the engine keeps some room
      if ($urandom_range(3) != 0) word = addr[2] ? (32'h1 << (C - 1)) - 1 - $urandom_range(16) :
                                                   -(32'h1 << (C - 1)) + $urandom_range(16);
      txn.addr  = addr;
      txn.wdata = word;
      return txn;
    end
    pick -= mix.clamp_weight;

    if (pick < mix.control_weight) begin
      case ($urandom_range(4))
        0, 1: begin
          txn.addr  = ADDR_CTRL;
          txn.wdata = (($urandom_range(9) < 7) ? CTRL_ENABLE : 0) |
                      (($urandom_range(1) == 0) ? CTRL_MAGNITUDE : 0) |
                      (($urandom_range(2) == 0) ? CTRL_COMMIT : 0) |
                      (($urandom_range(199) == 0) ? CTRL_CLEAR : 0);
        end
        2: txn.addr = ADDR_IRQ_STATUS;
        3: txn.addr = ADDR_OVR_STICKY;
        default: begin
          txn.addr  = ADDR_IRQ_ENABLE;
          txn.wdata = $urandom_range(511);
        end
      endcase
      return txn;
    end

    // refused writes
    case ($urandom_range(2))
      0: txn.addr = 12'($urandom);
      1: txn.strb = 4'($urandom_range(14));
      default: txn.addr = random_mapped_addr() | 12'($urandom_range(1, 3));
    endcase
    return txn;
  endfunction

  task automatic test_random();
    longint    cycles;
    longint    stop;
    int        resets;
    int        burst_left;
    int        count;
    string     stim_file;
    apb_mix    mix;
    adc_file   file_source;
    apb_txn    txns[$];
    bit [31:0] counters [NUM_COUNTERS];
    bit        counter_err;
    cycles = 30000;
    void'($value$plusargs("cycles=%d", cycles));
    test_setup(8);
    noise.set_rough(15, 3, 10);
    noise.clean_pct = 50;
    if ($value$plusargs("stim_file=%s", stim_file)) begin
      file_source    = new(L, W, stim_file);
      directed.after = file_source;
    end
    expect_write(ADDR_GUARD, 32'd4 | (32'd6 << 8) | (32'($urandom_range(2, 12)) << 16), 1'b0);
    mix  = new();
    stop = edge_count + cycles;
    if (watchdog_limit < stop + 100_000) watchdog_limit = stop + 100_000;

    while (edge_count < stop) begin
      if (burst_left == 0) begin
        if (mix.randomize() == 0) report("random: APB mix could not be drawn");
        burst_left = mix.burst;
      end
      count = ($urandom_range(3) == 0) ? $urandom_range(2, 4) : 1;
      txns  = {};
      for (int i = 0; i < count; i++) begin
        txns.push_back(random_txn(mix));
        if (i > 0) txns[i].idle = 0;
      end
      apb_burst(txns);
      burst_left = (burst_left > count) ? burst_left - count : 0;

      // a few resets in mid-traffic
      if (resets < 2 && $urandom_range(1999) == 0) begin
        resets++;
        reset_pulse(1 + $urandom_range(6));
        wait_out_of_reset();
        expect_write(ADDR_GEAR_ACQ, GEAR_WORD0_FIXED | 32'd8, 1'b0);
        expect_write(ADDR_GEAR_TRK, GEAR_WORD0_FIXED | 32'd8, 1'b0);
      end
    end
    $display("random: %0d cycles, %0d resets, %0d stream knob draws", cycles, resets,
             noise.draws);
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      reg_read(ADDR_COUNTERS + 12'(4 * i), counters[i], counter_err);
    end
    $display("random: counters since the last clear %p", counters);
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  task automatic run_test(string name);
    case (name)
      "latency":      test_latency();
      "two_lanes":    test_two_lanes();
      "fg_bank":      test_fg_bank();
      "commit_edges": test_commit_edges();
      "r5_enable":    test_r5_enable();
      "r5_disable":   test_r5_disable();
      "r13_clamp":    test_r13_clamp();
      "reset_mid":    test_reset_mid();
      "regmap":       test_regmap();
      "random":       test_random();
      "adapt":        test_adapt();
      default:        report($sformatf("unknown test %s", name));
    endcase
  endtask
