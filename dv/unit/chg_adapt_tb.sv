// ============================================================================
// chg_adapt_tb.sv : adaptation engine and guard against the reference model
// ============================================================================

module chg_adapt_tb #(
  parameter chg_pkg::chg_cfg_t CFG = chg_pkg::CFG_SELECTED
);

  import chg_pkg::*;

`include "chg_types.svh"

  import "DPI-C" function void chg_ref_adapt_lane(
    input  int coef_w,
    input  int magnitude,
    input  int frozen[4],
    input  int shift[4],
    input  int error[4],
    input  int active[4],
    input  int clamp_min[4],
    input  int clamp_max[4],
    input  int q_min[4],
    input  int q_max[4],
    input  int q_free[4],
    input  int up_run,
    input  int leak_shift,
    inout  int q[4],
    inout  int last[4],
    inout  int run[4],
    output int value[4],
    output int limited[4]
  );

  import "DPI-C" function int chg_ref_hold(
    input  int     lanes,
    input  longint change_sum,
    input  int     limited,
    inout  int     carry
  );

  // ==========================================================================
  // Build figures and run length
  // ==========================================================================

  localparam int L           = CFG.lanes;
  localparam int C           = CFG.coef_w;
  localparam int EW          = err_w(CFG);
  localparam int GW          = grad_w(CFG);
  localparam int SEQ_LEN     = seq_len(CFG);
  localparam int MAX_LANES   = 16;
  localparam int SHOW_MAX    = 20;
  localparam int RANDOM_RUN  = 500;
  localparam int RESET_AT    = 37;
  localparam int LOOP_RUN    = 64;
  localparam int SETTLED     = 16;
  localparam int BAD_RUN_MAX = 15;

  // Errors end 14 cycles before the decision and the hold pass, as the error
  // former sends them.
  localparam int LAST_BEAT   = SEQ_LEN - 14 - hold_len(CFG);

  localparam int COEF_MAX    = (1 << (C - 1)) - 1;
  localparam int COEF_MIN    = -(1 << (C - 1));
  localparam string FIELD_LABEL[4] = '{"K", "G", "S", "B"};

  // ==========================================================================
  // Units under test
  // ==========================================================================

  logic                clk = 1'b0;
  logic                rst_n;
  chg_verdict_t        verdict;
  chg_err_t            err;
  chg_bank_t           active;
  chg_bank_t           shadow;
  chg_clamp_t          clamp_force;
  gear_cfg_t [1:0]     gear_cfg;
  logic                magnitude;
  logic [15:0]         acq_updates;
  chg_decision_t       decision;
  logic                commit_done;
  logic                decide;
  logic [3:0]          revert_count;
  chg_lane_wr_t        eng_wr;
  logic                done;
  logic                gear;
  logic                gear_change;
  logic                armed;
  logic [3:0]          bad_run;

  always #5 clk = ~clk;

  chg_adapt #(
    .CFG        (CFG),
    .verdict_t  (chg_verdict_t),
    .err_t      (chg_err_t),
    .bank_t     (chg_bank_t),
    .clamp_t    (chg_clamp_t),
    .lane_wr_t  (chg_lane_wr_t),
    .decision_t (chg_decision_t)
  ) dut (
    .clk         (clk),
    .rst_n       (rst_n),
    .verdict     (verdict),
    .err         (err),
    .active      (active),
    .shadow      (shadow),
    .clamp_force (clamp_force),
    .gear_cfg    (gear_cfg),
    .magnitude   (magnitude),
    .acq_updates (acq_updates),
    .decision    (decision),
    .commit_done (commit_done),
    .eng_wr      (eng_wr),
    .done        (done),
    .gear        (gear),
    .gear_change (gear_change)
  );

  chg_guard #(
    .CFG        (CFG),
    .verdict_t  (chg_verdict_t),
    .err_t      (chg_err_t),
    .decision_t (chg_decision_t)
  ) guard (
    .clk          (clk),
    .rst_n        (rst_n),
    .verdict      (verdict),
    .err          (err),
    .adapt_done   (done),
    .decide       (decide),
    .gear         (gear),
    .gear_cfg     (gear_cfg),
    .revert_count (revert_count),
    .commit_done  (commit_done),
    .decision     (decision),
    .armed        (armed),
    .bad_run      (bad_run)
  );

  // ==========================================================================
  // Reference state
  // ==========================================================================

  // engine
  int     model_gear;
  int     model_updates;
  int     step_q[MAX_LANES][4];
  int     step_last[MAX_LANES][4];
  int     step_run[MAX_LANES][4];
  int     hold_carry[4];
  int     active_carry[4];
  int     good_carry[4];
  int     alt_carry;
  int     active_alt_carry;
  int     good_alt_carry;
  int     block_limited[4];

  // guard
  int     model_armed;
  int     model_bad_run;

  // banks as the surrounding design would hold them
  int     shadow_value[MAX_LANES][4];
  int     good_value[MAX_LANES][4];

  // current block
  int     block_verdict_qualified;
  int     block_reasons;
  int     block_b_freeze;
  int     block_s_freeze;
  int     block_alt_hold;
  int     block_shift[4];
  int     block_error[MAX_LANES][4];
  longint block_metric;
  int     expect_lane[2*MAX_LANES];
  int     expect_value[2*MAX_LANES][4];
  int     expect_head;
  int     expect_tail;
  int     written[MAX_LANES][4];
  bit     in_block;
  int     done_count;
  longint last_write_cycle;
  longint last_beat_cycle;

  // edge effects of the current cycle
  bit     decide_now;
  bit     expect_good;
  bit     expect_revert;
  bit     expect_gear_change;

  longint cycle;
  int     compared;
  int     mismatches;
  int     blocks;
  int     writes;
  int     decisions;
  int     reverts;
  int     gear_changes;
  int     goods;
  string  seed_name;

  // step forms seen, by field: sign-mode caps that bound the step with r
  // negative, zero and positive, magnitude steps at 1, between and at the
  // top, frozen fields skipped, and hold passes with an alternating part
  int     cap_bound[4][3];
  int     skew_floor_seen[3];
  int     skew_floor_errors;
  int     proportional_seen[4][3];
  int     frozen_skips[4];
  int     alt_corrections;
  int     alt_blocks;
  int     carry_restores;
  int     alt_restores;

  // ==========================================================================
  // Field access
  // ==========================================================================

  function automatic int coef_field(chg_coef_t coef, int field);
    case (field)
      FIELD_K: return int'(coef.k);
      FIELD_G: return int'(coef.g);
      FIELD_S: return int'(coef.s);
      default: return int'(coef.b);
    endcase
  endfunction

  function automatic void set_field(ref chg_bank_t bank, input int lane, input int field,
                                    input int value);
    case (field)
      FIELD_K: bank[lane].k = C'(value);
      FIELD_G: bank[lane].g = C'(value);
      FIELD_S: bank[lane].s = C'(value);
      default: bank[lane].b = C'(value);
    endcase
  endfunction

  // ==========================================================================
  // Checking
  // ==========================================================================

  function automatic void compare(string what, longint seen, longint expected);
    compared++;
    if (seen != expected) begin
      mismatches++;
      if (mismatches <= SHOW_MAX)
        $display("ERROR cycle %0d block %0d: %s is %0d, expected %0d",
                 cycle, blocks, what, seen, expected);
    end
  endfunction

  function automatic void check_cycle();
    compare("gear", gear, model_gear);
    compare("armed", armed, model_armed);
    compare("bad_run", bad_run, model_bad_run);
    compare("gear_change", gear_change, expect_gear_change);
    compare("decision valid", decision.valid, decide_now);

    if (decide_now) begin
      compare("decision qualified", decision.qualified, block_verdict_qualified);
      compare("decision good", decision.good, expect_good);
      compare("decision revert", decision.revert, expect_revert);
      compare("decision metric", longint'(decision.metric), block_metric);
      compare("done before the decision", done_count, 1);
      compare("writes before the decision", expect_tail - expect_head, 0);
    end

    if (eng_wr.valid) begin
      compare("write inside a block", in_block, 1);
      if (expect_head == expect_tail) begin
        compare("unexpected write", 1, 0);
      end else begin
        int lane = expect_lane[expect_head];
        compare("write lane", eng_wr.lane, lane);
        for (int field = 0; field < 4; field++) begin
          int value = coef_field(eng_wr.coef, field);
          compare($sformatf("lane %0d field %0d", lane, field), value, expect_value[expect_head][field]);
          written[lane][field] = value;
        end
        expect_head++;
        writes++;
      end
      last_write_cycle = cycle;
    end

    if (done) begin
      compare("done inside a block", in_block, 1);
      compare("done after the last write", longint'(cycle >= last_write_cycle), 1);
      compare("done after the last error", longint'(cycle >= last_beat_cycle), 1);
      done_count++;
    end
  endfunction

  // ==========================================================================
  // Reference updates at the clock edge
  // ==========================================================================

  function automatic void enter_gear(int next_gear);
    for (int lane = 0; lane < MAX_LANES; lane++)
      for (int field = 0; field < 4; field++) begin
        step_q[lane][field]    = magnitude ? int'(gear_cfg[next_gear].mag[field].shift_min)
                                           : int'(gear_cfg[next_gear].step[field].q_init);
        step_last[lane][field] = 0;
        step_run[lane][field]  = 0;
      end
    model_gear = next_gear;
  endfunction

  function automatic void model_reset();
    for (int lane = 0; lane < MAX_LANES; lane++)
      for (int field = 0; field < 4; field++) begin
        step_q[lane][field]    = int'(gear_reset(CFG, 1'b0).step[field].q_init);
        step_last[lane][field] = 0;
        step_run[lane][field]  = 0;
      end
    model_gear    = 0;
    model_updates = 0;
    model_armed   = 0;
    model_bad_run = 0;
    hold_carry    = '{default: 0};
    active_carry  = '{default: 0};
    good_carry    = '{default: 0};
    alt_carry        = 0;
    active_alt_carry = 0;
    good_alt_carry   = 0;
    expect_head = 0;
    expect_tail = 0;
    in_block = 1'b0;
  endfunction

  // guard outcome of the current block, before the edge
  function automatic void predict_decision();
    int run   = model_bad_run;
    int limit = revert_count == 0 ? 1 : int'(revert_count);
    bit ready = model_armed;

    expect_good   = 1'b0;
    expect_revert = 1'b0;
    if (!block_verdict_qualified)
      return;
    if (block_metric <= longint'(gear_cfg[model_gear].good_bound)) begin
      expect_good = 1'b1;
      ready       = 1'b1;
      run         = 0;
    end else if (block_metric > longint'(gear_cfg[model_gear].revert_bound)) begin
      run = run < BAD_RUN_MAX ? run + 1 : run;
    end else begin
      run = 0;
    end
    expect_revert = ready && run >= limit;
  endfunction

  function automatic void apply_decision();
    decisions++;
    if (!block_verdict_qualified)
      return;

    if (expect_good) begin
      goods++;
      model_armed   = 1;
      model_bad_run = 0;
      for (int lane = 0; lane < L; lane++)
        for (int field = 0; field < 4; field++)
          good_value[lane][field] = coef_field(active[lane], field);
      good_carry     = active_carry;
      good_alt_carry = active_alt_carry;
    end else if (block_metric > longint'(gear_cfg[model_gear].revert_bound)) begin
      model_bad_run = model_bad_run < BAD_RUN_MAX ? model_bad_run + 1 : model_bad_run;
    end else begin
      model_bad_run = 0;
    end

    if (expect_revert) begin
      reverts++;
      model_bad_run = 0;
      model_updates = 0;
      shadow_value  = good_value;
      if (hold_carry != good_carry)
        carry_restores++;
      if (alt_carry != good_alt_carry)
        alt_restores++;
      hold_carry    = good_carry;
      alt_carry     = good_alt_carry;
      if (model_gear == 1)
        gear_changes++;
      enter_gear(0);
    end else begin
      model_updates = model_updates < 16'hFFFF ? model_updates + 1 : model_updates;
      if (model_gear == 0 && model_updates >= int'(acq_updates)) begin
        gear_changes++;
        enter_gear(1);
      end
    end
  endfunction

  function automatic void apply_commit();
    model_armed   = 0;
    model_bad_run = 0;
    model_updates = 0;
    hold_carry     = '{default: 0};
    good_carry     = '{default: 0};
    alt_carry      = 0;
    good_alt_carry = 0;
    enter_gear(0);
  endfunction

  // outputs sampled at the falling edge, reference and inputs updated after
  // the rising one
  task automatic tick();
    @(negedge clk);
    check_cycle();
    @(posedge clk);
    if (eng_wr.valid && rst_n)
      shadow[eng_wr.lane] = eng_wr.coef;
    if (!rst_n) begin
      model_reset();
    end else begin
      if (decide_now) begin
        apply_decision();
        in_block = 1'b0;
      end
      if (commit_done)
        apply_commit();
    end
    #1;
    cycle++;
    decide_now         = 1'b0;
    expect_gear_change = 1'b0;
    commit_done        = 1'b0;
    decide             = 1'b0;
    verdict            = {$urandom, $urandom};
    verdict.valid      = 1'b0;
    err                = {$urandom, $urandom, $urandom, $urandom};
    err.valid          = 1'b0;
  endtask

  // ==========================================================================
  // Settings
  // ==========================================================================

  function automatic gear_cfg_t random_gear(gear_cfg_t gear_setting);
    gear_setting.up_run     = RUN_W'($urandom);
    gear_setting.leak_shift = $urandom_range(1) == 0 ? '0 : SHIFT_W'($urandom_range(1, C + 2));
    if ($urandom_range(9) == 0)
      gear_setting.leak_shift = SHIFT_W'($urandom);
    for (int field = 0; field < 4; field++) begin
      gear_setting.mag[field].shift_min  = $urandom_range(3) == 0 ? Q_W'($urandom) :
                                                                   Q_W'($urandom_range(EW - 1));
      gear_setting.mag[field].shift_span = SPAN_W'($urandom);
      if ($urandom_range(4) == 0) begin
        gear_setting.step[field].q_min  = Q_W'($urandom);
        gear_setting.step[field].q_max  = Q_W'($urandom);
        gear_setting.step[field].q_init = Q_W'($urandom);
      end else begin
        gear_setting.step[field].q_min  = Q_W'($urandom_range(3));
        gear_setting.step[field].q_max  = Q_W'($urandom_range(4, 12));
        gear_setting.step[field].q_init = Q_W'($urandom_range(12));
      end
    end
    return gear_setting;
  endfunction

  function automatic void random_clamps();
    for (int field = 0; field < 4; field++) begin
      int low  = COEF_MIN;
      int high = COEF_MAX;
      case ($urandom_range(3))
        0: begin
          int span = 1 << $urandom_range(C - 2);
          low  = int'($urandom_range(2 * span)) - span;
          high = low + int'($urandom_range(span));
        end
        1: begin
          low  = int'($urandom_range(COEF_MAX - COEF_MIN)) + COEF_MIN;
          high = low + int'($urandom_range(COEF_MAX - low));
        end
        default: ;
      endcase
      clamp_force[field].min = C'(low);
      clamp_force[field].max = C'(high);
    end
  endfunction

  function automatic int random_coef(int field);
    int low  = int'(clamp_force[field].min);
    int high = int'(clamp_force[field].max);
    case ($urandom_range(5))
      0:       return low;
      1:       return high;
      default: return low + int'($urandom_range(high - low));
    endcase
  endfunction

  function automatic int random_error(int bits = EW);
    int magnitude_bits;
    int value;
    case ($urandom_range(7))
      0, 1:    return 0;
      2:       value = (1 << (bits - 1)) - 1;
      3:       value = $urandom_range(1, 15);
      default: begin
        magnitude_bits = $urandom_range(1, bits - 1);
        value          = int'($urandom_range((1 << magnitude_bits) - 1)) | (1 << (magnitude_bits - 1));
      end
    endcase
    return $urandom_range(1) == 0 ? value : -value;
  endfunction

  // a signed step shift, at its extremes now and then
  function automatic int random_shift();
    case ($urandom_range(9))
      0:       return -(1 << (STEP_SHIFT_W - 1));
      1:       return (1 << (STEP_SHIFT_W - 1)) - 1;
      2:       return 0;
      default: return int'($urandom_range(24)) - 12;
    endcase
  endfunction

  // good, middle or bad against the block's metric
  function automatic void random_bounds();
    logic [BOUND_W-1:0] good_bound;
    logic [BOUND_W-1:0] revert_bound;
    longint             metric = block_metric;

    case ($urandom_range(4))
      0, 1: begin
        good_bound   = BOUND_W'(metric + $urandom_range(3));
        revert_bound = good_bound + BOUND_W'($urandom_range(100));
      end
      2: begin
        good_bound   = metric == 0 ? '0 : BOUND_W'(metric - 1);
        revert_bound = BOUND_W'(metric + $urandom_range(1));
      end
      default: begin
        revert_bound = metric == 0 ? '0 : BOUND_W'(metric - 1 - $urandom_range(metric > 5 ? 5 : metric - 1));
        good_bound   = revert_bound >> $urandom_range(4);
      end
    endcase
    for (int index = 0; index < 2; index++) begin
      gear_cfg[index].good_bound   = good_bound;
      gear_cfg[index].revert_bound = revert_bound;
    end
  endfunction

  // e_s and e_b count only in blocks where their field is not frozen
  function automatic void compute_metric();
    block_metric = 0;
    for (int lane = 0; lane < L; lane++)
      for (int field = 0; field < 4; field++) begin
        if (field == FIELD_S && block_s_freeze) continue;
        if (field == FIELD_B && block_b_freeze) continue;
        block_metric += block_error[lane][field] < 0 ? -block_error[lane][field] : block_error[lane][field];
      end
  endfunction

  function automatic int frozen_field(int field);
    return field == FIELD_S ? block_s_freeze : field == FIELD_B ? block_b_freeze : 0;
  endfunction

  // L(value) of a positive value, 0 for zero
  function automatic int lead_of(longint value);
    int position = 0;
    while (value > 1) begin
      value >>= 1;
      position++;
    end
    return position;
  endfunction

  function automatic int exponent_limit(int exponent);
    return exponent < 0 ? 0 : exponent > C - 2 ? C - 2 : exponent;
  endfunction

  // Notes which step form decided the update of one field, from the step
  // state after it (q') and the written value before the hold pass. The
  // sign-mode step of S is also checked against 2^min(q', max(cap, QINIT)),
  // and its cap is counted only where it binds at or above QINIT.
  function automatic void note_step(int field, int error, int q_next, int step);
    int size   = error < 0 ? -error : error;
    int shift  = field == FIELD_K ? 1 : block_shift[field];
    int cap    = lead_of(size) - shift;
    int kind   = shift < 0 ? 0 : shift == 0 ? 1 : 2;
    int q_init = int'(gear_cfg[model_gear].step[FIELD_S].q_init);
    bit plain  = 1'b1;
    if (cap < 0) cap = 0;

    if (!magnitude && field == FIELD_S) begin
      int floored = cap < q_init ? q_init : cap;
      int exponent = exponent_limit(q_next < floored ? q_next : floored);
      if (step != (1 << exponent)) begin
        skew_floor_errors++;
        if (skew_floor_errors <= SHOW_MAX)
          $display("ERROR S step %0d, expected 2^%0d (q' %0d, cap %0d, QINIT %0d)",
                   step, exponent, q_next, cap, q_init);
      end
      plain = cap >= q_init;
      if (cap < q_next && cap < q_init && q_init < q_next && q_init <= C - 2)
        skew_floor_seen[1]++;
      if (cap < q_next && q_next <= q_init && q_next <= C - 2)
        skew_floor_seen[2]++;
    end

    if (!magnitude && plain && cap < q_next && cap <= C - 2 && step == (1 << cap)) begin
      cap_bound[field][kind]++;
      if (field == FIELD_S)
        skew_floor_seen[0]++;
    end
    if (magnitude && field != FIELD_K)
      proportional_seen[field][step <= 1 ? 0 : step >= (1 << (C - 2)) ? 2 : 1]++;
  endfunction

  // ==========================================================================
  // One block
  // ==========================================================================

  // expected shadow write of one lane, from the step state of the reference
  function automatic void predict_lane(int lane);
    int error[4], coef[4], low[4], high[4], q_min[4], q_max[4], q_free[4];
    int q[4], last[4], run[4], value[4], limited[4], frozen[4];
    gear_cfg_t setting = gear_cfg[model_gear];

    for (int field = 0; field < 4; field++) begin
      error[field] = block_error[lane][field];
      coef[field]  = coef_field(active[lane], field);
      low[field]   = int'(clamp_force[field].min);
      high[field]  = int'(clamp_force[field].max);
      if (magnitude) begin
        q_min[field] = int'(setting.mag[field].shift_min);
        q_max[field] = q_min[field] + int'(setting.mag[field].shift_span);
        if (q_max[field] > 31) q_max[field] = 31;
      end else begin
        q_min[field] = int'(setting.step[field].q_min);
        q_max[field] = int'(setting.step[field].q_max);
      end
      q_free[field] = int'(setting.step[field].q_init);
      q[field]     = step_q[lane][field];
      last[field]  = step_last[lane][field];
      run[field]   = step_run[lane][field];
    end
    for (int field = 0; field < 4; field++)
      frozen[field] = frozen_field(field);
    chg_ref_adapt_lane(C, int'(magnitude), frozen, block_shift, error, coef,
                       low, high, q_min, q_max, q_free, int'(setting.up_run), int'(setting.leak_shift),
                       q, last, run, value, limited);
    for (int field = 0; field < 4; field++) begin
      if (error[field] != 0 && frozen[field])
        frozen_skips[field]++;
      if (error[field] != 0 && !frozen[field] && setting.leak_shift == 0 && !limited[field]) begin
        int step = value[field] - coef[field];
        note_step(field, error[field], q[field], step < 0 ? -step : step);
      end
      block_limited[field]            |= limited[field];
      step_q[lane][field]              = q[field];
      step_last[lane][field]           = last[field];
      step_run[lane][field]            = run[field];
      shadow_value[lane][field]        = value[field];
      expect_value[expect_tail][field] = value[field];
    end
    expect_lane[expect_tail] = lane;
    expect_tail++;
  endfunction

  // expected hold pass, after every lane of the block has been predicted
  function automatic void predict_hold();
    int alt_correction = 0;
    active_carry     = hold_carry;
    active_alt_carry = alt_carry;

    // alternating part of B's changes in a b_alt_hold block
    if (block_alt_hold) begin
      longint alt_sum = 0;
      for (int lane = 0; lane < L; lane++) begin
        longint change = longint'(shadow_value[lane][FIELD_B]) - coef_field(active[lane], FIELD_B);
        alt_sum += lane % 2 == 0 ? change : -change;
      end
      alt_correction = chg_ref_hold(L, alt_sum, block_limited[FIELD_B], alt_carry);
      alt_blocks++;
      if (alt_correction != 0)
        alt_corrections++;
    end

    for (int field = 0; field < 4; field++) begin
      longint change_sum = 0;
      int     correction;
      for (int lane = 0; lane < L; lane++)
        change_sum += longint'(shadow_value[lane][field]) - coef_field(active[lane], field);
      correction = chg_ref_hold(L, change_sum, block_limited[field], hold_carry[field]);
      for (int lane = 0; lane < L; lane++) begin
        int     low   = int'(clamp_force[field].min);
        int     high  = int'(clamp_force[field].max);
        longint value = longint'(shadow_value[lane][field]) - correction;
        if (field == FIELD_B)
          value -= lane % 2 == 0 ? alt_correction : -alt_correction;
        if (value > high || low > high)
          value = high;
        else if (value < low)
          value = low;
        shadow_value[lane][field] = int'(value);
        expect_value[expect_tail + lane][field] = int'(value);
      end
    end
    for (int lane = 0; lane < L; lane++)
      expect_lane[expect_tail + lane] = lane;
    expect_tail += L;
  endfunction

  // Runs a sequence of SEQ_LEN cycles with the verdict and errors already in
  // block_*. A nonzero reset_at resets the units in that cycle of the block.
  task automatic run_block(input int reset_at);
    int verdict_at;
    int beat_at[MAX_LANES];
    int slack;
    int moment;

    if ($urandom_range(1) == 0) begin
      verdict_at = LAST_BEAT - L;
      for (int lane = 0; lane < L; lane++)
        beat_at[lane] = verdict_at + 1 + lane;
    end else begin
      verdict_at = $urandom_range(1, LAST_BEAT - L);
      slack      = LAST_BEAT - L - verdict_at;
      moment     = verdict_at;
      for (int lane = 0; lane < L; lane++) begin
        int idle = slack > 0 ? $urandom_range(slack > 2 ? 2 : slack) : 0;
        slack   -= idle;
        moment  += 1 + idle;
        beat_at[lane] = moment;
      end
    end

    compute_metric();
    expect_head      = 0;
    expect_tail      = 0;
    block_limited    = '{default: 0};
    in_block         = 1'b1;
    done_count       = 0;
    last_write_cycle = -1;
    last_beat_cycle  = -1;
    for (int lane = 0; lane < L; lane++)
      for (int field = 0; field < 4; field++)
        written[lane][field] = coef_field(active[lane], field);

    for (int moment_in_block = 1; moment_in_block <= SEQ_LEN; moment_in_block++) begin
      if (moment_in_block == reset_at) begin
        rst_n = 1'b0;
        model_reset();
        // reset takes the reset step state whatever the gear settings say
        for (int field = 0; field < 4; field++)
          gear_cfg[0].step[field].q_init = Q_W'($urandom);
        repeat (2) tick();
        rst_n = 1'b1;
        repeat (SEQ_LEN - moment_in_block) tick();
        return;
      end

      if (moment_in_block == verdict_at) begin
        verdict.valid      = 1'b1;
        verdict.qualified  = block_verdict_qualified[0];
        verdict.reasons    = NUM_REASONS'(block_reasons);
        verdict.b_freeze   = block_b_freeze[0];
        verdict.s_freeze   = block_s_freeze[0];
        verdict.b_alt_hold = block_alt_hold[0];
        verdict.shift_g    = STEP_SHIFT_W'(block_shift[FIELD_G]);
        verdict.shift_s    = STEP_SHIFT_W'(block_shift[FIELD_S]);
        verdict.shift_b    = STEP_SHIFT_W'(block_shift[FIELD_B]);
      end
      for (int lane = 0; lane < L; lane++) begin
        if (moment_in_block == beat_at[lane]) begin
          err.valid = 1'b1;
          err.last  = lane == L - 1;
          err.lane  = lane_bits(CFG)'(lane);
          err.e_k   = EW'(block_error[lane][FIELD_K]);
          err.e_g   = EW'(block_error[lane][FIELD_G]);
          err.e_s   = EW'(block_error[lane][FIELD_S]);
          err.e_b   = GW'(block_error[lane][FIELD_B]);
          last_beat_cycle = cycle;
          if (block_verdict_qualified)
            predict_lane(lane);
          if (block_verdict_qualified && lane == L - 1)
            predict_hold();
        end
      end
      if (moment_in_block == SEQ_LEN) begin
        decide     = 1'b1;
        decide_now = 1'b1;
        predict_decision();
        expect_gear_change = block_verdict_qualified
                           && (expect_revert ? model_gear == 1
                                             : model_gear == 0 && model_updates + 1 >= int'(acq_updates));
      end
      tick();
    end
    blocks++;
  endtask

  // the surrounding design swaps in the shadow bank after a qualified block
  function automatic void land_swap();
    for (int lane = 0; lane < L; lane++)
      for (int field = 0; field < 4; field++)
        set_field(active, lane, field, shadow_value[lane][field]);
  endfunction

  task automatic pulse_commit();
    commit_done        = 1'b1;
    expect_gear_change = model_gear == 1;
    tick();
  endtask

  task automatic gap(int cycles);
    repeat (cycles) tick();
  endtask

  // ==========================================================================
  // Random blocks
  // ==========================================================================

  task automatic random_blocks(int count);
    for (int index = 0; index < count; index++) begin
      bit qualified = $urandom_range(3) != 0;
      int which     = $urandom_range(1);

      // settings between sequences
      if ($urandom_range(9) == 0)
        gear_cfg[which] = random_gear(gear_cfg[which]);
      if ($urandom_range(19) == 0)
        random_clamps();
      if ($urandom_range(9) == 0)
        revert_count = 4'($urandom_range(3) == 0 ? $urandom : $urandom_range(3));
      if (model_updates == 0 && $urandom_range(1) == 0)
        acq_updates = 16'($urandom_range(1, 6));
      magnitude = 1'($urandom);

      block_verdict_qualified = qualified;
      block_reasons           = qualified ? 0 : int'($urandom_range(1, 63));
      block_b_freeze          = $urandom_range(4) == 0;
      block_s_freeze          = $urandom_range(4) == 0;
      block_alt_hold          = $urandom_range(2) == 0;
      block_shift[FIELD_K]    = 0;
      for (int field = FIELD_G; field < 4; field++)
        block_shift[field] = random_shift();
      for (int lane = 0; lane < L; lane++)
        for (int field = 0; field < 4; field++) begin
          block_error[lane][field] = random_error(field == FIELD_B ? GW : EW);
          set_field(active, lane, field, random_coef(field));
        end
      compute_metric();
      random_bounds();

      gap($urandom_range(1, 6));
      run_block(index == RESET_AT ? int'($urandom_range(2, SEQ_LEN - 1)) : 0);
      if ($urandom_range(12) == 0) begin
        gap($urandom_range(1, 3));
        pulse_commit();
        if (model_updates == 0)
          acq_updates = 16'($urandom_range(1, 6));
      end
    end
  endtask

  // ==========================================================================
  // Closed loops
  // ==========================================================================

  // wide step range of the closed-loop cases, independent of the reset gears
  localparam step_cfg_t LOOP_STEP = '{q_min: 5'd0, q_max: 5'd10, q_init: 5'd6};

  // errors of 16 per LSB of distance, so a shift of 5 or more keeps the gain below one
  localparam mag_cfg_t LOOP_MAG = '{shift_min: 5'd5, shift_span: 3'd7};

  function automatic void loop_settings(int up_run, int leak_shift);
    for (int index = 0; index < 2; index++) begin
      gear_cfg[index].up_run       = RUN_W'(up_run);
      gear_cfg[index].leak_shift   = SHIFT_W'(leak_shift);
      gear_cfg[index].good_bound   = '1;
      gear_cfg[index].revert_bound = '1;
      for (int field = 0; field < 4; field++) begin
        gear_cfg[index].step[field] = LOOP_STEP;
        gear_cfg[index].mag[field]  = LOOP_MAG;
      end
    end
    for (int field = 0; field < 4; field++) begin
      clamp_force[field].min = C'(COEF_MIN);
      clamp_force[field].max = C'(COEF_MAX);
    end
    acq_updates      = 16'hFFFF;
    magnitude        = 1'b0;
    block_verdict_qualified = 1;
    block_reasons    = 0;
    block_b_freeze   = 0;
    block_s_freeze   = 0;
    block_alt_hold   = 0;
    block_shift      = '{default: 0};
    active           = '0;
  endfunction

  // Noise-free G errors with the signs + + - - make a +1/-1 step rule cycle.
  // Neighbouring lanes take opposite signs, so the hold pass removes nothing.
  // Returns the number of blocks among the last SETTLED whose G step was
  // exactly 2^QMIN on every lane.
  task automatic sign_pattern(input int up_run, output int settled, output int sizes);
    int seen[int];
    loop_settings(up_run, 0);
    gap(2);
    pulse_commit();
    settled = 0;
    for (int index = 0; index < LOOP_RUN; index++) begin
      int sign = (index / 2) % 2 == 0 ? 1 : -1;
      bit all_smallest = 1'b1;
      for (int lane = 0; lane < L; lane++)
        for (int field = 0; field < 4; field++)
          block_error[lane][field] = field == FIELD_G ? (lane % 2 == 0 ? sign : -sign) * 1000 : 0;
      gap(3);
      run_block(0);
      if (index >= LOOP_RUN - SETTLED) begin
        for (int lane = 0; lane < L; lane++) begin
          int step = written[lane][FIELD_G] - int'(active[lane].g);
          step = step < 0 ? -step : step;
          seen[step] = 1;
          all_smallest &= step == 1;
        end
        settled += all_smallest;
      end
      land_swap();
    end
    sizes = seen.num();
  endtask

  // Even lanes are driven toward a negative target and odd lanes toward its
  // mirror 1 - target, with leakage on, so the lane sum of the band centres
  // is zero. Returns the number of fields that ended outside their band
  // {target - 1, target}, widened by the one LSB the hold may add.
  task automatic negative_targets(output int outside);
    int base[4] = '{-57, -100, -3, -250};
    int target;
    loop_settings(3, 9);
    gap(2);
    pulse_commit();
    outside = 0;
    for (int index = 0; index < LOOP_RUN; index++) begin
      for (int lane = 0; lane < L; lane++)
        for (int field = 0; field < 4; field++) begin
          int value = coef_field(active[lane], field);
          target = lane % 2 == 0 ? base[field] : 1 - base[field];
          block_error[lane][field] = field == FIELD_K ? 2 * (target - value) - 1
                                                      : 2 * (value - target) + 1;
        end
      gap(3);
      run_block(0);
      if (index >= LOOP_RUN - SETTLED)
        for (int lane = 0; lane < L; lane++)
          for (int field = 0; field < 4; field++) begin
            target = lane % 2 == 0 ? base[field] : 1 - base[field];
            if (written[lane][field] > target + 1 || written[lane][field] < target - 2)
              outside++;
          end
      land_swap();
    end
  endtask

  // all-lane sum of one field of the active bank
  function automatic longint field_sum(int field);
    longint sum = 0;
    for (int lane = 0; lane < L; lane++)
      sum += coef_field(active[lane], field);
    return sum;
  endfunction

  // lane sum of B with the weights (-1)^m
  function automatic longint alternating_sum();
    longint sum = 0;
    for (int lane = 0; lane < L; lane++)
      sum += lane % 2 == 0 ? longint'(active[lane].b) : -longint'(active[lane].b);
    return sum;
  endfunction

  // some field's lane sum LANES/2 or more from its start (a mean beyond 1/2
  // LSB), or with alternating set B's alternating sum
  function automatic bit sums_moved(longint start[4], longint alt_start = 0,
                                    bit alternating = 1'b0);
    longint offset;
    for (int field = 0; field < 4; field++) begin
      offset = field_sum(field) - start[field];
      if (2 * offset >= L || 2 * offset < -L) return 1'b1;
    end
    offset = alternating_sum() - alt_start;
    return alternating && (2 * offset >= L || 2 * offset < -L);
  endfunction

  // random bank committed, with its lane sums
  task automatic commit_random(output longint start[4], output longint alt_start);
    for (int lane = 0; lane < L; lane++)
      for (int field = 0; field < 4; field++)
        set_field(active, lane, field, int'($urandom_range(2000)) - 1000);
    for (int field = 0; field < 4; field++)
      start[field] = field_sum(field);
    alt_start = alternating_sum();
    gap(2);
    pulse_commit();
  endtask

  // Random errors in the given mode, full clamps, leakage off. With
  // alternating set every block is a b_alt_hold block with random step
  // shifts. Returns the number of blocks after which the all-lane sum of some
  // field (or B's alternating sum, with alternating set) differed from its
  // value at the commit by LANES/2 or more (a mean beyond 1/2 LSB).
  task automatic common_mode(input bit mode, input bit alternating, output int drifted);
    longint start[4];
    longint alt_start;
    loop_settings(3, 0);
    magnitude = mode;
    commit_random(start, alt_start);
    drifted = 0;
    for (int index = 0; index < LOOP_RUN; index++) begin
      block_alt_hold = alternating;
      for (int field = FIELD_G; field < 4; field++)
        block_shift[field] = alternating ? int'($urandom_range(8)) - 4 : 0;
      for (int lane = 0; lane < L; lane++)
        for (int field = 0; field < 4; field++)
          block_error[lane][field] = int'($urandom_range(1 << 14)) - (1 << 13);
      gap(3);
      run_block(0);
      land_swap();
      drifted += sums_moved(start, alt_start, alternating);
    end
  endtask

  // Sign mode with every step exponent held at 10 and lanes spread around
  // their average by up to 700 LSB. Each lane sees the error of its distance
  // d from the average, truncated toward zero, as 16 d for the taps with a
  // step shift of 4 and as -2 d for K, so the cap limits every step to
  // 2^L(d). QINIT is 0, because the cap of S only acts above it. Returns the
  // number of lane pairs on either side of the average whose order the block
  // reversed.
  task automatic closing_lanes(output int passed);
    loop_settings(3, 0);
    for (int index = 0; index < 2; index++)
      for (int field = 0; field < 4; field++)
        gear_cfg[index].step[field] = '{q_min: 5'd10, q_max: 5'd10, q_init: 5'd0};
    for (int lane = 0; lane < L; lane++)
      for (int field = 0; field < 4; field++)
        set_field(active, lane, field, int'($urandom_range(1400)) - 700);
    gap(2);
    pulse_commit();
    passed = 0;
    for (int index = 0; index < LOOP_RUN; index++) begin
      int distance[MAX_LANES][4];
      for (int field = 0; field < 4; field++) begin
        real average = real'(field_sum(field)) / L;
        block_shift[field] = field == FIELD_K ? 0 : 4;
        for (int lane = 0; lane < L; lane++) begin
          distance[lane][field] = $rtoi(real'(coef_field(active[lane], field)) - average);
          block_error[lane][field] = field == FIELD_K ? -2 * distance[lane][field]
                                                      : 16 * distance[lane][field];
        end
      end
      gap(3);
      run_block(0);
      for (int upper = 0; upper < L; upper++)
        for (int lower = 0; lower < L; lower++)
          for (int field = 0; field < 4; field++)
            if (distance[upper][field] > 0 && distance[lower][field] < 0
                && written[upper][field] < written[lower][field])
              passed++;
      land_swap();
    end
  endtask

  // Lane 0 starts DELTA above the others and every lane sees the error of
  // its distance from the all-lane average, as with a converter without
  // mismatch. Returns the largest move of the other lanes' mean over the
  // last SETTLED blocks, in LSB, against the bound DELTA/LANES + 1. The
  // overshoot on the way there is the loop's own and is only reported.
  localparam int DELTA = 4096;

  task automatic outlier(input bit mode, output real moved, output real bound,
                        output real overshoot);
    real others_start;
    real others;
    real average;
    loop_settings(3, 0);
    magnitude = mode;
    active    = '0;
    for (int field = 0; field < 4; field++)
      set_field(active, 0, field, DELTA);
    gap(2);
    pulse_commit();
    others_start = 0.0;
    bound        = real'(DELTA) / L + 1.0;
    moved        = 0.0;
    overshoot    = 0.0;
    for (int index = 0; index < 4 * LOOP_RUN; index++) begin
      for (int field = 0; field < 4; field++) begin
        average = real'(field_sum(field)) / L;
        for (int lane = 0; lane < L; lane++) begin
          int distance = coef_field(active[lane], field) - int'(average);
          block_error[lane][field] = field == FIELD_K ? -16 * distance : 16 * distance;
        end
      end
      gap(3);
      run_block(0);
      land_swap();
      for (int field = 0; field < 4; field++) begin
        real offset;
        others = (real'(field_sum(field)) - coef_field(active[0], field)) / (L - 1);
        offset = others > others_start ? others - others_start : others_start - others;
        if (offset > overshoot) overshoot = offset;
        if (index >= 4 * LOOP_RUN - SETTLED && offset > moved) moved = offset;
      end
    end
  endtask

  // Magnitude mode set after reset, without a commit. Reset loads the reset
  // QINIT, which the first update brings within the shift bounds. Neighbouring
  // lanes take opposite errors, so the hold pass removes nothing.
  task automatic magnitude_start(output int seen, output int designed);
    int start_q;
    int exponent;
    loop_settings(3, 0);
    rst_n = 1'b0;
    model_reset();
    repeat (2) tick();
    rst_n = 1'b1;
    gap(2);
    magnitude = 1'b1;
    gap(2);
    for (int lane = 0; lane < L; lane++)
      for (int field = 0; field < 4; field++)
        block_error[lane][field] = field == FIELD_K ? (lane % 2 == 0 ? 1000 : -1000) : 0;
    run_block(0);
    seen     = written[0][FIELD_K] - int'(active[0].k);
    start_q  = int'(gear_reset(CFG, 1'b0).step[FIELD_K].q_init);
    if (start_q < int'(LOOP_MAG.shift_min))
      start_q = int'(LOOP_MAG.shift_min);
    if (start_q > int'(LOOP_MAG.shift_min) + int'(LOOP_MAG.shift_span))
      start_q = int'(LOOP_MAG.shift_min) + int'(LOOP_MAG.shift_span);
    // the increment exponent is limited to 0 to C - 2
    exponent = $clog2(1000 + 1) - 1 - start_q;
    exponent = exponent < 0 ? 0 : (exponent > C - 2 ? C - 2 : exponent);
    designed = 1 << exponent;
    land_swap();
  endtask

  // Two good blocks and one bad block, over and over, with REVERT_COUNT 1.
  // The last-good bank is taken after one update, so it carries a remainder.
  // Every block is a b_alt_hold block. Returns the number of reverts after
  // which the all-lane sum of some field or B's alternating sum differed
  // from its value at the commit by LANES/2 or more.
  task automatic revert_walk(output int walked, output int walk_reverts);
    longint start[4];
    longint alt_start;
    int     reverts_before;
    loop_settings(3, 0);
    block_alt_hold = 1;
    // steps of one LSB, so that the lane sums leave a remainder
    for (int gear_index = 0; gear_index < 2; gear_index++)
      for (int field = 0; field < 4; field++)
        gear_cfg[gear_index].step[field] = '{q_min: 5'd0, q_max: 5'd0, q_init: 5'd0};
    revert_count = 4'd1;
    commit_random(start, alt_start);
    walked       = 0;
    walk_reverts = 0;
    for (int index = 0; index < 3 * LOOP_RUN; index++) begin
      bit bad = index % 3 == 2;
      for (int gear_index = 0; gear_index < 2; gear_index++) begin
        gear_cfg[gear_index].good_bound   = bad ? '0 : '1;
        gear_cfg[gear_index].revert_bound = bad ? '0 : '1;
      end
      for (int lane = 0; lane < L; lane++)
        for (int field = 0; field < 4; field++)
          block_error[lane][field] = (int'($urandom_range(1 << 10)) - (1 << 9)) | 1;
      reverts_before = reverts;
      gap(3);
      run_block(0);
      land_swap();
      if (reverts == reverts_before) continue;
      walk_reverts++;
      walked += sums_moved(start, alt_start, 1'b1);
    end
  endtask

  // G of lane 0 needs 3000 LSB above the others, past a clamp at 2000, with
  // errors of 24 per LSB of distance. The others then have to move together,
  // which the errors observe with a gain of 24/LANES, so the blocks to settle
  // grow with LANES. Returns the blocks until the lanes' residuals lie within
  // 16 LSB of each other, or the limit if they never do.
  localparam int CLAMP_TARGET = 3000;
  localparam int CLAMP_LIMIT  = 2000;

  function automatic int clamp_settle_limit();
    return 16 * L + 32;
  endfunction

  task automatic clamped_lane(input bit mode, output int settle);
    real mean_target = real'(CLAMP_TARGET) / L;
    loop_settings(3, 0);
    magnitude = mode;
    clamp_force[FIELD_G].min = C'(-CLAMP_LIMIT);
    clamp_force[FIELD_G].max = C'(CLAMP_LIMIT);
    gap(2);
    pulse_commit();
    settle = clamp_settle_limit();
    for (int index = 0; index < clamp_settle_limit(); index++) begin
      real average;
      real low;
      real high;
      average = real'(field_sum(FIELD_G)) / L;
      for (int lane = 0; lane < L; lane++) begin
        real residual = real'(active[lane].g) - average
                      - ((lane == 0 ? real'(CLAMP_TARGET) : 0.0) - mean_target);
        for (int field = 0; field < 4; field++)
          block_error[lane][field] = field == FIELD_G ? int'(24.0 * residual) : 0;
      end
      gap(3);
      run_block(0);
      land_swap();
      average = real'(field_sum(FIELD_G)) / L;
      low     = 1.0e9;
      high    = -1.0e9;
      for (int lane = 0; lane < L; lane++) begin
        real residual = real'(active[lane].g) - average
                      - ((lane == 0 ? real'(CLAMP_TARGET) : 0.0) - mean_target);
        if (residual < low) low = residual;
        if (residual > high) high = residual;
      end
      if (high - low <= 16.0) begin
        settle = index + 1;
        break;
      end
    end
  endtask

  // Sign-mode S with q' held at 10 and QINIT at 6, then at 12, against S
  // errors whose cap L(abs(e)) - r sweeps 0 to 12 over the lanes and blocks,
  // with r of -2, 0 and 2. Signs alternate over lanes and blocks to keep the
  // lanes within their clamps. note_step checks every step against the floor.
  task automatic skew_floor();
    loop_settings(3, 0);
    for (int index = 0; index < 2 * LOOP_RUN; index++) begin
      int q_init = index < LOOP_RUN ? 6 : 12;
      int shift  = 2 * (index % 3) - 2;
      for (int gear_index = 0; gear_index < 2; gear_index++)
        gear_cfg[gear_index].step[FIELD_S] = '{q_min: 5'd10, q_max: 5'd10, q_init: Q_W'(q_init)};
      if (index % LOOP_RUN == 0) begin
        gap(2);
        pulse_commit();
      end
      block_shift[FIELD_S] = shift;
      for (int lane = 0; lane < L; lane++) begin
        int cap  = (index * L + lane) % 13;
        int size = 1 << exponent_limit(cap + shift);
        size |= int'($urandom_range(size - 1));
        for (int field = 0; field < 4; field++)
          block_error[lane][field] = field == FIELD_S ? ((lane + index) % 2 == 0 ? size : -size) : 0;
      end
      gap(3);
      run_block(0);
      land_swap();
    end
  endtask

  // ACQ_UPDATES lowered below the update count changes the gear at the next
  // update.
  task automatic lowered_limit(output int tracking_before, output int tracking_after);
    loop_settings(3, 0);
    gap(2);
    pulse_commit();
    for (int index = 0; index < 4; index++) begin
      for (int lane = 0; lane < L; lane++)
        for (int field = 0; field < 4; field++)
          block_error[lane][field] = random_error();
      gap(3);
      run_block(0);
    end
    tracking_before = gear;
    acq_updates = 16'd2;
    gap(3);
    run_block(0);
    gap(1);
    tracking_after = gear;
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================

  function automatic int unsigned hash(string word);
    int unsigned value = 32'h811C_9DC5;
    foreach (word[i]) value = (value ^ word[i]) * 32'h0100_0193;
    return value;
  endfunction

  initial begin
    int    settled_slow, settled_plain, sizes_slow, sizes_plain;
    int    outside, tracking_before, tracking_after;
    int    drifted_sign, drifted_magnitude, alternated_sign, alternated_magnitude;
    real   moved_sign, moved_magnitude, outlier_bound, overshoot_sign, overshoot_magnitude;
    int    findings;
    int    passed_lanes;
    int    start_seen, start_designed, walked, walk_reverts, settle_sign, settle_magnitude;

    if (!$value$plusargs("seed_name=%s", seed_name))
      seed_name = "default";
    process::self().srandom(hash(seed_name));

    // reset with gear settings that differ from the reset values
    cycle        = 0;
    rst_n        = 1'b0;
    gear_cfg[0]  = random_gear(gear_reset(CFG, 1'b0));
    gear_cfg[1]  = random_gear(gear_reset(CFG, 1'b1));
    revert_count = 4'd2;
    acq_updates  = 16'd3;
    magnitude    = 1'b0;
    commit_done  = 1'b0;
    decide       = 1'b0;
    verdict      = '0;
    err          = '0;
    active       = '0;
    random_clamps();
    model_reset();
    repeat (3) tick();
    rst_n = 1'b1;
    gap(2);

    random_blocks(RANDOM_RUN);
    sign_pattern(3, settled_slow, sizes_slow);
    sign_pattern(1, settled_plain, sizes_plain);
    negative_targets(outside);
    common_mode(1'b0, 1'b0, drifted_sign);
    common_mode(1'b1, 1'b0, drifted_magnitude);
    common_mode(1'b0, 1'b1, alternated_sign);
    common_mode(1'b1, 1'b1, alternated_magnitude);
    outlier(1'b0, moved_sign, outlier_bound, overshoot_sign);
    outlier(1'b1, moved_magnitude, outlier_bound, overshoot_magnitude);
    closing_lanes(passed_lanes);
    skew_floor();
    lowered_limit(tracking_before, tracking_after);
    magnitude_start(start_seen, start_designed);
    revert_walk(walked, walk_reverts);
    clamped_lane(1'b0, settle_sign);
    clamped_lane(1'b1, settle_magnitude);
    gap(4);

    $display("coverage: %0d blocks, %0d writes, %0d decisions, %0d good, %0d reverts, %0d gear changes",
             blocks, writes, decisions, goods, reverts, gear_changes);
    $display("R4: %0d of %0d blocks settled at UP_RUN 3 (%0d step sizes), %0d with UP_RUN 1 (%0d step sizes)",
             settled_slow, SETTLED, sizes_slow, settled_plain, sizes_plain);
    $display("R12: %0d fields outside the target band", outside);
    $display("common mode: %0d and %0d of %0d blocks drifted (sign, magnitude)",
             drifted_sign, drifted_magnitude, LOOP_RUN);
    $display("alternating hold: %0d and %0d of %0d blocks drifted (sign, magnitude), %0d of %0d hold passes corrected",
             alternated_sign, alternated_magnitude, LOOP_RUN, alt_corrections, alt_blocks);
    for (int field = 0; field < 4; field++)
      $display("step forms of %s: sign caps at r < 0, 0, > 0: %0d %0d %0d; magnitude steps at 1, between, top: %0d %0d %0d; frozen skips %0d",
               FIELD_LABEL[field], cap_bound[field][0], cap_bound[field][1], cap_bound[field][2],
               proportional_seen[field][0], proportional_seen[field][1], proportional_seen[field][2],
               frozen_skips[field]);
    $display("S floor: cap bound at or above QINIT %0d, floor bound %0d, q' at or below QINIT %0d, %0d steps off the rule",
             skew_floor_seen[0], skew_floor_seen[1], skew_floor_seen[2], skew_floor_errors);
    $display("outlier: other lanes' mean moved %.2f and %.2f LSB (sign, magnitude), bound %.2f, overshoot %.2f and %.2f",
             moved_sign, moved_magnitude, outlier_bound, overshoot_sign, overshoot_magnitude);

    $display("closing lanes: %0d lane pairs passed each other, %0d reverts restored a carry, %0d an alternating carry",
             passed_lanes, carry_restores, alt_restores);
    $display("magnitude start: first K step %0d, expected %0d", start_seen, start_designed);
    $display("revert walk: %0d of %0d reverts left the lane sum beyond LANES/2", walked, walk_reverts);
    $display("clamped lane: settled in %0d and %0d blocks (sign, magnitude), limit %0d",
             settle_sign, settle_magnitude, clamp_settle_limit());

    findings = 0;
    if (start_seen != start_designed) begin
      $display("ERROR magnitude start: the first step after reset does not start from the reset QINIT");
      findings++;
    end
    if (walk_reverts == 0 || walked != 0) begin
      $display("ERROR revert walk: the held lane sum moved over reverts");
      findings++;
    end
    if (settle_sign >= clamp_settle_limit() || settle_magnitude >= clamp_settle_limit()) begin
      $display("ERROR clamped lane: the other lanes did not settle while one lane sat at its clamp");
      findings++;
    end
    if (settled_slow != SETTLED) begin
      $display("ERROR R4: the step did not settle at 2^QMIN with UP_RUN 3");
      findings++;
    end
    if (sizes_plain < 2) begin
      $display("ERROR R4: the sign pattern does not make a +1/-1 rule cycle");
      findings++;
    end
    if (outside != 0) begin
      $display("ERROR R12: negative targets not held at the smallest step");
      findings++;
    end
    if (alternated_sign != 0 || alternated_magnitude != 0 || alt_corrections == 0) begin
      $display("ERROR alternating hold: a lane sum or B's alternating sum left its 1/2 LSB band");
      findings++;
    end
    if (cap_bound[FIELD_K][2] == 0) begin
      $display("ERROR step forms: the K step was never capped at half its error");
      findings++;
    end
    for (int field = FIELD_G; field < 4; field++) begin
      for (int kind = 0; kind < 3; kind++) begin
        if (cap_bound[field][kind] == 0 || proportional_seen[field][kind] == 0) begin
          $display("ERROR step forms: %s never took step form %0d", FIELD_LABEL[field], kind);
          findings++;
        end
      end
    end
    if (skew_floor_errors != 0 || skew_floor_seen[0] == 0 || skew_floor_seen[1] == 0
        || skew_floor_seen[2] == 0) begin
      $display("ERROR S floor: a sign-mode S step off 2^min(q', max(cap, QINIT)), or a case not seen");
      findings++;
    end
    if (passed_lanes != 0) begin
      $display("ERROR closing lanes: two lanes closing on each other passed in one block");
      findings++;
    end
    if (carry_restores == 0 || alt_restores == 0) begin
      $display("ERROR revert: no revert loaded a carry that differed from the current one");
      findings++;
    end
    if (frozen_skips[FIELD_S] == 0 || frozen_skips[FIELD_B] == 0) begin
      $display("ERROR step forms: no S or B update skipped for a freeze");
      findings++;
    end
    if (drifted_sign != 0 || drifted_magnitude != 0) begin
      $display("ERROR common mode: an all-lane mean left its 1/2 LSB band");
      findings++;
    end
    if (moved_sign > outlier_bound || moved_magnitude > outlier_bound) begin
      $display("ERROR outlier: the other lanes followed the outlying lane");
      findings++;
    end
    if (tracking_before != 0 || tracking_after != 1) begin
      $display("ERROR gear with ACQ_UPDATES lowered below the count: %0d then %0d",
               tracking_before, tracking_after);
      findings++;
    end

    if (compared == 0 || writes == 0 || decisions == 0)
      $display("FAIL chg_adapt_tb seed %s: nothing compared", seed_name);
    else if (reverts == 0 || gear_changes == 0 || goods == 0)
      $display("FAIL chg_adapt_tb seed %s: no revert, good block or gear change in %0d blocks",
               seed_name, blocks);
    else if (mismatches != 0 || findings != 0)
      $display("FAIL chg_adapt_tb seed %s: %0d of %0d comparisons failed, %0d loop findings, %0d writes",
               seed_name, mismatches, compared, findings, writes);
    else
      $display("PASS chg_adapt_tb seed %s: %0d comparisons, %0d writes over %0d blocks",
               seed_name, compared, writes, blocks);
    $finish;
  end

endmodule
