// ============================================================================
// chg_iqc_seq_tb.sv : block sequence and banks against the model
// ============================================================================

module chg_iqc_seq_tb #(
  parameter chg_iqc_pkg::chg_iqc_cfg_t CFG = chg_iqc_pkg::CFG_SELECTED
);

  import chg_iqc_pkg::*;

`include "chg_iqc_types.svh"

  // ==========================================================================
  // Model imports
  // ==========================================================================

  localparam int MAX_T        = 12;
  localparam int MAX_FIELDS   = 2 * MAX_T + 2;
  localparam int SUM_WORDS    = 2 + 4 * MAX_T;
  localparam int ENGINE_WORDS = 4 + 3 * MAX_FIELDS;
  localparam int OUT_WORDS    = 13;

  import "DPI-C" function longint chg_iqc_ref_block(
    input  int     samples,
    input  int     width,
    input  int     taps,
    input  int     coef_w,
    input  int     enabled,
    input  int     magnitude,
    input  int     start_gear,
    input  int     gear_words[14],
    input  int     qual,
    input  int     clip_limit,
    input  longint sums[SUM_WORDS],
    input  int     clip_count,
    input  int     sat_count,
    inout  int     engine[ENGINE_WORDS],
    input  int     active[MAX_FIELDS],
    input  int     good[MAX_FIELDS],
    input  int     clamp[4],
    output longint errors[MAX_FIELDS],
    output int     shifts[MAX_FIELDS],
    output int     values[MAX_FIELDS],
    output int     outcome[OUT_WORDS]
  );

  import "DPI-C" function void chg_iqc_ref_econst(
    input  int     width,
    input  int     coef_w,
    input  int     taps,
    input  int     bank[MAX_FIELDS],
    output longint e[2]
  );

  // outcome words
  localparam int OUT_REASONS   = 0;
  localparam int OUT_QUALIFIED = 1;
  localparam int OUT_BAD       = 2;
  localparam int OUT_TAPS      = 3;
  localparam int OUT_OFFSETS   = 4;
  localparam int OUT_REVERT    = 5;
  localparam int OUT_GOOD      = 6;
  localparam int OUT_GEAR      = 7;
  localparam int OUT_NEW_GEAR  = 8;
  localparam int OUT_SWAP      = 9;
  localparam int OUT_KEEP_GOOD = 10;
  localparam int OUT_WRITE     = 11;
  localparam int OUT_JUDGED    = 12;

  // engine words
  localparam int ENGINE_GEAR    = 0;
  localparam int ENGINE_ARMED   = 1;
  localparam int ENGINE_BAD_RUN = 2;

  // ==========================================================================
  // Build figures and run length
  // ==========================================================================

  localparam int S            = CFG.samples;
  localparam int W            = CFG.width;
  localparam int T            = CFG.taps;
  localparam int C            = CFG.coef_w;
  localparam int F            = num_fields(CFG);
  localparam int SAMPLE_LOG2  = sample_bits(CFG);
  localparam int MEAN_W       = mean_w(CFG);
  localparam int LAG_W        = lag_w(CFG);
  localparam int FIELD_W      = field_bits(CFG);
  localparam int SNAP_TO_DONE = DONE_DELAY - 1 - SNAP_DELAY;
  localparam int SEQUENCES    = 800;
  localparam int RESET_AT     = 57;
  localparam int PERIOD_MAX   = 256;
  localparam int SHOW_MAX     = 20;
  localparam int SHOW_DEBUG   = 100000;

  localparam int COEF_MAX     = (1 << (C - 1)) - 1;
  localparam int COEF_MIN     = -(1 << (C - 1));
  localparam int SAMPLE_MAX   = (1 << (W - 1)) - 1;
  localparam int SAMPLE_MIN   = -(1 << (W - 1));

  typedef enum int {
    KIND_NOISE,
    KIND_TONE,
    KIND_DELAYED_IMAGE,
    KIND_REAL,
    KIND_HALF_RATE,
    KIND_DC,
    KIND_ZERO,
    KIND_TINY,
    KIND_FULL_SCALE,
    KIND_RAW,
    KIND_COUNT
  } kind_t;

  // ==========================================================================
  // Units under test
  // ==========================================================================

  logic              clk = 1'b0;
  logic              rst_n;
  chg_iqc_snap_t     snap;
  logic              snap_valid;
  blk_cfg_t          win_cfg;
  chg_iqc_figures_t  figures;
  chg_iqc_err_t      err;
  logic              done;
  logic              commit;
  chg_iqc_decision_t decision;
  logic              gear;
  logic              armed;
  logic [3:0]        bad_run;
  chg_iqc_field_wr_t eng_wr;
  chg_iqc_bank_cmd_t cmd;
  logic              swap_load;
  chg_iqc_field_wr_t sw_wr;
  chg_iqc_clamp_t    clamp_staged;
  chg_iqc_bank_t     active;
  chg_iqc_econst_t   active_e;
  chg_iqc_bank_t     shadow;
  chg_iqc_bank_t     last_good;
  chg_iqc_clamp_t    clamp_force;
  logic              swap_pending;
  logic              commit_pending;
  logic              swap_ready;

  always #5 clk = ~clk;

  chg_iqc_error #(
    .CFG       (CFG),
    .snap_t    (chg_iqc_snap_t),
    .figures_t (chg_iqc_figures_t),
    .err_t     (chg_iqc_err_t)
  ) error (
    .clk        (clk),
    .rst_n      (rst_n),
    .snap       (snap),
    .snap_valid (snap_valid),
    .win_cfg    (win_cfg),
    .figures    (figures),
    .err        (err),
    .done       (done)
  );

  chg_iqc_guard #(
    .CFG        (CFG),
    .figures_t  (chg_iqc_figures_t),
    .decision_t (chg_iqc_decision_t)
  ) guard (
    .clk      (clk),
    .rst_n    (rst_n),
    .figures  (figures),
    .win_cfg  (win_cfg),
    .done     (done),
    .commit   (commit),
    .decision (decision),
    .gear     (gear),
    .armed    (armed),
    .bad_run  (bad_run)
  );

  chg_iqc_adapt #(
    .CFG        (CFG),
    .err_t      (chg_iqc_err_t),
    .decision_t (chg_iqc_decision_t),
    .bank_t     (chg_iqc_bank_t),
    .clamp_t    (chg_iqc_clamp_t),
    .field_wr_t (chg_iqc_field_wr_t),
    .bank_cmd_t (chg_iqc_bank_cmd_t)
  ) adapt (
    .clk         (clk),
    .rst_n       (rst_n),
    .err         (err),
    .decision    (decision),
    .win_cfg     (win_cfg),
    .done        (done),
    .active      (active),
    .last_good   (last_good),
    .clamp_force (clamp_force),
    .eng_wr      (eng_wr),
    .cmd         (cmd)
  );

  chg_iqc_bank #(
    .CFG        (CFG),
    .bank_t     (chg_iqc_bank_t),
    .econst_t   (chg_iqc_econst_t),
    .clamp_t    (chg_iqc_clamp_t),
    .field_wr_t (chg_iqc_field_wr_t),
    .bank_cmd_t (chg_iqc_bank_cmd_t)
  ) bank (
    .clk            (clk),
    .rst_n          (rst_n),
    .swap_load      (swap_load),
    .sw_wr          (sw_wr),
    .commit         (commit),
    .clamp_staged   (clamp_staged),
    .eng_wr         (eng_wr),
    .cmd            (cmd),
    .active         (active),
    .active_e       (active_e),
    .shadow         (shadow),
    .last_good      (last_good),
    .clamp_force    (clamp_force),
    .swap_pending   (swap_pending),
    .commit_pending (commit_pending),
    .swap_ready     (swap_ready)
  );

  // ==========================================================================
  // Reference state
  // ==========================================================================

  // banks as the specification holds them
  int     m_active[MAX_FIELDS];
  int     m_shadow[MAX_FIELDS];
  int     m_good[MAX_FIELDS];
  int     m_clamp[4];
  int     m_staged[4];
  bit     m_pending;
  bit     m_commit_pending;
  bit     m_written;

  // guard and step state before and after the running sequence
  int     engine_now[ENGINE_WORDS];
  int     engine_next[ENGINE_WORDS];

  // running sequence
  bit     seq_active;
  longint snap_cycle;
  longint done_cycle;
  longint figures_cycle;
  int     figures_seen;
  int     err_seen;
  longint exp_metric;
  int     exp_outcome[OUT_WORDS];
  longint exp_errors[MAX_FIELDS];
  int     exp_shifts[MAX_FIELDS];
  int     exp_values[MAX_FIELDS];
  int     exp_shadow[MAX_FIELDS];

  // edge events sampled in the cycle
  bit     edge_reset;
  bit     edge_swap;
  bit     edge_done;
  bit     edge_commit;
  bit     edge_sw;
  bit     edge_eng;
  int     edge_sw_field;
  int     edge_sw_value;
  bit     seen_ready;

  // stimulus
  int     period_i[PERIOD_MAX];
  int     period_q[PERIOD_MAX];
  longint sums[SUM_WORDS];

  // context of the running sequence, shown with its first mismatch
  string  context_text;
  bit     context_shown;
  int     contexts;

  bit     trace;

  longint cycle;
  int     compared;
  int     mismatches;
  int     sequences;
  string  seed_name;

  // coverage
  int     reason_seen[4];
  int     taps_seen[2];
  int     offsets_only;
  int     reverts;
  int     reverts_again;
  bit     reverted;
  int     goods;
  int     bads;
  int     gear_ups;
  int     gear_downs;
  int     clamp_hits;
  int     commits;
  int     commits_in_sequence;
  int     swaps;
  int     sw_writes;
  int     eng_writes;
  int     qualified;
  int     improper_bad;

  // ==========================================================================
  // Field access
  // ==========================================================================

  function automatic int field_of(chg_iqc_bank_t b, int f);
    if (f == 0)
      return int'(b.d_i);
    if (f == 1)
      return int'(b.d_q);
    if (f % 2 == 0)
      return int'(b.w[(f - 2) / 2].re);
    return int'(b.w[(f - 3) / 2].im);
  endfunction

  function automatic int clamp_of(chg_iqc_clamp_t clamp, int word);
    return word % 2 == 0 ? int'(clamp[word / 2].min) : int'(clamp[word / 2].max);
  endfunction

  function automatic chg_iqc_clamp_t clamp_pack(int words[4]);
    chg_iqc_clamp_t clamp;
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      clamp[cls].min = C'(words[2 * cls]);
      clamp[cls].max = C'(words[2 * cls + 1]);
    end
    return clamp;
  endfunction

  function automatic int limit(int value, int low, int high);
    if (value < low)
      value = low;
    if (value > high)
      value = high;
    return value;
  endfunction

  function automatic int class_of(int f);
    return f < 2 ? CLASS_OFFSET : CLASS_TAP;
  endfunction

  // taps of the last-good bank with the block's new offsets
  function automatic void reverted_bank(input int good[MAX_FIELDS], output int bank[MAX_FIELDS]);
    for (int f = 0; f < MAX_FIELDS; f++)
      bank[f] = class_of(f) == CLASS_OFFSET ? exp_values[f] : good[f];
  endfunction

  function automatic int step_word(step_cfg_t step);
    return int'(step.q_min) | (int'(step.q_max) << 8) | (int'(step.q_init) << 16);
  endfunction

  function automatic void gear_words_of(blk_cfg_t cfg, output int words[14]);
    for (int g = 0; g < 2; g++) begin
      words[7 * g]     = int'(cfg.gears[g].block_log2) | (int'(cfg.gears[g].up_run) << 8)
                         | (int'(cfg.gears[g].leak_shift) << 16);
      words[7 * g + 1] = step_word(cfg.gears[g].sign_step[CLASS_OFFSET]);
      words[7 * g + 2] = step_word(cfg.gears[g].sign_step[CLASS_TAP]);
      words[7 * g + 3] = step_word(cfg.gears[g].mag_step[CLASS_OFFSET]);
      words[7 * g + 4] = step_word(cfg.gears[g].mag_step[CLASS_TAP]);
      words[7 * g + 5] = int'(cfg.gears[g].good_bound);
      words[7 * g + 6] = int'(cfg.gears[g].bad_bound);
    end
  endfunction

  function automatic int qual_word_of(qual_cfg_t qual);
    return int'({qual.acq_updates, qual.revert_count, qual.improper_shift, 1'b0, qual.low_power});
  endfunction

  // ==========================================================================
  // Checking
  // ==========================================================================

  function automatic void compare(string what, longint seen, longint expected);
    compared++;
    if (seen != expected) begin
      mismatches++;
      if (mismatches <= (trace ? SHOW_DEBUG : SHOW_MAX))
        $display("ERROR cycle %0d sequence %0d: %s is %0d, expected %0d",
                 cycle, sequences, what, seen, expected);
      if (!context_shown && contexts < 3 && context_text != "") begin
        $display("%s", context_text);
        context_shown = 1'b1;
        contexts++;
      end
    end
  endfunction

  function automatic void mirror_reset();
    reverted = 1'b0;
    for (int f = 0; f < MAX_FIELDS; f++) begin
      m_active[f] = 0;
      m_shadow[f] = 0;
      m_good[f]   = 0;
    end
    for (int word = 0; word < 4; word++)
      m_clamp[word] = word % 2 == 0 ? COEF_MIN : COEF_MAX;
    for (int word = 0; word < ENGINE_WORDS; word++) begin
      engine_now[word]  = 0;
      engine_next[word] = 0;
    end
    m_pending        = 1'b0;
    m_commit_pending = 1'b0;
    m_written        = 1'b0;
    seq_active       = 1'b0;
  endfunction

  function automatic void check_banks();
    int     bank_words[MAX_FIELDS];
    longint e[2];

    for (int f = 0; f < F; f++) begin
      int now = field_of(shadow, f);
      compare($sformatf("active field %0d", f), field_of(active, f), m_active[f]);
      compare($sformatf("last-good field %0d", f), field_of(last_good, f), m_good[f]);
      // the shadow may show old or new values while the sequence runs
      if (!(seq_active && cycle > snap_cycle) || (now != m_shadow[f] && now != exp_shadow[f]))
        compare($sformatf("shadow field %0d", f), now, m_shadow[f]);
      bank_words[f] = m_active[f];
    end
    for (int f = F; f < MAX_FIELDS; f++)
      bank_words[f] = 0;
    for (int word = 0; word < 4; word++)
      compare($sformatf("clamp in force %0d", word), clamp_of(clamp_force, word), m_clamp[word]);

    chg_iqc_ref_econst(W, C, T, bank_words, e);
    compare("active eI", longint'(active_e.i), e[0]);
    compare("active eQ", longint'(active_e.q), e[1]);
    compare("swap_pending", swap_pending, m_pending);
    compare("commit_pending", commit_pending, m_commit_pending);
    compare("swap_ready", swap_ready, m_pending && !m_written);
  endfunction

  function automatic void check_sequence();
    bit in_sequence = seq_active && cycle > snap_cycle && cycle <= done_cycle;

    compare("done", done, seq_active && cycle == done_cycle);
    compare("cmd.valid", cmd.valid, seq_active && cycle == done_cycle);

    if (figures.valid) begin
      compare("figures inside the sequence", in_sequence && cycle < done_cycle, 1);
      compare("figures count", figures_seen, 0);
      compare("reasons", figures.reasons, exp_outcome[OUT_REASONS]);
      compare("metric", longint'(figures.metric), exp_metric);
      figures_seen++;
      figures_cycle = cycle;
    end

    compare("decision.valid", decision.valid, in_sequence && figures_seen != 0 && cycle > figures_cycle);
    if (decision.valid && in_sequence) begin
      compare("decision taps", decision.taps, exp_outcome[OUT_TAPS]);
      compare("decision offsets", decision.offsets, exp_outcome[OUT_OFFSETS]);
      compare("decision revert", decision.revert, exp_outcome[OUT_REVERT]);
      compare("decision good", decision.good, exp_outcome[OUT_GOOD]);
      compare("decision gear", decision.gear, exp_outcome[OUT_GEAR]);
      compare("decision new_gear", decision.new_gear, exp_outcome[OUT_NEW_GEAR]);
    end

    if (err.valid) begin
      compare("error beat inside the sequence", in_sequence, 1);
      if (err_seen < F) begin
        compare("error field", err.field, err_seen);
        compare("error last", err.last, err_seen == F - 1);
        compare($sformatf("error of field %0d", err_seen), longint'(err.error), exp_errors[err_seen]);
        compare($sformatf("shift of field %0d", err_seen), longint'(err.shift), exp_shifts[err_seen]);
      end else begin
        compare("error beats", err_seen + 1, F);
      end
      err_seen++;
    end

    if (eng_wr.valid) begin
      compare("engine write inside the sequence", in_sequence, 1);
      compare("engine write of an updating block", exp_outcome[OUT_WRITE] || exp_outcome[OUT_REVERT], 1);
      compare("engine write field", eng_wr.field < F, 1);
      if (eng_wr.field < F &&
          (exp_outcome[OUT_WRITE] || (exp_outcome[OUT_REVERT] && class_of(int'(eng_wr.field)) == CLASS_OFFSET)))
        compare($sformatf("engine write of field %0d", eng_wr.field), longint'(eng_wr.value),
                exp_values[eng_wr.field]);
      eng_writes++;
    end

    if (cmd.valid && seq_active && cycle == done_cycle) begin
      compare("cmd.swap", cmd.swap, exp_outcome[OUT_SWAP]);
      compare("cmd.keep_good", cmd.keep_good, exp_outcome[OUT_KEEP_GOOD]);
      compare("cmd.revert", cmd.revert, exp_outcome[OUT_REVERT]);
      compare("figures in the sequence", figures_seen, 1);
      compare("error beats in the sequence", err_seen, F);
    end

    compare("gear", gear, engine_now[ENGINE_GEAR]);
    compare("armed", armed, engine_now[ENGINE_ARMED]);
    compare("bad_run", bad_run, engine_now[ENGINE_BAD_RUN]);
  endfunction

  function automatic void check_cycle();
    edge_reset = !rst_n;
    if (!rst_n)
      mirror_reset();
    check_banks();
    check_sequence();
    edge_swap     = rst_n && swap_load;
    edge_done     = rst_n && seq_active && cycle == done_cycle;
    edge_commit   = rst_n && commit;
    edge_sw       = rst_n && sw_wr.valid;
    edge_eng      = rst_n && eng_wr.valid;
    edge_sw_field = int'(sw_wr.field);
    edge_sw_value = int'(sw_wr.value);
    seen_ready    = swap_ready;
    if (trace && (edge_swap || edge_done || edge_commit || edge_sw || edge_eng || swap_ready || figures.valid))
      $display("trace cycle %0d: swap_load %0d done %0d commit %0d sw %0d eng %0d:%0d=%0d ready %0d pending %0d figures %0d",
               cycle, edge_swap, edge_done, edge_commit, edge_sw, edge_eng, eng_wr.field, eng_wr.value,
               swap_ready, swap_pending, figures.valid);
  endfunction

  // effect of the edge that ends the cycle
  function automatic void apply_edge();
    int active_before[MAX_FIELDS];
    int good_before[MAX_FIELDS];
    bit written = 1'b0;

    if (edge_reset)
      return;
    active_before = m_active;
    good_before   = m_good;

    if (edge_swap) begin
      m_active         = m_shadow;
      m_pending        = 1'b0;
      m_commit_pending = 1'b0;
      swaps++;
    end

    if (edge_done) begin
      if (exp_outcome[OUT_KEEP_GOOD])
        m_good = active_before;
      // new values arrive through the engine writes, a revert copies the taps at this edge
      if (exp_outcome[OUT_REVERT]) begin
        reverted_bank(good_before, m_shadow);
        written  = 1'b1;
      end else if (exp_outcome[OUT_WRITE]) begin
        m_shadow = exp_values;
      end
      // the block's results take effect at this edge, shadow bank included
      if (exp_outcome[OUT_SWAP]) begin
        m_pending = 1'b1;
        written   = 1'b1;
      end
      engine_now = engine_next;
      seq_active = 1'b0;
    end
    if (edge_eng)
      written = 1'b1;

    if (edge_commit) begin
      for (int f = 0; f < F; f++) begin
        int cls = class_of(f);
        m_shadow[f] = limit(m_shadow[f], m_staged[2 * cls], m_staged[2 * cls + 1]);
      end
      m_good           = m_shadow;
      m_clamp          = m_staged;
      m_pending        = 1'b1;
      m_commit_pending = 1'b1;
      written          = 1'b1;
      engine_now[ENGINE_ARMED]    = 0;
      engine_now[ENGINE_BAD_RUN]  = 0;
      engine_next[ENGINE_ARMED]   = 0;
      engine_next[ENGINE_BAD_RUN] = 0;
      reverted                    = 1'b0;
      commits++;
      if (seq_active)
        commits_in_sequence++;
    end

    if (edge_sw) begin
      m_shadow[edge_sw_field] = edge_sw_value;
      written = 1'b1;
      sw_writes++;
    end
    m_written = written;
  endfunction

  // outputs are sampled at the falling edge, inputs change after the rising one
  task automatic tick();
    @(negedge clk);
    check_cycle();
    @(posedge clk);
    apply_edge();
    #1;
    cycle++;
    snap_valid = 1'b0;
    commit     = 1'b0;
    swap_load  = 1'b0;
    sw_wr      = '0;
  endtask

  // ==========================================================================
  // Random figures
  // ==========================================================================

  function automatic real uniform();
    return real'($urandom) / 4294967296.0;
  endfunction

  function automatic real gauss();
    return uniform() + uniform() + uniform() + uniform() - 2.0;
  endfunction

  function automatic int sample_clip(real value);
    longint whole = longint'(value);
    if (whole > SAMPLE_MAX) return SAMPLE_MAX;
    if (whole < SAMPLE_MIN) return SAMPLE_MIN;
    return int'(whole);
  endfunction

  // signed value below 2^bits in magnitude, bits of any size up to top
  function automatic longint random_wide(int top);
    longint value = {$urandom, $urandom};
    int     bits = $urandom_range(top);
    return value >>> (63 - bits);
  endfunction

  function automatic int random_coef(int spread);
    case (spread)
      0:       return int'($urandom_range(64)) - 32;
      1:       return int'($urandom_range(COEF_MAX)) - int'($urandom_range(COEF_MAX + 1));
      default: return $urandom_range(1) ? COEF_MAX : COEF_MIN;
    endcase
  endfunction

  function automatic step_cfg_t random_step(step_cfg_t step);
    int top = C - 2;
    case ($urandom_range(5))
      0: begin
        step.q_min  = Q_W'($urandom_range(top));
        step.q_max  = Q_W'($urandom_range(top));
        step.q_init = Q_W'($urandom_range(top));
      end
      1: begin
        step.q_min  = Q_W'($urandom_range(2));
        step.q_max  = Q_W'($urandom_range(top, top > 4 ? top - 4 : 0));
        step.q_init = Q_W'($urandom_range(int'(step.q_max), int'(step.q_min)));
      end
      default: ;
    endcase
    return step;
  endfunction

  function automatic longint random_bound();
    case ($urandom_range(5))
      0:       return $urandom_range(2000);
      1:       return $urandom_range(32'h0004_0000);
      2:       return $urandom;
      default: return -1;
    endcase
  endfunction

  function automatic gear_cfg_t random_gear(bit tracking, int block_log2);
    gear_cfg_t g = gear_reset(CFG, tracking);
    longint    bound;

    g.block_log2 = SHIFT_W'(block_log2);
    if ($urandom_range(2) == 0)
      g.up_run = RUN_W'($urandom_range(7));
    case ($urandom_range(5))
      0:       g.leak_shift = '0;
      1:       g.leak_shift = SHIFT_W'($urandom_range(31));
      2:       g.leak_shift = SHIFT_W'($urandom_range(1, 4));
      default: ;
    endcase
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      g.sign_step[cls] = random_step(g.sign_step[cls]);
      g.mag_step[cls]  = random_step(g.mag_step[cls]);
    end
    bound = random_bound();
    if (bound >= 0)
      g.good_bound = BOUND_W'(bound);
    bound = random_bound();
    if (bound >= 0)
      g.bad_bound = BOUND_W'(bound);
    return g;
  endfunction

  function automatic qual_cfg_t random_qual();
    qual_cfg_t q = qual_reset(CFG);
    if ($urandom_range(3) == 0)
      q.low_power = 7'(int'($urandom_range(12)) - 6 + int'(q.low_power));
    if ($urandom_range(7) == 0)
      q.low_power = 7'($urandom);
    if ($urandom_range(3) == 0)
      q.improper_shift = 4'($urandom_range(15));
    case ($urandom_range(5))
      0:       q.revert_count = 4'($urandom_range(15));
      1, 2, 3: q.revert_count = 4'($urandom_range(1, 2));
      default: ;
    endcase
    case ($urandom_range(5))
      0, 1:    q.acq_updates = 16'($urandom_range(1, 6));
      2:       q.acq_updates = 16'($urandom_range(0, 2));
      3:       q.acq_updates = 16'($urandom);
      default: ;
    endcase
    return q;
  endfunction

  // ==========================================================================
  // Snapshots
  // ==========================================================================

  // One period of 2^p output samples of the given kind.
  function automatic void make_period(kind_t kind, int p);
    int  count     = 1 << p;
    bit  loud      = kind inside {KIND_NOISE, KIND_TONE, KIND_DELAYED_IMAGE} && $urandom_range(3) != 0;
    real amplitude = loud ? 2.0 ** (real'($urandom_range(W - 3, W / 2)) + uniform())
                            : 2.0 ** (real'($urandom_range(W - 2, 1)) + uniform());
    real image     = $urandom_range(3) == 0 ? 0.0 : 0.15 * uniform() ** 3;
    int  delay     = $urandom_range(T - 1);
    real offset_i  = $urandom_range(1) ? 0.0 : amplitude * 0.2 * (uniform() - 0.5);
    real offset_q  = $urandom_range(1) ? 0.0 : amplitude * 0.2 * (uniform() - 0.5);
    real radius    = 0.95 * uniform();
    real angle     = 6.283185307 * uniform();
    real freq      = uniform() - 0.5;
    real x_i[PERIOD_MAX];
    real x_q[PERIOD_MAX];
    real state_i   = 0.0;
    real state_q   = 0.0;

    // white input, so the image shows at its lag and not at lag 0
    if (kind == KIND_DELAYED_IMAGE) begin
      image  = 0.3 + 0.6 * uniform();
      delay  = $urandom_range(T - 1, 1);
      radius = 0.0;
    end

    // warm-up so the filter is settled over the period
    for (int n = -32; n < count; n++) begin
      real next_i;
      real next_q;
      real white_i = amplitude * gauss();
      real white_q = amplitude * gauss();
      next_i  = radius * ($cos(angle) * state_i - $sin(angle) * state_q) + white_i;
      next_q  = radius * ($sin(angle) * state_i + $cos(angle) * state_q) + white_q;
      state_i = next_i;
      state_q = next_q;
      if (n >= 0) begin
        x_i[n] = state_i * (1.0 - radius);
        x_q[n] = state_q * (1.0 - radius);
        if (kind == KIND_TONE || kind == KIND_HALF_RATE) begin
          real phase = 6.283185307 * (kind == KIND_HALF_RATE ? 0.5 : freq) * real'(n) + angle;
          x_i[n] = amplitude * $cos(phase);
          x_q[n] = kind == KIND_HALF_RATE ? 0.0 : amplitude * $sin(phase);
        end
      end
    end

    for (int n = 0; n < count; n++) begin
      int  back = (n - delay) & (count - 1);
      real z_i  = x_i[n] + image * x_i[back] + offset_i;
      real z_q  = x_q[n] - image * x_q[back] + offset_q;
      case (kind)
        KIND_REAL:       begin period_i[n] = sample_clip(z_i); period_q[n] = $urandom_range(1) ? 0 : period_i[n]; end
        KIND_DC:         begin period_i[n] = sample_clip(offset_i + amplitude); period_q[n] = sample_clip(offset_q); end
        KIND_ZERO:       begin period_i[n] = 0; period_q[n] = 0; end
        KIND_TINY:       begin
                           period_i[n] = $urandom_range(7) == 0 ? int'($urandom_range(2)) - 1 : 0;
                           period_q[n] = $urandom_range(7) == 0 ? int'($urandom_range(2)) - 1 : 0;
                         end
        KIND_FULL_SCALE: begin
                           period_i[n] = $urandom_range(1) ? SAMPLE_MAX : SAMPLE_MIN;
                           period_q[n] = $urandom_range(1) ? SAMPLE_MAX : SAMPLE_MIN;
                         end
        default:         begin period_i[n] = sample_clip(z_i); period_q[n] = sample_clip(z_q); end
      endcase
    end
  endfunction

  // Sums of a window of 2^total samples made of the period repeated, so the
  // lags reach into the period before and the sums are consistent.
  function automatic void period_sums(int p, int total);
    int count = 1 << p;
    for (int word = 0; word < SUM_WORDS; word++)
      sums[word] = 0;
    for (int n = 0; n < count; n++) begin
      longint z_i = period_i[n];
      longint z_q = period_q[n];
      sums[0] += z_i;
      sums[1] += z_q;
      for (int k = 0; k < T; k++) begin
        int back = (n - k) & (count - 1);
        sums[2 + k]         += z_i * longint'(period_i[back]);
        sums[2 + T + k]     += z_q * longint'(period_q[back]);
        sums[2 + 2 * T + k] += z_i * longint'(period_q[back]);
        sums[2 + 3 * T + k] += z_q * longint'(period_i[back]);
      end
    end
    for (int word = 0; word < 2 + 4 * T; word++)
      sums[word] = sums[word] <<< (total - p);
  endfunction

  // Raw sums within what a window of 2^total samples can hold.
  function automatic void raw_sums(int total);
    int mean_top = W - 1 + total;
    int lag_top  = 2 * W - 2 + total;
    for (int word = 0; word < SUM_WORDS; word++)
      sums[word] = 0;
    sums[0] = random_wide(mean_top);
    sums[1] = random_wide(mean_top);
    for (int word = 2; word < 2 + 4 * T; word++)
      sums[word] = random_wide(lag_top);
    if ($urandom_range(1)) begin
      if (sums[2] < 0) sums[2] = -sums[2];
      if (sums[2 + T] < 0) sums[2 + T] = -sums[2 + T];
    end
  endfunction

  function automatic chg_iqc_snap_t snap_of(int clip_count, int sat_count);
    chg_iqc_snap_t value;
    value.sum_i = MEAN_W'(sums[0]);
    value.sum_q = MEAN_W'(sums[1]);
    for (int k = 0; k < T; k++) begin
      value.lag[k].ii = LAG_W'(sums[2 + k]);
      value.lag[k].qq = LAG_W'(sums[2 + T + k]);
      value.lag[k].iq = LAG_W'(sums[2 + 2 * T + k]);
      value.lag[k].qi = LAG_W'(sums[2 + 3 * T + k]);
    end
    value.clip_count = COUNT_W'(clip_count);
    value.sat_count  = COUNT_W'(sat_count);
    return value;
  endfunction

  // ==========================================================================
  // Bank traffic between sequences
  // ==========================================================================

  function automatic void random_clamps();
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      int a = random_coef($urandom_range(1));
      int b = random_coef(1);
      // a commit over an inverted clamp is refused, so the bank never sees one
      if ($urandom_range(9) < 4) begin
        a = COEF_MIN;
        b = COEF_MAX;
      end else if (a > b) begin
        int swap_value = a;
        a = b;
        b = swap_value;
      end
      m_staged[2 * cls]     = a;
      m_staged[2 * cls + 1] = b;
    end
    clamp_staged = clamp_pack(m_staged);
  endfunction

  task automatic take_swap();
    int waited = 0;
    repeat ($urandom_range(1, 6)) tick();
    while (!seen_ready && waited < 50) begin
      tick();
      waited++;
    end
    compare("swap_ready after a request", seen_ready, 1);
    swap_load = 1'b1;
    tick();
    repeat ($urandom_range(1, 3)) tick();
  endtask

  task automatic bank_traffic();
    int writes = $urandom_range(3) == 0 ? $urandom_range(1, 2 * F) : 0;

    if (m_pending)
      take_swap();
    for (int k = 0; k < writes; k++) begin
      sw_wr.valid = 1'b1;
      sw_wr.field = FIELD_W'($urandom_range(F - 1));
      sw_wr.value = C'(random_coef($urandom_range(2)));
      tick();
      if ($urandom_range(2) == 0)
        tick();
    end
    if (writes != 0 && $urandom_range(2) != 0) begin
      random_clamps();
      tick();
      commit = 1'b1;
      tick();
      take_swap();
    end
  endtask

  // ==========================================================================
  // One sequence
  // ==========================================================================

  // Half the blocks lean toward the guard's next step: a clean block while it
  // is not armed, a strong delayed image once it is, so reverts happen in both
  // gears.
  function automatic kind_t pick_kind();
    int roll = $urandom_range(99);
    if (roll < 30)
      return engine_now[ENGINE_ARMED] ? KIND_DELAYED_IMAGE : KIND_NOISE;
    if (roll < 50)
      return $urandom_range(1) ? KIND_NOISE : KIND_TONE;
    return kind_t'($urandom_range(KIND_COUNT - 1));
  endfunction

  task automatic run_sequence(int index);
    kind_t     kind = pick_kind();
    blk_cfg_t  cfg;
    int        gear_words[14];
    int        clamp_words[4];
    int        total;
    int        p;
    int        clip_count;
    int        sat_count;
    int        commit_at = -1;
    longint    start;

    // settings of the block
    cfg.enabled   = $urandom_range(7) != 0;
    cfg.magnitude = $urandom_range(1);
    cfg.gear      = $urandom_range(9) == 0 ? !engine_now[ENGINE_GEAR] : engine_now[ENGINE_GEAR];
    for (int g = 0; g < 2; g++)
      cfg.gears[g] = random_gear(g[0], $urandom_range(3) == 0 ? $urandom_range(8, 24) : $urandom_range(8, 10));
    cfg.qual = random_qual();
    total = int'(cfg.gears[cfg.gear].block_log2) + SAMPLE_LOG2;

    // window sums
    if (kind == KIND_RAW) begin
      raw_sums(total);
    end else begin
      p = $urandom_range(total < 8 ? total : 8, 2);
      make_period(kind, p);
      period_sums(p, total);
    end
    case ($urandom_range(4))
      0:       clip_count = $urandom_range(total > 20 ? 1 << 20 : 1 << total);
      1:       clip_count = int'(cfg.qual.clip_limit) + int'($urandom_range(2)) - 1;
      default: clip_count = 0;
    endcase
    if ($urandom_range(3) == 0)
      cfg.qual.clip_limit = COUNT_W'($urandom_range(40));
    sat_count = $urandom_range(1000);

    // expectations
    gear_words_of(cfg, gear_words);
    clamp_words = m_clamp;
    engine_next = engine_now;
    exp_metric = chg_iqc_ref_block(S, W, T, C, cfg.enabled, cfg.magnitude, cfg.gear, gear_words,
                                   qual_word_of(cfg.qual), int'(cfg.qual.clip_limit), sums,
                                   clip_count, sat_count, engine_next, m_active, m_good, clamp_words,
                                   exp_errors, exp_shifts, exp_values, exp_outcome);
    if (exp_outcome[OUT_REVERT])
      reverted_bank(m_good, exp_shadow);
    else if (exp_outcome[OUT_WRITE])
      exp_shadow = exp_values;
    else
      exp_shadow = m_shadow;

    context_text  = describe(kind, cfg, gear_words, clip_count, sat_count);
    context_shown = 1'b0;
    if (trace)
      $display("trace sequence %0d\n%s", sequences, context_text);

    // a commit may meet the sequence of a block that was not enabled
    if (!cfg.enabled && !m_pending && $urandom_range(2) == 0)
      commit_at = $urandom_range(SNAP_TO_DONE, 1);

    // snapshot
    repeat ($urandom_range(1, 4)) tick();
    snap          = snap_of(clip_count, sat_count);
    win_cfg       = cfg;
    snap_valid    = 1'b1;
    seq_active    = 1'b1;
    snap_cycle    = cycle;
    done_cycle    = cycle + SNAP_TO_DONE;
    figures_seen  = 0;
    err_seen      = 0;
    figures_cycle = -1;
    start         = cycle;

    if (index == RESET_AT) begin
      repeat ($urandom_range(5, SNAP_TO_DONE - 5)) tick();
      rst_n = 1'b0;
      repeat (2) tick();
      rst_n = 1'b1;
      repeat (SNAP_TO_DONE + 10) tick();
      return;
    end

    while (cycle <= done_cycle) begin
      if (commit_at >= 0 && cycle == start + commit_at) begin
        random_clamps();
        commit = 1'b1;
      end
      tick();
    end
    sequences++;
    tally();
    context_text = "";
  endtask

  function automatic string describe(kind_t kind, blk_cfg_t cfg, int gear_words[14], int clip_count,
                                     int sat_count);
    string text;
    text = $sformatf("  context: kind %s enabled %0d magnitude %0d start gear %0d qual 0x%08X clip_limit %0d clip %0d sat %0d",
                     kind.name(), cfg.enabled, cfg.magnitude, cfg.gear, qual_word_of(cfg.qual),
                     cfg.qual.clip_limit, clip_count, sat_count);
    text = {text, "\n  gear words:"};
    foreach (gear_words[word]) text = {text, $sformatf(" 0x%0X", gear_words[word])};
    text = {text, "\n  sums:"};
    for (int word = 0; word < 2 + 4 * T; word++) text = {text, $sformatf(" %0d", sums[word])};
    text = {text, $sformatf("\n  engine: gear %0d armed %0d bad_run %0d updates %0d q/last/run:",
                            engine_now[0], engine_now[1], engine_now[2], engine_now[3])};
    for (int f = 0; f < F; f++)
      text = {text, $sformatf(" %0d/%0d/%0d", engine_now[4 + f], engine_now[4 + MAX_FIELDS + f],
                              engine_now[4 + 2 * MAX_FIELDS + f])};
    text = {text, "\n  active:"};
    for (int f = 0; f < F; f++) text = {text, $sformatf(" %0d", m_active[f])};
    text = {text, "\n  last good:"};
    for (int f = 0; f < F; f++) text = {text, $sformatf(" %0d", m_good[f])};
    text = {text, $sformatf("\n  clamps: %0d %0d %0d %0d", m_clamp[0], m_clamp[1], m_clamp[2], m_clamp[3])};
    text = {text, $sformatf("\n  expected: metric %0d reasons %0d taps %0d offsets %0d revert %0d good %0d values:",
                            exp_metric, exp_outcome[OUT_REASONS], exp_outcome[OUT_TAPS],
                            exp_outcome[OUT_OFFSETS], exp_outcome[OUT_REVERT], exp_outcome[OUT_GOOD])};
    for (int f = 0; f < F; f++) text = {text, $sformatf(" %0d", exp_values[f])};
    text = {text, "\n  errors/shifts:"};
    for (int f = 0; f < F; f++) text = {text, $sformatf(" %0d/%0d", exp_errors[f], exp_shifts[f])};
    return text;
  endfunction

  function automatic void tally();
    for (int reason = 0; reason < 4; reason++)
      reason_seen[reason] += (exp_outcome[OUT_REASONS] >> reason) & 1;
    if (exp_outcome[OUT_TAPS])
      taps_seen[win_cfg.magnitude]++;
    offsets_only += exp_outcome[OUT_OFFSETS] && !exp_outcome[OUT_TAPS];
    qualified    += exp_outcome[OUT_QUALIFIED];
    improper_bad += exp_outcome[OUT_JUDGED] && !exp_outcome[OUT_QUALIFIED] && exp_outcome[OUT_BAD];
    reverts      += exp_outcome[OUT_REVERT];
    goods        += exp_outcome[OUT_GOOD];
    bads         += exp_outcome[OUT_BAD];
    gear_ups     += exp_outcome[OUT_NEW_GEAR] > exp_outcome[OUT_GEAR];
    gear_downs   += exp_outcome[OUT_NEW_GEAR] < exp_outcome[OUT_GEAR];

    // a revert with no good block, commit or reset since the previous one
    if (exp_outcome[OUT_REVERT]) begin
      reverts_again += reverted;
      reverted       = 1'b1;
    end else if (exp_outcome[OUT_GOOD]) begin
      reverted = 1'b0;
    end

    if (exp_outcome[OUT_WRITE])
      for (int f = 0; f < F; f++) begin
        int cls = class_of(f);
        if (exp_values[f] != m_active[f] &&
            (exp_values[f] == m_clamp[2 * cls] || exp_values[f] == m_clamp[2 * cls + 1]))
          clamp_hits++;
      end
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
    string coverage;

    if (!$value$plusargs("seed_name=%s", seed_name))
      seed_name = "default";
    trace = $test$plusargs("trace");
    process::self().srandom(hash(seed_name));

    cycle        = 0;
    rst_n        = 1'b0;
    snap         = '0;
    snap_valid   = 1'b0;
    win_cfg      = '0;
    commit       = 1'b0;
    swap_load    = 1'b0;
    sw_wr        = '0;
    for (int word = 0; word < 4; word++)
      m_staged[word] = word % 2 == 0 ? COEF_MIN : COEF_MAX;
    clamp_staged = clamp_pack(m_staged);
    mirror_reset();
    repeat (3) tick();
    rst_n = 1'b1;
    repeat (2) tick();

    for (int index = 0; index < SEQUENCES; index++) begin
      bank_traffic();
      run_sequence(index);
      if (m_pending && $urandom_range(3) != 0)
        take_swap();
    end
    repeat (4) tick();

    coverage = $sformatf({"reasons %0d %0d %0d %0d qualified %0d taps magnitude %0d sign %0d",
                          " offsets only %0d good %0d bad %0d (%0d improper) reverts %0d (%0d again)",
                          " gear up %0d down %0d"},
                         reason_seen[0], reason_seen[1], reason_seen[2], reason_seen[3], qualified,
                         taps_seen[1], taps_seen[0], offsets_only, goods, bads, improper_bad, reverts,
                         reverts_again, gear_ups, gear_downs);
    $display("coverage: %s", coverage);
    $display("coverage: clamp hits %0d commits %0d (%0d in a sequence) swaps %0d software writes %0d engine writes %0d",
             clamp_hits, commits, commits_in_sequence, swaps, sw_writes, eng_writes);

    if (compared == 0 || sequences == 0)
      $display("FAIL chg_iqc_seq_tb seed %s: nothing compared", seed_name);
    else if (reason_seen[0] == 0 || reason_seen[1] == 0 || reason_seen[2] == 0 || reason_seen[3] == 0)
      $display("FAIL chg_iqc_seq_tb seed %s: a freeze reason never held over %0d sequences",
               seed_name, sequences);
    else if (taps_seen[0] == 0 || taps_seen[1] == 0 || offsets_only == 0)
      $display("FAIL chg_iqc_seq_tb seed %s: an update form never ran", seed_name);
    else if (goods == 0 || reverts == 0 || reverts_again == 0 || gear_ups == 0 || gear_downs == 0 ||
             improper_bad == 0)
      $display("FAIL chg_iqc_seq_tb seed %s: a guard outcome never happened", seed_name);
    else if (clamp_hits == 0 || commits_in_sequence == 0 || swaps == 0)
      $display("FAIL chg_iqc_seq_tb seed %s: clamps, commits or swaps not exercised", seed_name);
    else if (mismatches != 0)
      $display("FAIL chg_iqc_seq_tb seed %s: %0d of %0d comparisons failed over %0d sequences",
               seed_name, mismatches, compared, sequences);
    else
      $display("PASS chg_iqc_seq_tb seed %s: %0d comparisons over %0d sequences",
               seed_name, compared, sequences);
    $finish;
  end

endmodule
