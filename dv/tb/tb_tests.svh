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

      // The clear must act before the next block start samples ENABLE. At
      // sixteen lanes the swap is pending for little more than a dozen edges
      // before that start.
      if (txn.act_edge() >= landing - 4) begin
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
    expect_write(ADDR_GUARD, 32'd2 | (32'd4 << 16), 1'b0);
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
      set_bounds(32'(L) << (C + 1), 32'(L) << (C + 2));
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

  // Reset step bounds of the default build, (q_min, q_max, q_init) of K, G,
  // S and B. Other builds add C - 18 to every bound, 16-lane builds take 2
  // from the Q_MIN of S and add 3/0/0 (acquisition) and 4/3/3 (tracking) to
  // K, the 14-bit builds of two and four lanes take 2 from the tracking Q_MIN
  // of G and S, and every bound is limited to 0 to C - 2.
  localparam int RESET_STEP_ACQ [NUM_FIELDS][3] = '{'{2, 12, 8}, '{6, 11, 8}, '{6, 11, 7},
                                                    '{2, 11, 7}};
  localparam int RESET_STEP_TRK [NUM_FIELDS][3] = '{'{0, 2, 2}, '{2, 6, 6}, '{3, 6, 6},
                                                    '{0, 3, 3}};
  localparam int RESET_K_WIDE_ACQ [3] = '{3, 0, 0};
  localparam int RESET_K_WIDE_TRK [3] = '{4, 3, 3};

  function automatic bit [31:0] reset_step_word(bit tracking, int field);
    int bound [3];
    for (int i = 0; i < 3; i++) begin
      bound[i] = tracking ? RESET_STEP_TRK[field][i] : RESET_STEP_ACQ[field][i];
      bound[i] += C - 18;
      if (field == FIELD_S && i == 0 && L > 8) bound[i] -= 2;
      if (field == FIELD_K && L > 8) bound[i] += tracking ? RESET_K_WIDE_TRK[i] : RESET_K_WIDE_ACQ[i];
      if ((field == FIELD_G || field == FIELD_S) && tracking && i == 0 && W >= 14 && L <= 4)
        bound[i] -= 2;
      if (bound[i] < 0) bound[i] = 0;
      if (bound[i] > C - 2) bound[i] = C - 2;
    end
    return step_word(bound[0], bound[1], bound[2]);
  endfunction

  function automatic void reset_image(ref reg_image_t image[$]);
    bit [31:0] good_bound;
    bit [31:0] revert_bound;
    good_bound   = 32'(L) << (C + 1);
    revert_bound = 32'(L) << (C + 2);
    add_image(image, ADDR_ID, 32'h4348_4701);
    add_image(image, ADDR_CONFIG, 32'(L) | (32'(W) << 8) | (32'(C) << 16) | (32'd8 << 24));
    add_image(image, ADDR_CTRL, 32'h0);
    add_image(image, ADDR_STATUS, 32'd14 << 16);
    add_image(image, ADDR_IRQ_STATUS, 32'h0);
    add_image(image, ADDR_IRQ_ENABLE, 32'h0);
    add_image(image, ADDR_OVR_STICKY, 32'h0);
    add_image(image, ADDR_VERDICT, 32'h0);
    add_image(image, ADDR_METRIC, 32'h0);
    add_image(image, ADDR_QUAL, 32'd4 | (32'(18 - 2 * $clog2(L)) << 8) | (32'd4 << 16) | (32'd6 << 24));
    add_image(image, ADDR_CLIP_LIMIT, 32'd16);
    add_image(image, ADDR_GUARD, 32'd4 | (32'd64 << 16));
    add_image(image, ADDR_FREEZE, 32'h000a_040a);
    add_image(image, ADDR_GEAR_ACQ, 32'd14 | (32'd2 << 8));
    add_image(image, ADDR_GEAR_TRK, 32'd16 | (32'd3 << 8));
    for (int f = 0; f < NUM_FIELDS; f++) begin
      add_image(image, ADDR_GEAR_ACQ + 12'(4 + 4 * f), reset_step_word(1'b0, f));
      add_image(image, ADDR_GEAR_TRK + 12'(4 + 4 * f), reset_step_word(1'b1, f));
    end
    add_image(image, ADDR_GEAR_ACQ + 12'h14, good_bound);
    add_image(image, ADDR_GEAR_ACQ + 12'h18, revert_bound);
    add_image(image, ADDR_GEAR_TRK + 12'h14, good_bound);
    add_image(image, ADDR_GEAR_TRK + 12'h18, revert_bound);
    add_image(image, ADDR_GEAR_ACQ + 12'h1c, L == 16 ? 32'he000_e061 : 32'he0e0_e061);
    add_image(image, ADDR_GEAR_TRK + 12'h1c, 32'h0800_0302);
    for (int i = 0; i < NUM_COUNTERS; i++) add_image(image, ADDR_COUNTERS + 12'(4 * i), 32'h0);
    for (int f = 0; f < NUM_FIELDS; f++) begin
      add_image(image, clamp_addr(ADDR_CLAMP, f, 1'b0), -(32'h1 << (C - 1)));
      add_image(image, clamp_addr(ADDR_CLAMP, f, 1'b1), (32'h1 << (C - 1)) - 1);
      add_image(image, clamp_addr(ADDR_CLAMP_FORCE, f, 1'b0), -(32'h1 << (C - 1)));
      add_image(image, clamp_addr(ADDR_CLAMP_FORCE, f, 1'b1), (32'h1 << (C - 1)) - 1);
    end
    for (int i = 0; i < 7; i++) add_image(image, ADDR_STAT_GLOBAL + 12'(4 * i), 32'h0);
    for (int m = 0; m < L; m++) begin
      for (int i = 0; i < 12; i++) add_image(image, ADDR_STAT_LANE + 12'(64 * m + 4 * i), 32'h0);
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
    add_image(image, ADDR_GUARD, 32'hffff_000f);
    add_image(image, ADDR_FREEZE, 32'h001f_1f1f);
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
    add_image(image, ADDR_GEAR_ACQ + 12'h1c, 32'hffff_ffff);
    add_image(image, ADDR_GEAR_TRK + 12'h1c, 32'hffff_ffff);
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
    for (int i = 0; i < 12; i++) begin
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
    unmapped = {12'h034, 12'h038, 12'h03c, 12'h0b0, 12'h0b4, 12'h0b8, 12'h0bc, 12'h11c,
                12'h3fc, 12'hb00, 12'hffc};
    for (int i = 0; i < 6; i++) begin
      unmapped.push_back(12'h120 + 12'(4 * $urandom_range(183)));
      unmapped.push_back(12'hb00 + 12'(4 * $urandom_range(319)));
      unmapped.push_back(ADDR_STAT_LANE + 12'(64 * $urandom_range(L - 1) + 48 +
                                              4 * $urandom_range(3)));
      unmapped.push_back(12'(4 * $urandom_range(1023)) | 12'($urandom_range(1, 3)));
    end
    for (int m = L; m < MAX_LANES; m++) begin
      unmapped.push_back(ADDR_STAT_LANE + 12'(64 * m + 4 * $urandom_range(11)));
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
      1:       return ADDR_GEAR_ACQ + 12'(4 * $urandom_range(7));
      2:       return ADDR_GEAR_TRK + 12'(4 * $urandom_range(6));
      3:       return ADDR_COUNTERS + 12'(4 * $urandom_range(NUM_COUNTERS - 1));
      4:       return ADDR_CLAMP + 12'(4 * $urandom_range(15));
      5:       return ADDR_STAT_GLOBAL + 12'(4 * $urandom_range(6));
      6:       return ADDR_STAT_LANE + 12'(64 * $urandom_range(L - 1) + 4 * $urandom_range(11));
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
    expect_write(ADDR_GUARD, 32'd4 | (32'($urandom_range(2, 12)) << 16), 1'b0);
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
  // Signal tests, common steps
  // ==========================================================================

  localparam real FULL_SCALE = real'(longint'(1) << (W - 1));
  localparam int  KF         = k_frac(CFG);

  // VERDICT bits
  localparam int VERDICT_QUALIFIED = 6;
  localparam int VERDICT_GOOD      = 9;
  localparam int VERDICT_REVERT    = 10;
  localparam int VERDICT_VALID     = 11;

  localparam int STATUS_ARMED = 4;

  // counters
  localparam int COUNT_UPDATES        = 1;
  localparam int COUNT_REVERTS        = 2;
  localparam int COUNT_FRZ_CLIPPING   = 6;
  localparam int COUNT_FRZ_DEGENERATE = 7;
  localparam int COUNT_FRZ_COHERENT   = 8;
  localparam int COUNT_SAT_WORDS      = 11;

  localparam logic [11:0] ADDR_CLIP_COUNT = ADDR_STAT_GLOBAL + 12'h10;
  localparam logic [11:0] ADDR_SAT_COUNT  = ADDR_STAT_GLOBAL + 12'h14;
  localparam logic [11:0] ADDR_SNAP_INFO  = ADDR_STAT_GLOBAL + 12'h18;

  function automatic string reasons_image(bit [31:0] verdict);
    string text;
    string names [NUM_REASONS];
    names = '{"disabled", "aborted", "low power", "clipping", "degenerate", "coherent"};
    text  = verdict[VERDICT_QUALIFIED] ? "qualified" : "frozen:";
    for (int r = 0; r < NUM_REASONS; r++) if (verdict[r]) text = {text, " ", names[r]};
    if (verdict[VERDICT_GOOD]) text = {text, ", good"};
    if (verdict[VERDICT_REVERT]) text = {text, ", revert"};
    return text;
  endfunction

  function automatic bit [31:0] guard_word(int acq_updates);
    return 32'(qual_reset(CFG).revert_count) | (32'(acq_updates) << 16);
  endfunction

  function automatic bit [31:0] revert_bound_reset();
    return 32'(L) << (C + 2);
  endfunction

  function automatic real tap_value(logic signed [C-1:0] coef);
    return real'(coef) / real'(longint'(1) << TF);
  endfunction

  function automatic real k_value(logic signed [C-1:0] coef);
    return real'(coef) / real'(longint'(1) << KF);
  endfunction

  task automatic expect_true(bit condition, string what);
    compare(CHECK_SPEC, what, 64'(1), 64'(condition));
  endtask

  task automatic synth_setup(int block_log2);
    test_setup(block_log2);
    synth          = new(L, W);
    directed.after = synth;
  endtask

  // edge at which the block that started at start issues its decision
  function automatic longint decision_edge(longint start, int block_log2);
    return start + (longint'(1) << block_log2) + LATENCY - 1 + SNAP_DELAY + SEQ_LEN;
  endfunction

  task automatic read_value(bit [11:0] addr, output bit [31:0] value);
    bit err;
    reg_read(addr, value, err);
    compare(CHECK_SPEC, $sformatf("pslverr of read 0x%03h", addr), 64'(0), 64'(err));
  endtask

  // VERDICT of the current block, read once the block is decided
  task automatic block_verdict(output bit [31:0] verdict);
    longint decided;
    decided = decision_edge(blk_start, blk_n);
    while (edge_count < decided) @(negedge clk);
    read_value(ADDR_VERDICT, verdict);
    expect_true(verdict[VERDICT_VALID], "VERDICT VALID after a decision");
    if (trace) $display("cycle %0d: block %0d %s", edge_count, blk_index, reasons_image(verdict));
  endtask

  // the block of the given index, reporting one that went by unseen
  task automatic wait_block_index(int index);
    while (!blk_running || blk_index < index) @(negedge clk);
    if (blk_index != index) report($sformatf("test %s: block %0d went by unseen", test_name,
                                             index));
  endtask

  task automatic read_bank(bit [11:0] base, output chg_bank_t bank);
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
        txn     = txns[m * NUM_FIELDS + f];
        bank[m] = coef_with(bank[m], f, txn.rdata[C-1:0]);
        compare(CHECK_SPEC, $sformatf("pslverr of bank read 0x%03h", txn.addr), 64'(0),
                64'(txn.slverr));
      end
    end
  endtask

  task automatic commit_bank(chg_bank_t bank);
    load_shadow(bank, 1'b0);
    expect_write(ADDR_CTRL, CTRL_COMMIT, 1'b0);
    wait_swap_landed();
  endtask

  // Returns on the falling edge before the next block start, so a change of
  // the signal made now reaches the first word of the next block.
  task automatic wait_next_block_edge();
    wait_edge(blk_next - 1);
  endtask

  function automatic real field_mean(chg_bank_t bank, int field);
    real total;
    total = 0.0;
    for (int m = 0; m < L; m++) total += real'(coef_field(bank[m], field));
    return total / L;
  endfunction

  // ==========================================================================
  // tones
  // ==========================================================================

  // Tone of index k on the grid k*fs/(2*LANES). At k = 0 and k = LANES the
  // phase sets the level of every lane, so it is kept near the crest.
  function automatic void add_grid_tone(int k, real amplitude);
    real start_phase;
    if (k == 0 || k == L) start_phase = 1.5707963 + (2.0 * uniform() - 1.0);
    else start_phase = TWO_PI * uniform();
    synth.add_tone(real'(k) / (2.0 * L), amplitude, start_phase);
  endfunction

  // Kinds: k >= 0 a single tone on the grid, MIX_LOW_PAIR the tones at k = 1
  // and 2 of equal amplitude, MIX_DC_LOW a DC level with the tone at k = 1.
  localparam int MIX_LOW_PAIR = -1;
  localparam int MIX_DC_LOW   = -2;

  function automatic string tone_image(int kind);
    if (kind == MIX_LOW_PAIR) return $sformatf("tones at fs/%0d and fs/%0d", 2 * L, L);
    if (kind == MIX_DC_LOW) return $sformatf("DC with a tone at fs/%0d", 2 * L);
    return $sformatf("tone at %0d*fs/%0d", kind, 2 * L);
  endfunction

  function automatic void set_tone_kind(int kind);
    real amplitude;
    synth.clear();
    case (kind)
      MIX_LOW_PAIR: begin
        add_grid_tone(1, 0.4 * FULL_SCALE);
        add_grid_tone(2, 0.4 * FULL_SCALE);
      end
      MIX_DC_LOW: begin
        synth.dc = (($urandom_range(1) == 0) ? 0.4 : -0.4) * FULL_SCALE;
        add_grid_tone(1, 0.4 * FULL_SCALE);
      end
      default: begin
        amplitude = (0.5 + 0.3 * uniform()) * FULL_SCALE;
        add_grid_tone(kind, amplitude);
      end
    endcase
  endfunction

  // The next kind starts in the guard words, 64 words before its first
  // block. A change at the block start would reach the first window word
  // through the filter taps, and at two lanes that one word puts the block
  // outside the degenerate band.
  task automatic switch_tone_at(longint target, int kind);
    fork
      begin
        wait_edge(target);
        set_tone_kind(kind);
      end
    join_none
  endtask

  // Single tones at k*fs/(2*LANES) of both parities and the mixes of finding
  // R6, with adaptation enabled: every enabled block is frozen as degenerate
  // and the committed bank stays.
  task automatic test_tones();
    int        blocks;
    int        kinds [$];
    int        candidates [$];
    chg_bank_t bank;
    bit [31:0] verdict;
    bit [31:0] value;
    blocks     = 2;
    void'($value$plusargs("blocks=%d", blocks));
    candidates = {0, 1, 2, 3, L / 2, L - 1, L, MIX_LOW_PAIR, MIX_DC_LOW};
    foreach (candidates[i]) begin
      if (candidates[i] <= L && !(candidates[i] inside {kinds})) kinds.push_back(candidates[i]);
    end
    kinds.shuffle();
    synth_setup(9);
    wait_block_log2(9);
    bank = random_bank(C - 6);
    commit_bank(bank);
    expect_write(ADDR_IRQ_STATUS, 32'h1ff, 1'b0);
    expect_write(ADDR_CTRL, CTRL_CLEAR, 1'b0);

    wait_next_block_edge();
    set_tone_kind(kinds[0]);
    wait_block_start();
    expect_write(ADDR_CTRL, CTRL_ENABLE, 1'b0);

    foreach (kinds[i]) begin
      for (int b = 0; b < blocks; b++) begin
        wait_block_start();
        expect_true(blk_enabled, "block began enabled");
        if (b == blocks - 1 && i + 1 < kinds.size()) switch_tone_at(blk_next - 64, kinds[i + 1]);
        block_verdict(verdict);
        $display("tones: %s, block %0d: %s", tone_image(kinds[i]), blk_index,
                 reasons_image(verdict));
        compare(CHECK_SPEC, $sformatf("QUALIFIED for a %s", tone_image(kinds[i])), 64'(0),
                64'(verdict[VERDICT_QUALIFIED]));
        compare(CHECK_SPEC, $sformatf("degenerate reason for a %s", tone_image(kinds[i])),
                64'(1), 64'(verdict[REASON_DEGENERATE]));
      end
    end

    // nothing landed
    expect_bank(ADDR_BANK_ACTIVE, bank, "active bank after the tones");
    expect_bank(ADDR_BANK_SHADOW, bank, "shadow bank after the tones");
    expect_bank(ADDR_BANK_GOOD, bank, "last-good bank after the tones");
    expect_read(ADDR_COUNTERS + 12'(4 * COUNT_UPDATES), 32'h0);
    read_value(ADDR_COUNTERS + 12'(4 * COUNT_FRZ_DEGENERATE), value);
    expect_true(value >= 32'(kinds.size() * blocks), "FRZ_DEGENERATE counts every tone block");
    expect_read(ADDR_IRQ_STATUS, 32'h0, 32'h1 << CAUSE_SWAP);
    expect_write(ADDR_CTRL, 32'h0, 1'b0);
  endtask

  // ==========================================================================
  // dc_alias
  // ==========================================================================

  // A tone exactly at fs/LANES, a DC alias, 22 dB above white noise, with the
  // reset settings and adaptation enabled from reset. The lane means carry
  // all but 2^-6 of the block power, so every enabled block must be frozen
  // as degenerate and the reset bank must stay. The levels are -40 and -62
  // dBFS (+tone_db, +noise_db), which on a 14-bit build keeps the noise just
  // above the low-power threshold. A 12-bit build needs them 12 dB higher.
  task automatic test_dc_alias();
    int        blocks;
    real       tone_db;
    real       noise_db;
    chg_bank_t bank;
    bit [31:0] verdict;
    bit [31:0] value;
    blocks   = 4;
    tone_db  = -40.0;
    noise_db = -62.0;
    void'($value$plusargs("blocks=%d", blocks));
    void'($value$plusargs("tone_db=%f", tone_db));
    void'($value$plusargs("noise_db=%f", noise_db));

    // reset gears
    noise          = new(L, W);
    directed       = new(L, W, noise);
    adc_src        = directed;
    synth          = new(L, W);
    directed.after = synth;
    wait_out_of_reset();
    add_grid_tone(2, FULL_SCALE * 10.0 ** (tone_db / 20.0));
    synth.noise_rms = FULL_SCALE * $sqrt(0.5) * 10.0 ** (noise_db / 20.0);
    read_bank(ADDR_BANK_ACTIVE, bank);
    expect_write(ADDR_CTRL, CTRL_ENABLE, 1'b0);

    for (int b = 0; b < blocks; b++) begin
      wait_block_start();
      expect_true(blk_enabled, "block began enabled");
      block_verdict(verdict);
      $display("dc_alias: block %0d, n %0d: %s", blk_index, blk_n, reasons_image(verdict));
      compare(CHECK_SPEC, "QUALIFIED for a DC alias", 64'(0), 64'(verdict[VERDICT_QUALIFIED]));
      compare(CHECK_SPEC, "degenerate reason for a DC alias", 64'(1),
              64'(verdict[REASON_DEGENERATE]));
      compare(CHECK_SPEC, "low-power reason for a DC alias", 64'(0),
              64'(verdict[REASON_LOW_POWER]));
    end

    // nothing landed
    expect_bank(ADDR_BANK_ACTIVE, bank, "active bank after the DC alias");
    expect_bank(ADDR_BANK_SHADOW, bank, "shadow bank after the DC alias");
    expect_bank(ADDR_BANK_GOOD, bank, "last-good bank after the DC alias");
    expect_read(ADDR_COUNTERS + 12'(4 * COUNT_UPDATES), 32'h0);
    read_value(ADDR_COUNTERS + 12'(4 * COUNT_FRZ_DEGENERATE), value);
    expect_true(value >= 32'(blocks), "FRZ_DEGENERATE counts every enabled block");
    expect_write(ADDR_CTRL, 32'h0, 1'b0);
  endtask

  // ==========================================================================
  // s1_coherent
  // ==========================================================================

  // Finding S1: white noise of power 1 and a tone of power 0.1 at fs/16, no
  // mismatch. Every enabled block is frozen as coherent.
  task automatic test_s1_coherent();
    int        blocks;
    real       sigma;
    chg_bank_t held;
    bit [31:0] verdict;
    bit [31:0] value;
    blocks = 6;
    void'($value$plusargs("blocks=%d", blocks));
    sigma = FULL_SCALE / 8.0;
    synth_setup(10);
    wait_block_log2(10);
    expect_write(ADDR_CTRL, CTRL_CLEAR, 1'b0);

    wait_next_block_edge();
    synth.noise_rms = sigma;
    synth.add_tone(1.0 / 16.0, sigma * $sqrt(0.2), TWO_PI * uniform());
    wait_block_start();
    read_bank(ADDR_BANK_ACTIVE, held);
    expect_write(ADDR_CTRL, CTRL_ENABLE | (($urandom_range(1) == 0) ? CTRL_MAGNITUDE : 0), 1'b0);

    for (int b = 0; b < blocks; b++) begin
      wait_block_start();
      block_verdict(verdict);
      $display("s1_coherent: block %0d: %s", blk_index, reasons_image(verdict));
      compare(CHECK_SPEC, "QUALIFIED with a tone of power 0.1 at fs/16", 64'(0),
              64'(verdict[VERDICT_QUALIFIED]));
      compare(CHECK_SPEC, "coherent reason with a tone of power 0.1 at fs/16", 64'(1),
              64'(verdict[REASON_COHERENT]));
    end

    expect_bank(ADDR_BANK_ACTIVE, held, "active bank after the coherent blocks");
    expect_read(ADDR_COUNTERS + 12'(4 * COUNT_UPDATES), 32'h0);
    read_value(ADDR_COUNTERS + 12'(4 * COUNT_FRZ_COHERENT), value);
    expect_true(value >= 32'(blocks), "FRZ_COHERENT counts every enabled block");
    expect_write(ADDR_CTRL, 32'h0, 1'b0);
  endtask

  // ==========================================================================
  // clip_burst
  // ==========================================================================

  // Overrange bursts placed around the next block: inside its window, across
  // its start, across its window end and scattered. Only window words count.
  localparam int CLIP_INSIDE  = 0;
  localparam int CLIP_START   = 1;
  localparam int CLIP_END     = 2;
  localparam int CLIP_SCATTER = 3;
  localparam int CLIP_OUTSIDE = 4;

  function automatic void plan_overrange(longint take_edge);
    ovr_plan[take_edge] = MAX_LANES'($urandom_range(1, (1 << L) - 1));
  endfunction

  // returns the number of window words of the block at start that carry a bit
  function automatic int plan_clip_block(int kind, longint start, int block_log2, int limit);
    longint window;
    int     in_window;
    int     in_guard;
    longint first;
    longint spot;
    int     placed;
    window  = longint'(1) << block_log2;
    in_window  = limit + $urandom_range(1);
    in_guard = $urandom_range(1, 30);
    case (kind)
      CLIP_INSIDE: begin
        first = start + 4 + $urandom_range(int'(window) - in_window - 8);
        for (int i = 0; i < in_window; i++) plan_overrange(first + i);
      end
      CLIP_START: begin
        for (int i = 1; i <= in_guard; i++) plan_overrange(start - i);
        for (int i = 0; i < in_window; i++) plan_overrange(start + i);
      end
      CLIP_END: begin
        for (int i = 1; i <= in_window; i++) plan_overrange(start + window - i);
        for (int i = 0; i < in_guard; i++) plan_overrange(start + window + i);
      end
      CLIP_SCATTER: begin
        placed = 0;
        while (placed < in_window) begin
          spot = start + $urandom_range(int'(window) - 1);
          if (!ovr_plan.exists(spot)) begin
            plan_overrange(spot);
            placed++;
          end
        end
      end
      default: begin
        in_window = 0;
        for (int i = 1; i <= in_guard; i++) plan_overrange(start - i);
        for (int i = 0; i < in_guard; i++) plan_overrange(start + window + i);
      end
    endcase
    return in_window;
  endfunction

  function automatic string clip_image(int kind);
    case (kind)
      CLIP_INSIDE:  return "burst inside the window";
      CLIP_START:   return "burst across the block start";
      CLIP_END:     return "burst across the window end";
      CLIP_SCATTER: return "scattered words";
      default:      return "bursts in the guard words only";
    endcase
  endfunction

  task automatic test_clip_burst();
    int        rounds;
    int        limits [$];
    int        kind;
    int        planned_kind;
    int        planned_count;
    int        planned_limit;
    int        count;
    int        limit;
    int        clipped_blocks;
    bit        have_plan;
    int        planned_index;
    bit [31:0] verdict;
    bit [31:0] value;
    bit [31:0] counter_before;
    rounds = 12;
    void'($value$plusargs("rounds=%d", rounds));
    limits = {16, 0, 1, 5};
    synth_setup(9);
    synth.add_band(8, 0.01, 0.2, FULL_SCALE / 8.0, 0.02, 1 << 9);
    wait_block_log2(9);
    expect_write(ADDR_CTRL, CTRL_ENABLE, 1'b0);
    read_value(ADDR_COUNTERS + 12'(4 * COUNT_FRZ_CLIPPING), counter_before);
    limit = 16;
    wait_block_start();

    for (int round = 0; round <= rounds; round++) begin
      // the next block's bursts and limit, planned a block ahead
      if (round < rounds) begin
        planned_limit = limits[$urandom_range(limits.size() - 1)];
        planned_kind  = (round < 5) ? round : $urandom_range(CLIP_OUTSIDE);
        planned_count = plan_clip_block(planned_kind, blk_next, blk_n, planned_limit);
        planned_index = blk_index + 1;
      end

      block_verdict(verdict);
      read_value(ADDR_CLIP_COUNT, value);
      if (have_plan) begin
        $display("clip_burst: block %0d, %s, %0d window words, CLIP_LIMIT %0d: %s", blk_index,
                 clip_image(kind), count, limit, reasons_image(verdict));
        compare(CHECK_SPEC, $sformatf("CLIP_COUNT of a block with %s", clip_image(kind)),
                64'(count), 64'(value));
        compare(CHECK_SPEC, $sformatf("clipping reason, %0d words against CLIP_LIMIT %0d", count,
                                      limit), 64'(count > limit), 64'(verdict[REASON_CLIPPING]));
        compare(CHECK_SPEC, "reasons other than clipping", 64'(0),
                64'(verdict[NUM_REASONS-1:0] & ~(32'h1 << REASON_CLIPPING)));
        if (count > limit) clipped_blocks++;
      end else begin
        compare(CHECK_SPEC, "CLIP_COUNT of a block without overrange", 64'(0), 64'(value));
      end

      // The new limit acts after this block's sequence and before the next
      // one. The reads and the write can pass the next block start, because
      // at sixteen lanes the sequence ends a dozen edges before it.
      if (round < rounds) begin
        if (planned_limit != limit) expect_write(ADDR_CLIP_LIMIT, 32'(planned_limit), 1'b0);
        limit = planned_limit;
        kind  = planned_kind;
        count = planned_count;
      end
      have_plan = round < rounds;
      if (round < rounds) wait_block_index(planned_index);
    end

    read_value(ADDR_COUNTERS + 12'(4 * COUNT_FRZ_CLIPPING), value);
    compare(CHECK_SPEC, "FRZ_CLIPPING increments", 64'(clipped_blocks),
            64'(value - counter_before));
    require(clipped_blocks > 0 && clipped_blocks < rounds, "the rounds did not mix both outcomes");
    expect_write(ADDR_CTRL, 32'h0, 1'b0);
  endtask

  // ==========================================================================
  // r7_saturation
  // ==========================================================================

  // Finding R7: one lane's G at or near its upper clamp saturates the output
  // on a full-scale input without overrange bits. No block is frozen for
  // clipping, G comes down and the saturation count falls.
  task automatic test_r7_saturation();
    int                  blocks;
    int                  hot;
    bit                  narrow;
    logic signed [C-1:0] g_max;
    logic signed [C-1:0] g_start;
    chg_bank_t           bank;
    chg_bank_t           final_bank;
    bit [31:0]           verdict;
    bit [31:0]           value;
    bit [31:0]           sat_first;
    bit [31:0]           sat_last;
    blocks = 40;
    void'($value$plusargs("blocks=%d", blocks));
    synth_setup(10);
    synth.uniform_amp = FULL_SCALE;
    wait_block_log2(10);

    // Hot lane at the clamp in force. The other lanes sit as far below unity,
    // because in sign mode every lane steps by the same amount each block and
    // the lanes meet halfway between the hot lane and the rest.
    hot    = $urandom_range(L - 1);
    narrow = $urandom_range(1);
    g_max  = narrow ? C'(1 << (C - 3)) : C'((1 << (C - 1)) - 1);
    if (narrow) begin
      expect_write(clamp_addr(ADDR_CLAMP, FIELD_G, 1'b1), sext_coef(g_max), 1'b0);
    end
    g_start = g_max - C'($urandom_range(7));
    bank    = '0;
    for (int m = 0; m < L; m++) bank[m].g = (m == hot) ? g_start : -g_start;
    commit_bank(bank);
    expect_read(clamp_addr(ADDR_CLAMP_FORCE, FIELD_G, 1'b1), sext_coef(g_max));
    expect_write(ADDR_CTRL, CTRL_CLEAR, 1'b0);

    wait_block_start();
    block_verdict(verdict);
    read_value(ADDR_SAT_COUNT, sat_first);
    expect_read(ADDR_CLIP_COUNT, 32'h0);
    expect_write(ADDR_CTRL, CTRL_ENABLE, 1'b0);
    $display("r7_saturation: lane %0d G %0d (%s clamp), %0d saturated words in the first window",
             hot, g_start, narrow ? "narrowed" : "reset", sat_first);

    for (int b = 0; b < blocks; b++) begin
      wait_block_start();
      block_verdict(verdict);
      read_value(ADDR_SAT_COUNT, sat_last);
      expect_read(ADDR_CLIP_COUNT, 32'h0);
      if (trace || b % 4 == 0) $display("r7_saturation: block %0d, %0d saturated words: %s",
                                        blk_index, sat_last, reasons_image(verdict));
      compare(CHECK_SPEC, "clipping reason with a saturating bank", 64'(0),
              64'(verdict[REASON_CLIPPING]));
    end

    read_bank(ADDR_BANK_ACTIVE, final_bank);
    $display("r7_saturation: G of lane %0d went from %0d to %0d, saturated words %0d to %0d", hot,
             g_start, final_bank[hot].g, sat_first, sat_last);
    expect_true(sat_first > 0, "the bank saturates the output");
    expect_true(sat_last < sat_first, "the saturation count fell");
    expect_true(final_bank[hot].g < g_start - g_start / 8, "G of the hot lane came down");
    expect_read(ADDR_COUNTERS + 12'(4 * COUNT_FRZ_CLIPPING), 32'h0);
    read_value(ADDR_COUNTERS + 12'(4 * COUNT_SAT_WORDS), value);
    expect_true(value > 0, "SAT_WORDS counted the saturated words");
    read_value(ADDR_COUNTERS + 12'(4 * COUNT_UPDATES), value);
    expect_true(value > 0, "blocks updated the bank");
    expect_write(ADDR_CTRL, 32'h0, 1'b0);
  endtask

  // ==========================================================================
  // block_edges
  // ==========================================================================

  localparam int EDGE_MID = 1000;

  // an edge early in the current block, clear of its sequence
  function automatic longint mid_block_edge();
    longint target;
    target = edge_count + 4 + $urandom_range(60);
    while (seq_busy_at(target)) target++;
    return target;
  endfunction

  function automatic string offset_image(int offset);
    if (offset == EDGE_MID) return "mid-block";
    return $sformatf("%0d edges from the block start", offset);
  endfunction

  // shadow writes queued back to back from the given acting edge, each
  // expected refused when it acts from refused_from to refused_until
  task automatic shadow_writes_at(longint act, int count, longint refused_from,
                                  longint refused_until, output apb_txn txns[$]);
    apb_txn txn;
    txns = {};
    for (int i = 0; i < count; i++) begin
      txn = new(1'b1, bank_addr(ADDR_BANK_SHADOW, $urandom_range(L - 1), $urandom_range(3)),
                sext_coef(C'(signed_random(C - 3))), 4'hf, 0);
      txns.push_back(txn);
    end
    wait_edge(act - 2);
    apb_burst(txns);
    compare(CHECK_SPEC, "acting edge of the first shadow write", 64'(act),
            64'(txns[0].act_edge()));
    foreach (txns[i]) begin
      compare(CHECK_SPEC, $sformatf("pslverr of a shadow write at edge %0d, refused %0d to %0d",
                                    txns[i].act_edge(), refused_from, refused_until),
              64'(txns[i].act_edge() >= refused_from && txns[i].act_edge() <= refused_until),
              64'(txns[i].slverr));
    end
  endtask

  // BLOCK_LOG2 written one edge before a block start, on it, one edge after
  // it and mid-block: a write acting on the start edge is not seen by that
  // block. Each block's length is read in STATUS and SNAP_INFO and shown by
  // the landing edge of a commit. Then shadow writes on a block-start edge,
  // on a swap point and on the start edge of an enabled block.
  task automatic test_block_edges();
    int        offsets [$];
    int        offset;
    int        old_log2;
    int        new_log2;
    int        expected;
    int        rounds;
    int        lane;
    int        field;
    longint    target;
    longint    next_start;
    longint    landing;
    apb_txn    txn;
    apb_txn    txns[$];
    chg_bank_t bank;
    bit [31:0] value;
    bit [31:0] verdict;
    rounds = 1;
    void'($value$plusargs("rounds=%d", rounds));
    for (int round = 0; round < rounds; round++) offsets = {offsets, -1, 0, 1, EDGE_MID};
    offsets.shuffle();
    test_setup(8);
    noise.set_rough(2, 1, 10);
    wait_block_log2(8);

    // block length
    foreach (offsets[i]) begin
      offset = offsets[i];
      wait_block_start();
      old_log2   = blk_n;
      new_log2   = (old_log2 == 8) ? 9 : 8;
      next_start = blk_next;
      target     = (offset == EDGE_MID) ? mid_block_edge() : next_start + offset;
      txn = new(1'b1, ADDR_GEAR_ACQ, GEAR_WORD0_FIXED | 32'(new_log2), 4'hf, 0);
      apb_at(txn, target);
      compare(CHECK_SPEC, "pslverr of a BLOCK_LOG2 write", 64'(0), 64'(txn.slverr));
      expected = (target < next_start) ? new_log2 : old_log2;

      while (blk_start < next_start) @(negedge clk);
      read_value(ADDR_STATUS, value);
      compare(CHECK_SPEC, $sformatf("STATUS BLOCK_LOG2 after a write %s", offset_image(offset)),
              64'(expected), 64'(value[20:16]));

      load_shadow(random_bank(C - 3), 1'b0);
      txn = new(1'b1, ADDR_CTRL, CTRL_COMMIT, 4'hf, 0);
      apb_run(txn);
      compare(CHECK_SPEC, "pslverr of a commit", 64'(0), 64'(txn.slverr));
      landing = next_start + (longint'(1) << expected) + GUARD_WORDS + 2;
      block_verdict(verdict);
      read_value(ADDR_SNAP_INFO, value);
      compare(CHECK_SPEC, $sformatf("SNAP_INFO n after a write %s", offset_image(offset)),
              64'(expected), 64'(value[12:8]));

      // pending on the landing edge, landed three edges later
      txn = new(1'b0, ADDR_STATUS, '0, 4'h0, 0);
      apb_at(txn, landing);
      check_pending(txn.rdata, txn.act_edge(), landing, 1'b1);
      txns = {};
      txn  = new(1'b0, ADDR_STATUS, '0, 4'h0, 0);
      txns.push_back(txn);
      apb_burst(txns);
      check_pending(txn.rdata, txn.act_edge(), landing, 1'b1);
      compare(CHECK_SPEC, "STATUS BLOCK_LOG2 in the block after the write", 64'(new_log2),
              64'(txn.rdata[20:16]));
      expect_bank(ADDR_BANK_ACTIVE, ref_active, "active bank after the commit");
    end

    // shadow write on a block-start edge, nothing pending
    wait_block_start();
    shadow_writes_at(blk_next, 1, 1, 0, txns);
    lane  = int'(txns[0].addr - ADDR_BANK_SHADOW) / 16;
    field = (int'(txns[0].addr - ADDR_BANK_SHADOW) % 16) / 4;
    expect_read(txns[0].addr, sext_coef(saturate(longint'($signed(txns[0].wdata[C-1:0])),
                                                 ref_force[field])));

    // commit mid-block, then shadow writes on its swap point and after it
    wait_block_start();
    txn = new(1'b1, ADDR_CTRL, CTRL_COMMIT, 4'hf, 0);
    apb_at(txn, mid_block_edge());
    compare(CHECK_SPEC, "pslverr of a mid-block commit", 64'(0), 64'(txn.slverr));
    landing = blk_next + 2;
    shadow_writes_at(landing, 3, 0, landing, txns);
    compare(CHECK_SPEC, "landing edge of the mid-block commit", 64'(landing),
            64'(ref_swap_edge));

    // The engine owns the shadow from the start of an enabled block, so a
    // write acting on that start edge is still taken. A qualified block then
    // replaces it, because every update writes the whole shadow bank.
    noise.set_clean();
    wait_block_start();
    wait_block_start();
    expect_write(ADDR_CTRL, CTRL_ENABLE, 1'b0);
    next_start = blk_next;
    shadow_writes_at(next_start, 2, next_start + 1, blk_next + GUARD_WORDS, txns);
    expect_write(ADDR_CTRL, 32'h0, 1'b0);
    lane  = int'(txns[0].addr - ADDR_BANK_SHADOW) / 16;
    field = (int'(txns[0].addr - ADDR_BANK_SHADOW) % 16) / 4;
    block_verdict(verdict);
    read_value(txns[0].addr, value);
    read_bank(ADDR_BANK_ACTIVE, bank);
    $display("block_edges: enabled block %s, shadow lane %0d %s written 0x%08h, now 0x%08h",
             reasons_image(verdict), lane, field_name(field), txns[0].wdata, value);
    if (verdict[VERDICT_QUALIFIED]) begin
      expect_true(longint'($signed(value[C-1:0])) - longint'(coef_field(bank[lane], field)) <=
                  (longint'(1) << gear_reset(CFG, 1'b0).step[field].q_max) &&
                  longint'(coef_field(bank[lane], field)) - longint'($signed(value[C-1:0])) <=
                  (longint'(1) << gear_reset(CFG, 1'b0).step[field].q_max),
                  "shadow within one step of the active bank after a qualified block");
    end else begin
      compare(CHECK_SPEC, "shadow write kept by a frozen block",
              64'(sext_coef(saturate(longint'($signed(txns[0].wdata[C-1:0])), ref_force[field]))),
              64'(value), 1'b1);
    end
    wait_block_start();
    wait_block_start();
  endtask

  // ==========================================================================
  // gear_length
  // ==========================================================================

  // With ACQ_UPDATES small the gear changes to tracking, whose BLOCK_LOG2
  // differs from acquisition's. A tracking length written right after the
  // decision applies to the next block, one written on a block-start edge
  // only to the block after. A commit's return to acquisition brings the
  // acquisition length back from the following block.
  task automatic test_gear_length();
    int        acq_updates;
    int        updates;
    int        trk_log2;
    bit [31:0] verdict;
    bit [31:0] status;
    bit [31:0] value;
    apb_txn    txn;
    longint    landing;
    acq_updates = 2;
    void'($value$plusargs("acq_updates=%d", acq_updates));
    synth_setup(9);
    synth.add_band(8, 0.01, 0.2, FULL_SCALE / 8.0, 0.02);
    expect_write(ADDR_GEAR_TRK, GEAR_WORD0_FIXED | 32'd8, 1'b0);
    expect_write(ADDR_GUARD, guard_word(acq_updates), 1'b0);
    wait_block_log2(9);
    expect_write(ADDR_IRQ_STATUS, 32'h1ff, 1'b0);
    expect_write(ADDR_CTRL, CTRL_ENABLE, 1'b0);

    // acquisition up to the gear change
    for (int b = 0; b < 24 && updates < acq_updates; b++) begin
      wait_block_start();
      block_verdict(verdict);
      if (verdict[VERDICT_QUALIFIED] && !verdict[VERDICT_REVERT]) updates++;
      read_value(ADDR_STATUS, status);
      compare(CHECK_SPEC, $sformatf("STATUS GEAR after %0d of %0d updates", updates, acq_updates),
              64'(updates >= acq_updates), 64'(status[STATUS_GEAR]));
    end
    require(updates == acq_updates, "too few qualified blocks to change the gear");
    expect_read(ADDR_IRQ_STATUS, 32'h1 << CAUSE_GEAR_CHANGE, 32'h1 << CAUSE_GEAR_CHANGE);

    // tracking length written right after the deciding sequence
    trk_log2 = 10;
    expect_write(ADDR_GEAR_TRK, GEAR_WORD0_FIXED | 32'(trk_log2), 1'b0);
    require(edge_count < blk_next, "tracking length written too late for the next block");
    wait_block_start();
    read_value(ADDR_STATUS, status);
    compare(CHECK_SPEC, "STATUS GEAR of the first tracking block", 64'(1),
            64'(status[STATUS_GEAR]));
    compare(CHECK_SPEC, "STATUS BLOCK_LOG2 of the first tracking block", 64'(trk_log2),
            64'(status[20:16]));
    block_verdict(verdict);
    read_value(ADDR_SNAP_INFO, value);
    compare(CHECK_SPEC, "SNAP_INFO n of the first tracking block", 64'(trk_log2),
            64'(value[12:8]));

    // tracking length written on a block-start edge
    txn = new(1'b1, ADDR_GEAR_TRK, GEAR_WORD0_FIXED | 32'd8, 4'hf, 0);
    apb_at(txn, blk_next);
    read_value(ADDR_STATUS, status);
    compare(CHECK_SPEC, "STATUS BLOCK_LOG2 after a write on the start edge", 64'(trk_log2),
            64'(status[20:16]));
    wait_block_start();
    read_value(ADDR_STATUS, status);
    compare(CHECK_SPEC, "STATUS BLOCK_LOG2 one block after a write on the start edge", 64'(8),
            64'(status[20:16]));

    // disabled, then a commit returns the engine to acquisition
    expect_write(ADDR_CTRL, 32'h0, 1'b0);
    wait_block_start();
    wait_cycles(4);
    read_value(ADDR_STATUS, status);
    compare(CHECK_SPEC, "STATUS GEAR of a disabled block in tracking", 64'(1),
            64'(status[STATUS_GEAR]));
    expect_write(ADDR_IRQ_STATUS, 32'h1ff, 1'b0);
    txn = new(1'b1, ADDR_CTRL, CTRL_COMMIT, 4'hf, 0);
    apb_run(txn);
    compare(CHECK_SPEC, "pslverr of the commit in tracking", 64'(0), 64'(txn.slverr));
    landing = swap_point_after(txn.act_edge());
    while (edge_count < landing + 1) @(negedge clk);
    read_value(ADDR_STATUS, status);
    compare(CHECK_SPEC, "STATUS GEAR after the commit landed", 64'(0), 64'(status[STATUS_GEAR]));
    compare(CHECK_SPEC, "STATUS BLOCK_LOG2 of the block the commit landed in", 64'(8),
            64'(status[20:16]));
    expect_read(ADDR_IRQ_STATUS, 32'h1 << CAUSE_GEAR_CHANGE | 32'h1 << CAUSE_COMMIT_DONE,
                32'h1 << CAUSE_GEAR_CHANGE | 32'h1 << CAUSE_COMMIT_DONE);
    wait_block_start();
    read_value(ADDR_STATUS, status);
    compare(CHECK_SPEC, "STATUS BLOCK_LOG2 of the block after the commit", 64'(9),
            64'(status[20:16]));
  endtask

  // ==========================================================================
  // reset_converge
  // ==========================================================================

  // lane mismatch drawn within the given bounds, each at least 30% of them
  function automatic real draw_within(real bound);
    real magnitude;
    magnitude = bound * (0.3 + 0.7 * uniform());
    return ($urandom_range(1) == 0) ? magnitude : -magnitude;
  endfunction

  function automatic void draw_mismatch(real gain_bound, real offset_bound, real skew_bound);
    for (int m = 0; m < L; m++) begin
      synth.set_lane(m, 1.0 + draw_within(gain_bound), draw_within(offset_bound),
                     draw_within(skew_bound));
    end
  endfunction

  task automatic count_updates(int wanted, int block_limit, output int updates);
    bit [31:0] verdict;
    updates = 0;
    for (int b = 0; b < block_limit && updates < wanted; b++) begin
      wait_block_start();
      block_verdict(verdict);
      if (verdict[VERDICT_QUALIFIED] && !verdict[VERDICT_REVERT]) updates++;
    end
  endtask

  task automatic expect_reset_state(string what);
    chg_bank_t zero;
    zero = '0;
    expect_read(ADDR_VERDICT, 32'h0);
    expect_read(ADDR_METRIC, 32'h0);
    expect_read(ADDR_IRQ_STATUS, 32'h0);
    for (int i = 0; i < NUM_COUNTERS; i++) expect_read(ADDR_COUNTERS + 12'(4 * i), 32'h0);
    expect_bank(ADDR_BANK_ACTIVE, zero, {"active bank ", what});
    expect_bank(ADDR_BANK_SHADOW, zero, {"shadow bank ", what});
    expect_bank(ADDR_BANK_GOOD, zero, {"last-good bank ", what});
  endtask

  // Resets while the engine converges on mismatched lanes, inside the
  // per-block sequence and at a random point of a window. Each release has a
  // write acting in the first cycle after reset, on block 0's start edge, so
  // block 0 runs with the reset values.
  task automatic test_reset_converge();
    int        rounds;
    int        updates;
    bit        in_sequence;
    bit        enable_first;
    longint    target;
    longint    window_end;
    longint    release_edge;
    apb_txn    txn;
    chg_bank_t bank;
    bit [31:0] status;
    rounds = 2;
    void'($value$plusargs("rounds=%d", rounds));
    synth_setup(9);
    synth.add_band(8, 0.01, 0.15, FULL_SCALE / 8.0, 0.02, 1 << 9);
    draw_mismatch(0.01, 0.0025 * FULL_SCALE, 0.003);
    wait_block_log2(9);

    for (int round = 0; round < rounds; round++) begin
      expect_write(ADDR_CTRL, CTRL_ENABLE, 1'b0);
      count_updates(3, 20, updates);
      require(updates >= 3, "too few updates before the reset");
      read_bank(ADDR_BANK_ACTIVE, bank);
      require(bank != '0, "the engine never left the reset bank");

      // reset asserted in the cycle target
      wait_block_start();
      in_sequence = (round % 2 == 0);
      window_end  = blk_start + (longint'(1) << blk_n) + LATENCY - 1;
      target      = in_sequence ? window_end + SNAP_DELAY + 1 + $urandom_range(SEQ_LEN - 2) :
                                  blk_start + 8 + $urandom_range((1 << blk_n) - 16);
      wait_edge(target - 2);
      @(posedge clk);
      #(1 + $urandom_range(HALF_PERIOD - 2));
      if (in_sequence) compare(CHECK_SPEC, "per-block sequence running at the reset", 64'(1),
                               64'(chg_model_state(model, STATE_SEQ_BUSY)));
      rst_n = 1'b0;
      wait_cycles(1 + $urandom_range(4));
      #2;
      rst_n        = 1'b1;
      release_edge = edge_count;

      // write in the first cycle after reset
      enable_first = $urandom_range(1);
      @(negedge clk);
      txn = new(1'b1, enable_first ? ADDR_CTRL : ADDR_GEAR_ACQ,
                enable_first ? CTRL_ENABLE : (GEAR_WORD0_FIXED | 32'd9), 4'hf, 0);
      apb_run(txn);
      compare(CHECK_SPEC, "acting edge of a write in the first cycle after reset",
              64'(release_edge + 3), 64'(txn.act_edge()));
      compare(CHECK_SPEC, "pslverr of a write in the first cycle after reset", 64'(0),
              64'(txn.slverr));
      compare(CHECK_SPEC, "block 0 start after the release", 64'(release_edge + 3),
              64'(blk_start));
      read_value(ADDR_STATUS, status);
      compare(CHECK_SPEC, "STATUS of block 0", 64'(ACQ_BLOCK_LOG2_RESET << 16), 64'(status), 1'b1);
      expect_read(ADDR_CTRL, enable_first ? CTRL_ENABLE : 32'h0);
      expect_reset_state(in_sequence ? "after a reset in the sequence" :
                                       "after a reset in the window");
      compare(CHECK_SPEC, "first output word after reset", 64'(release_edge + 3 + LATENCY),
              64'(first_tvalid_edge));
      if (enable_first) expect_write(ADDR_GEAR_ACQ, GEAR_WORD0_FIXED | 32'd9, 1'b0);
      expect_write(ADDR_GEAR_TRK, GEAR_WORD0_FIXED | 32'd9, 1'b0);

      wait_block_start();
      read_value(ADDR_STATUS, status);
      compare(CHECK_SPEC, "STATUS BLOCK_LOG2 of block 1", 64'(9), 64'(status[20:16]));
      compare(CHECK_SPEC, "STATUS BLOCK_ENABLED of block 1", 64'(enable_first),
              64'(status[STATUS_BLOCK_ENABLED]));
      $display("reset_converge: reset %s at cycle %0d after %0d updates, released at %0d",
               in_sequence ? "in the sequence" : "in the window", target, updates, release_edge);
    end

    // convergence starts again from the reset bank
    expect_write(ADDR_CTRL, CTRL_ENABLE, 1'b0);
    count_updates(3, 20, updates);
    require(updates >= 3, "too few updates after the last reset");
    expect_write(ADDR_CTRL, 32'h0, 1'b0);
  endtask

  // ==========================================================================
  // r9_revert
  // ==========================================================================

  localparam int VERDICT_B_ALT_HOLD = 12;

  // Carries of the common-mode hold, followed through a read-back of the
  // active bank in every block. After an update the lane sum of each field
  // differs from its sum at reset by the field's carry, which lies in
  // -LANES/2 to LANES/2 - 1. B's alternating carry moves only in lag-3
  // blocks, by the alternating sum of B's changes. A good block keeps the
  // carries that its active bank was formed with and a revert loads them
  // with the last-good bank, so a revert that kept other carries shows as a
  // sum or an alternating carry out of range in a later update, unless the
  // two carries happen to agree.
  chg_bank_t hold_bank;
  chg_bank_t hold_good;
  longint    hold_base [NUM_FIELDS];
  longint    hold_alt;
  longint    hold_kept_alt;
  bit [31:0] hold_verdict;
  int        hold_index;
  int        hold_updates;
  int        hold_alt_updates;

  function automatic bit [31:0] good_bound_reset();
    return 32'(L) << (C + 1);
  endfunction

  function automatic longint lane_sum(chg_bank_t bank, int field, bit alternating);
    longint total;
    total = 0;
    for (int m = 0; m < L; m++) begin
      if (alternating && m % 2 == 1) total -= longint'(coef_field(bank[m], field));
      else total += longint'(coef_field(bank[m], field));
    end
    return total;
  endfunction

  function automatic bit carry_fits(longint carry);
    return carry >= -longint'(L / 2) && carry < longint'(L / 2);
  endfunction

  // reset bank in force, adaptation not yet enabled
  task automatic hold_start();
    read_bank(ADDR_BANK_ACTIVE, hold_bank);
    for (int f = 0; f < NUM_FIELDS; f++) hold_base[f] = lane_sum(hold_bank, f, 1'b0);
    hold_good        = hold_bank;
    hold_alt         = 0;
    hold_kept_alt    = 0;
    hold_verdict     = '0;
    hold_index       = blk_index;
    hold_updates     = 0;
    hold_alt_updates = 0;
  endtask

  // Start of the next block. GOOD of the previous block is held to the reset
  // GOOD_BOUND, and the bank its decision put in force to the carry rules.
  task automatic hold_enter();
    chg_bank_t bank;
    bit [31:0] metric;
    longint    carry;
    hold_index++;
    wait_block_index(hold_index);
    while (edge_count < blk_start + 3) @(negedge clk);
    read_value(ADDR_METRIC, metric);
    read_bank(ADDR_BANK_ACTIVE, bank);

    if (hold_verdict[VERDICT_QUALIFIED]) begin
      compare(CHECK_SPEC, $sformatf("GOOD of block %0d, metric 0x%0h, GOOD_BOUND 0x%0h",
                                    hold_index - 1, metric, good_bound_reset()),
              64'(metric <= good_bound_reset()), 64'(hold_verdict[VERDICT_GOOD]));
    end

    if (!hold_verdict[VERDICT_QUALIFIED]) begin
      require(bank == hold_bank, $sformatf("frozen block %0d changed the bank", hold_index - 1));
    end else if (hold_verdict[VERDICT_REVERT]) begin
      for (int m = 0; m < L; m++) begin
        for (int f = 0; f < NUM_FIELDS; f++) begin
          compare(CHECK_SPEC, $sformatf("lane %0d %s after the revert of block %0d", m,
                                        field_name(f), hold_index - 1),
                  64'(coef_field(hold_good[m], f)), 64'(coef_field(bank[m], f)));
        end
      end
      hold_alt = hold_kept_alt;
    end else begin
      if (hold_verdict[VERDICT_GOOD]) begin
        hold_good     = hold_bank;
        hold_kept_alt = hold_alt;
      end
      if (hold_verdict[VERDICT_B_ALT_HOLD]) begin
        hold_alt += lane_sum(bank, FIELD_B, 1'b1) - lane_sum(hold_bank, FIELD_B, 1'b1);
        hold_alt_updates++;
      end
      hold_updates++;
    end

    for (int f = 0; f < NUM_FIELDS; f++) begin
      carry = lane_sum(bank, f, 1'b0) - hold_base[f];
      compare(CHECK_SPEC, $sformatf("lane sum of %s after block %0d, %0d from reset",
                                    field_name(f), hold_index - 1, carry),
              64'(1), 64'(carry_fits(carry)));
    end
    compare(CHECK_SPEC, $sformatf("alternating carry of B after block %0d within LANES/2, %0d",
                                  hold_index - 1, hold_alt),
            64'(1), 64'(carry_fits(hold_alt)));
    hold_bank = bank;
  endtask

  task automatic hold_decide(output bit [31:0] verdict);
    block_verdict(verdict);
    hold_verdict = verdict;
  endtask

  task automatic hold_block(output bit [31:0] verdict);
    hold_enter();
    hold_decide(verdict);
  endtask

  // Armed by a good block, then a step of the lane gains makes REVERT_COUNT
  // blocks bad, the last of which reverts in the given gear. The step stays
  // for +revert_rounds reverts, each after REVERT_COUNT bad blocks, so that
  // the carries of the bad blocks' updates differ from the kept ones. After
  // a revert the gear follows acq_updates, the ACQ_UPDATES written.
  task automatic revert_in_gear(int gear, int acq_updates);
    int        revert_count;
    int        rounds;
    int        moved;
    bit        found;
    bit        last;
    bit [31:0] verdict;
    bit [31:0] status;
    bit [31:0] value;
    bit [31:0] updates_before;
    bit [31:0] reverts_before;
    chg_bank_t good_bank;
    chg_bank_t active_before;
    int        first;
    revert_count = int'(qual_reset(CFG).revert_count);
    rounds       = 3;
    void'($value$plusargs("revert_rounds=%d", rounds));

    // In tracking a good lag-3 block is awaited, because its own hold can
    // move the alternating carry away from the one it keeps.
    for (int b = 0; b < 32 && !found; b++) begin
      hold_block(verdict);
      found = verdict[VERDICT_GOOD] && (gear == 0 || L == 2 || verdict[VERDICT_B_ALT_HOLD]);
    end
    require(found, $sformatf("no good block in gear %0d", gear));

    // the step reaches the next block, whose decision is the first to see it
    wait_next_block_edge();
    for (int m = 0; m < L; m++) synth.set_lane(m, (m % 2 == 0) ? 1.25 : 0.75, 0.0, 0.0);
    first = blk_index + 1;
    read_value(ADDR_STATUS, status);
    compare(CHECK_SPEC, "STATUS ARMED after a good block", 64'(1), 64'(status[STATUS_ARMED]));
    compare(CHECK_SPEC, "STATUS GEAR before the step", 64'(gear), 64'(status[STATUS_GEAR]));
    read_value(ADDR_COUNTERS + 12'(4 * COUNT_UPDATES), updates_before);
    read_value(ADDR_COUNTERS + 12'(4 * COUNT_REVERTS), reverts_before);
    read_bank(ADDR_BANK_GOOD, good_bank);
    require(good_bank == hold_bank, "last-good bank differs from the good block's active bank");
    expect_write(ADDR_IRQ_STATUS, 32'h1ff, 1'b0);

    for (int round = 0; round < rounds; round++) begin
      for (int b = 1; b <= revert_count; b++) begin
        last = b == revert_count;
        hold_enter();
        if (b == 1 && round > 0) begin
          expect_bank(ADDR_BANK_SHADOW, good_bank, "shadow bank after the revert");
          expect_bank(ADDR_BANK_GOOD, good_bank, "last-good bank after the revert");
        end
        if (last) active_before = hold_bank;
        hold_decide(verdict);
        read_value(ADDR_METRIC, value);
        $display("r9_revert: gear %0d, round %0d, bad block %0d, metric %0d: %s", gear, round, b,
                 value, reasons_image(verdict));
        expect_true(value > revert_bound_reset(), "METRIC above REVERT_BOUND after the step");
        compare(CHECK_SPEC, "QUALIFIED after the step", 64'(1), 64'(verdict[VERDICT_QUALIFIED]));
        compare(CHECK_SPEC, "GOOD after the step", 64'(0), 64'(verdict[VERDICT_GOOD]));
        compare(CHECK_SPEC, $sformatf("REVERT on bad block %0d of %0d", b, revert_count),
                64'(last), 64'(verdict[VERDICT_REVERT]));
        read_value(ADDR_STATUS, status);
        compare(CHECK_SPEC, "STATUS BAD_RUN", 64'(last ? 0 : b), 64'(status[11:8]));
        compare(CHECK_SPEC, "STATUS ARMED", 64'(1), 64'(status[STATUS_ARMED]));
        compare(CHECK_SPEC, "STATUS GEAR",
                64'(last ? 0 : (round == 0 ? gear : int'(b >= acq_updates))),
                64'(status[STATUS_GEAR]));
      end
      require(active_before != good_bank, "the bad blocks never moved the bank");
      moved = 0;
      for (int m = 0; m < L; m++) begin
        for (int f = 0; f < NUM_FIELDS; f++) begin
          moved += int'(coef_field(active_before[m], f) != coef_field(good_bank[m], f));
        end
      end
      $display("r9_revert: gear %0d, round %0d, revert reloads %0d moved coefficients of %0d",
               gear, round, moved, NUM_FIELDS * L);
    end
    require(hold_index == first + rounds * revert_count - 1, "a bad block went by unchecked");

    // the reverted blocks count no update
    expect_read(ADDR_COUNTERS + 12'(4 * COUNT_UPDATES),
                updates_before + 32'(rounds * (revert_count - 1)));
    expect_read(ADDR_COUNTERS + 12'(4 * COUNT_REVERTS), reverts_before + 32'(rounds));
    expect_read(ADDR_IRQ_STATUS, (32'h1 << CAUSE_REVERT) | (32'(gear) << CAUSE_GEAR_CHANGE),
                (32'h1 << CAUSE_REVERT) | (32'h1 << CAUSE_GEAR_CHANGE));

    // The last revert's swap puts the last-good bank in force, every
    // coefficient of it checked on entry.
    hold_enter();
    expect_bank(ADDR_BANK_SHADOW, good_bank, "shadow bank after the revert");
    expect_bank(ADDR_BANK_GOOD, good_bank, "last-good bank after the revert");

    wait_next_block_edge();
    for (int m = 0; m < L; m++) synth.set_lane(m, 1.0, 0.0, 0.0);
    hold_decide(verdict);
  endtask

  // Finding R9 with the reset guard bounds: a revert in acquisition, then
  // one in tracking, then +after_blocks blocks of updates from the reverted
  // bank. The carries are held to their rules in every block.
  task automatic test_r9_revert();
    bit        tracking;
    int        after_blocks;
    int        updates;
    int        alt_updates;
    bit [31:0] verdict;
    bit [31:0] status;
    after_blocks = 8;
    void'($value$plusargs("after_blocks=%d", after_blocks));
    synth_setup(10);
    synth.add_band(8, 0.01, 0.15, FULL_SCALE / 8.0, 0.02, 1 << 10);
    expect_write(ADDR_GUARD, guard_word(1000), 1'b0);
    for (int g = 0; g < 2; g++) begin
      expect_read((g == 0 ? ADDR_GEAR_ACQ : ADDR_GEAR_TRK) + 12'h14, good_bound_reset());
      expect_read((g == 0 ? ADDR_GEAR_ACQ : ADDR_GEAR_TRK) + 12'h18, revert_bound_reset());
    end
    wait_block_log2(10);
    hold_start();
    expect_write(ADDR_CTRL, CTRL_ENABLE, 1'b0);
    revert_in_gear(0, 1000);

    expect_write(ADDR_GUARD, guard_word(3), 1'b0);
    for (int b = 0; b < 20 && !tracking; b++) begin
      hold_block(verdict);
      read_value(ADDR_STATUS, status);
      tracking = status[STATUS_GEAR];
    end
    require(tracking, "the gear never changed to tracking");
    revert_in_gear(1, 3);

    updates     = hold_updates;
    alt_updates = hold_alt_updates;
    for (int b = 0; b < after_blocks; b++) hold_block(verdict);
    hold_enter();
    require(hold_updates > updates, "no update after the revert in tracking");
    if (L > 2) require(hold_alt_updates > alt_updates, "no lag-3 update after the last revert");
    $display("r9_revert: %0d updates read back, %0d of them lag-3", hold_updates,
             hold_alt_updates);
    expect_write(ADDR_CTRL, 32'h0, 1'b0);
  endtask

  // ==========================================================================
  // loop, r2_gain and r8_offset
  // ==========================================================================

  // Closed loop on mismatched lanes through acquisition into tracking. The
  // interleaving error is measured on the stream before adaptation and over
  // the last tracking block. Patterns: mixed gain, offset and delay mismatch
  // on every lane (the bank must move each to the opposite sign), one lane's
  // gain off by +gain percent (finding R2), and the largest offsets of
  // opposite signs on two lanes (finding R8, no revert allowed).
  // Interleaving error of the recorded input words corrected by their
  // least-squares bank, rounded to field LSB, through the lane filter with
  // its output rounding. Returns 0 when the fit is singular.
  function automatic bit optimum_error(lane_record record, output real error, output real signal);
    bank_fit fit_of;
    lane_fit out_fit;
    longint  field [MAX_LANES][4];
    longint  rounded;
    longint  previous;
    longint  following;
    bit      saturated;
    fit_of = new(L);
    foreach (record.code[i]) fit_of.add(record.code[i], record.ideal[i]);
    if (!fit_of.solve_lanes()) return 1'b0;
    for (int m = 0; m < L; m++) begin
      for (int i = 0; i < 3; i++) field[m][i] = longint'(fit_of.solution[m][i] * real'(longint'(1) << TF));
      field[m][3] = longint'(fit_of.solution[m][3] * real'(longint'(1) << KF));
    end

    out_fit = new(L);
    for (int i = 1; i + 1 < record.code.size(); i++) begin
      for (int m = 0; m < L; m++) begin
        previous  = longint'((m == 0) ? record.code[i - 1][L - 1] : record.code[i][m - 1]);
        following = longint'((m == L - 1) ? record.code[i + 1][0] : record.code[i][m + 1]);
        filter_word(previous, longint'(record.code[i][m]), following, field[m][0], field[m][1],
                    field[m][2], field[m][3], rounded, saturated);
        out_fit.add(m, real'(rounded), record.ideal[i][m], record.slope[i][m]);
      end
    end
    error  = out_fit.error_power();
    signal = out_fit.power_x;
    return 1'b1;
  endfunction

  task automatic test_loop(string pattern);
    int        acq_blocks;
    int        trk_blocks;
    int        block_log2;
    int        hot;
    int        cold;
    int        gain_pct;
    int        blocks_run;
    int        reverts;
    int        qualified;
    bit        magnitude;
    bit        tracking;
    real       error_before;
    real       error_after;
    real       signal;
    real       target;
    real       seen;
    real       others;
    real       tolerance;
    real       lane_in [MAX_LANES];
    real       lane_mean;
    real       largest;
    real       coef_mean;
    real       level_db;
    real       rms;
    real       optimum;
    real       optimum_signal;
    real       before_db;
    real       after_db;
    real       optimum_db;
    int        expected_sign;
    int        field;
    bit [31:0] verdict;
    bit [31:0] status;
    bit [31:0] value;
    chg_bank_t bank;
    acq_blocks = 40;
    trk_blocks = 4;
    block_log2 = 10;
    gain_pct   = 1;
    rms        = FULL_SCALE / 8.0;
    level_db   = 20.0 * $log10(1.0 / 8.0);
    void'($value$plusargs("blocks=%d", acq_blocks));
    if ($value$plusargs("level=%f", level_db)) rms = FULL_SCALE * 10.0 ** (level_db / 20.0);
    void'($value$plusargs("trk_blocks=%d", trk_blocks));
    void'($value$plusargs("log2=%d", block_log2));
    void'($value$plusargs("magnitude=%d", magnitude));
    void'($value$plusargs("gain=%d", gain_pct));
    synth_setup(block_log2);
    synth.add_band(8, 0.01, 0.15, rms, 0.02, 1 << block_log2);
    hot  = $urandom_range(L - 1);
    cold = (hot + 1 + $urandom_range(L - 2)) % L;
    case (pattern)
      "r2_gain":   synth.set_lane(hot, 1.0 + gain_pct / 100.0, 0.0, 0.0);
      "r8_offset": begin
        synth.set_lane(hot, 1.0, 0.005 * FULL_SCALE, 0.0);
        synth.set_lane(cold, 1.0, -0.005 * FULL_SCALE, 0.0);
      end
      default:     draw_mismatch(0.01, 0.0025 * FULL_SCALE, 0.004);
    endcase
    fit = new(L);
    expect_write(ADDR_GUARD, guard_word(acq_blocks), 1'b0);
    wait_block_log2(block_log2);
    expect_write(ADDR_CTRL, CTRL_CLEAR, 1'b0);

    // uncorrected stream, and the same words through their least-squares bank
    wait_block_start();
    fit.clear();
    fit_on       = 1'b1;
    synth.record = new();
    wait_block_start();
    fit_on       = 1'b0;
    error_before = fit.error_power();
    signal       = fit.power_x;
    require(optimum_error(synth.record, optimum, optimum_signal),
            "least-squares fit of the input words is singular");
    synth.record = null;
    $display("loop: %s before adaptation:%s", pattern, fit.image());
    expect_write(ADDR_CTRL, CTRL_ENABLE | (magnitude ? CTRL_MAGNITUDE : 0), 1'b0);

    // acquisition up to the gear change, then tracking
    while (!tracking && blocks_run < 3 * acq_blocks) begin
      wait_block_start();
      block_verdict(verdict);
      blocks_run++;
      if (verdict[VERDICT_QUALIFIED]) qualified++;
      if (verdict[VERDICT_REVERT]) reverts++;
      read_value(ADDR_STATUS, status);
      tracking = status[STATUS_GEAR];
    end
    require(tracking, "the gear never changed to tracking");
    for (int b = 0; b < trk_blocks; b++) begin
      wait_block_start();
      if (b == trk_blocks - 1) begin
        wait_edge(blk_start + LATENCY);
        fit.clear();
        fit_on = 1'b1;
      end
      block_verdict(verdict);
      blocks_run++;
      if (verdict[VERDICT_QUALIFIED]) qualified++;
      if (verdict[VERDICT_REVERT]) reverts++;
      read_value(ADDR_STATUS, status);
      compare(CHECK_SPEC, "STATUS GEAR in tracking", 64'(1), 64'(status[STATUS_GEAR]));
    end
    wait_edge(blk_next + LATENCY - 1);
    fit_on      = 1'b0;
    error_after = fit.error_power();
    $display("loop: %s after %0d blocks (%0d qualified):%s", pattern, blocks_run, qualified,
             fit.image());
    before_db  = 10.0 * $log10(error_before / signal);
    after_db   = 10.0 * $log10(error_after / signal);
    optimum_db = 10.0 * $log10(optimum / optimum_signal);
    $display("loop: %s at %.2f dB of full scale rms, interleaving error %.1f dBc before, %.1f dBc after, least-squares bank %.1f dBc",
             pattern, level_db, before_db, after_db, optimum_db);

    // At 8 bits the output rounding leaves most of a 1% correction
    // undone, so the least-squares bank itself falls short of 20 dB.
    if (W == 8) begin
      expect_true(after_db <= optimum_db + 1.5,
                  "interleaving error within 1.5 dB of the least-squares bank's");
      if (optimum_db <= before_db - 20.0) begin
        expect_true(error_after * 100.0 < error_before, "interleaving error fell by 20 dB");
      end else begin
        $display("loop: no 20 dB check, the least-squares bank is only %.1f dB below the uncorrected error",
                 before_db - optimum_db);
      end
    end else begin
      expect_true(error_after * 100.0 < error_before, "interleaving error fell by 20 dB");
    end
    read_value(ADDR_COUNTERS + 12'(4 * COUNT_REVERTS), value);
    compare(CHECK_SPEC, "REVERTS counter", 64'(0), 64'(value));
    compare(CHECK_SPEC, "reverted blocks seen", 64'(0), 64'(reverts));
    read_bank(ADDR_BANK_ACTIVE, bank);
    for (int m = 0; m < L; m++) begin
      $display("loop: lane %0d K %.3f LSB, G %.4f%%, S %.4f%%, B %.4f%%", m, k_value(bank[m].k),
               100.0 * tap_value(bank[m].g), 100.0 * tap_value(bank[m].s),
               100.0 * tap_value(bank[m].b));
    end

    case (pattern)
      "r2_gain": begin
        others = 0.0;
        for (int m = 0; m < L; m++) if (m != hot) others += tap_value(bank[m].g) / (L - 1);
        seen      = tap_value(bank[hot].g) - others;
        target    = 1.0 / (1.0 + gain_pct / 100.0) - 1.0;
        tolerance = 0.001;
        $display("r2_gain: lane %0d at %0d%%, G %.4f%% against the other lanes, target %.4f%%",
                 hot, gain_pct, 100.0 * seen, 100.0 * target);
        expect_true(seen - target < tolerance && target - seen < tolerance,
                    "G of the mismatched lane within 0.1% of the target");
        for (int m = 0; m < L; m++) begin
          if (m == hot) continue;
          expect_true(tap_value(bank[m].g) - others < tolerance &&
                      others - tap_value(bank[m].g) < tolerance,
                      "G of a matched lane within 0.1% of the others");
        end
      end
      "r8_offset": begin
        coef_mean = field_mean(bank, FIELD_K);
        for (int m = 0; m < L; m++) begin
          target    = (m == hot) ? 0.005 * FULL_SCALE : (m == cold) ? -0.005 * FULL_SCALE : 0.0;
          seen      = (real'(bank[m].k) - coef_mean) / real'(longint'(1) << KF);
          tolerance = 0.1 + 0.1 * 0.005 * FULL_SCALE;
          if (m == hot || m == cold) begin
            $display("r8_offset: lane %0d K %.3f LSB against the mean, target %.3f LSB", m,
                     seen, target);
          end
          expect_true(seen - target < tolerance && target - seen < tolerance,
                      $sformatf("K of lane %0d within %.2f LSB of its offset", m, tolerance));
        end
      end
      default: begin
        // every field moves against the lanes' own mismatch
        for (int f = 0; f < 3; f++) begin
          field         = (f == 0) ? FIELD_K : (f == 1) ? FIELD_G : FIELD_S;
          expected_sign = (field == FIELD_K) ? 1 : -1;
          for (int m = 0; m < L; m++) begin
            lane_in[m] = (field == FIELD_K) ? synth.offset[m] :
                         (field == FIELD_G) ? synth.gain[m] : synth.skew[m];
          end
          lane_mean = 0.0;
          for (int m = 0; m < L; m++) lane_mean += lane_in[m] / L;
          largest = 0.0;
          for (int m = 0; m < L; m++) begin
            lane_in[m] -= lane_mean;
            if (lane_in[m] > largest) largest = lane_in[m];
            if (-lane_in[m] > largest) largest = -lane_in[m];
          end
          coef_mean = field_mean(bank, field);
          for (int m = 0; m < L; m++) begin
            if (lane_in[m] < 0.5 * largest && -lane_in[m] < 0.5 * largest) continue;
            seen = real'(coef_field(bank[m], field)) - coef_mean;
            compare(CHECK_SPEC, $sformatf("sign of %s of lane %0d against its mismatch %.5f",
                                          field_name(field), m, lane_in[m]),
                    64'(expected_sign * ((lane_in[m] > 0.0) ? 1 : -1)),
                    64'((seen > 0.0) ? 1 : -1));
          end
        end
      end
    endcase
    expect_write(ADDR_CTRL, 32'h0, 1'b0);
  endtask

  // ==========================================================================
  // measure
  // ==========================================================================

  // VERDICT of every block decided while the last quarter of the words is
  // recorded. A good block there shows that the last-good bank follows the
  // active bank in steady state.
  int measure_decided;
  int measure_qualified;
  int measure_good;
  bit measure_counted;

  task automatic count_good(longint count);
    bit [31:0] verdict;
    while (record_left > 0) begin
      wait_block_start();
      block_verdict(verdict);
      if (record_left > 0 && record_left <= count / 4) begin
        measure_decided++;
        measure_qualified += int'(verdict[VERDICT_QUALIFIED]);
        measure_good      += int'(verdict[VERDICT_GOOD]);
      end
    end
    measure_counted = 1'b1;
  endtask

  // The lane file is attached only once the enable write has completed, with
  // idle words before it, so line i of the output record is the correction of
  // file word i (modulo the file length, as the file rewinds). +magnitude=1
  // sets MAGNITUDE in the same write as the enable.
  task automatic test_measure();
    longint  count;
    string   stim_file;
    string   out_file;
    adc_file file_source;
    bit      magnitude;
    count = 1 << 16;
    void'($value$plusargs("words=%d", count));
    void'($value$plusargs("magnitude=%d", magnitude));
    if (!$value$plusargs("stim_file=%s", stim_file) ||
        !$value$plusargs("out_file=%s", out_file)) begin
      report("measure: +stim_file= and +out_file= are required");
      return;
    end

    // reset gears
    directed = new(L, W);
    adc_src  = directed;
    wait_out_of_reset();
    expect_write(ADDR_CTRL, CTRL_ENABLE | (magnitude ? CTRL_MAGNITUDE : 0), 1'b0);
    if (magnitude) begin
      expect_read(ADDR_CTRL, CTRL_ENABLE | CTRL_MAGNITUDE);
      $display("measure: magnitude mode");
    end

    // replay and record
    file_source = new(L, W, stim_file);
    if (source_errors != 0) return;
    record_fd = $fopen(out_file, "w");
    if (record_fd == 0) begin
      report($sformatf("measure: cannot write %s", out_file));
      return;
    end
    record_left = count;
    if (watchdog_limit < edge_count + count + 100_000) watchdog_limit = edge_count + count + 100_000;
    directed.after = file_source;
    fork
      count_good(count);
    join_none
    while (record_left > 0 && source_errors == 0) @(negedge clk);
    directed.after = null;
    $fclose(record_fd);
    record_fd = 0;

    // the block in progress is decided within the watchdog's margin
    wait (measure_counted || source_errors != 0);
    $display("measure: last quarter: %0d blocks decided, %0d qualified, %0d good",
             measure_decided, measure_qualified, measure_good);

    require(record_left == 0, $sformatf("%0d of %0d output words recorded", count - record_left,
                                        count));
    $display("measure: %0d words of %s recorded in %s", count - record_left, stim_file, out_file);
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  // Each test runs in a process of its own and reseeds it from the seed name.
  // A Verilator build makes one routine per process with every called task
  // inlined, and a single process calling all tests gave a routine too large
  // for the C++ compiler.
  int test_index = -1;
  bit test_done;

  // tests of the other include files, entered by them at time zero
  int extra_tests [string];

  function automatic int test_number(string name);
    case (name)
      "latency":        return 0;
      "two_lanes":      return 1;
      "fg_bank":        return 2;
      "commit_edges":   return 3;
      "r5_enable":      return 4;
      "r5_disable":     return 5;
      "r13_clamp":      return 6;
      "reset_mid":      return 7;
      "regmap":         return 8;
      "random":         return 9;
      "adapt":          return 10;
      "tones":          return 11;
      "s1_coherent":    return 12;
      "clip_burst":     return 13;
      "r7_saturation":  return 14;
      "block_edges":    return 15;
      "gear_length":    return 16;
      "reset_converge": return 17;
      "r9_revert":      return 18;
      "loop":           return 19;
      "r2_gain":        return 20;
      "r8_offset":      return 21;
      "measure":        return 22;
      "dc_alias":       return 23;
      default:          return extra_tests.exists(name) ? extra_tests[name] : -1;
    endcase
  endfunction

  task automatic run_test(string name);
    test_index = test_number(name);
    if (test_index < 0) begin
      report($sformatf("unknown test %s", name));
      return;
    end
    wait (test_done);
  endtask

  task automatic enter_test();
    process::self().srandom(seed);
  endtask

  initial begin : latency_process          wait (test_index ==  0); enter_test(); test_latency();            test_done = 1'b1; end
  initial begin : two_lanes_process        wait (test_index ==  1); enter_test(); test_two_lanes();          test_done = 1'b1; end
  initial begin : fg_bank_process          wait (test_index ==  2); enter_test(); test_fg_bank();            test_done = 1'b1; end
  initial begin : commit_edges_process     wait (test_index ==  3); enter_test(); test_commit_edges();       test_done = 1'b1; end
  initial begin : r5_enable_process        wait (test_index ==  4); enter_test(); test_r5_enable();          test_done = 1'b1; end
  initial begin : r5_disable_process       wait (test_index ==  5); enter_test(); test_r5_disable();         test_done = 1'b1; end
  initial begin : r13_clamp_process        wait (test_index ==  6); enter_test(); test_r13_clamp();          test_done = 1'b1; end
  initial begin : reset_mid_process        wait (test_index ==  7); enter_test(); test_reset_mid();          test_done = 1'b1; end
  initial begin : regmap_process           wait (test_index ==  8); enter_test(); test_regmap();             test_done = 1'b1; end
  initial begin : random_process           wait (test_index ==  9); enter_test(); test_random();             test_done = 1'b1; end
  initial begin : adapt_process            wait (test_index == 10); enter_test(); test_adapt();              test_done = 1'b1; end
  initial begin : tones_process            wait (test_index == 11); enter_test(); test_tones();              test_done = 1'b1; end
  initial begin : s1_coherent_process      wait (test_index == 12); enter_test(); test_s1_coherent();        test_done = 1'b1; end
  initial begin : clip_burst_process       wait (test_index == 13); enter_test(); test_clip_burst();         test_done = 1'b1; end
  initial begin : r7_saturation_process    wait (test_index == 14); enter_test(); test_r7_saturation();      test_done = 1'b1; end
  initial begin : block_edges_process      wait (test_index == 15); enter_test(); test_block_edges();        test_done = 1'b1; end
  initial begin : gear_length_process      wait (test_index == 16); enter_test(); test_gear_length();        test_done = 1'b1; end
  initial begin : reset_converge_process   wait (test_index == 17); enter_test(); test_reset_converge();     test_done = 1'b1; end
  initial begin : r9_revert_process        wait (test_index == 18); enter_test(); test_r9_revert();          test_done = 1'b1; end
  initial begin : loop_process             wait (test_index == 19); enter_test(); test_loop("mixed");        test_done = 1'b1; end
  initial begin : r2_gain_process          wait (test_index == 20); enter_test(); test_loop("r2_gain");      test_done = 1'b1; end
  initial begin : r8_offset_process        wait (test_index == 21); enter_test(); test_loop("r8_offset");    test_done = 1'b1; end
  initial begin : measure_process          wait (test_index == 22); enter_test(); test_measure();            test_done = 1'b1; end
  initial begin : dc_alias_process         wait (test_index == 23); enter_test(); test_dc_alias();           test_done = 1'b1; end
