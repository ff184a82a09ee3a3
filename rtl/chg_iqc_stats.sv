// ============================================================================
// chg_iqc_stats.sv : lag-product statistics and snapshot of the I/Q corrector
// ============================================================================

module chg_iqc_stats #(
    parameter chg_iqc_pkg::chg_iqc_cfg_t CFG    = chg_iqc_pkg::CFG_SELECTED,
    parameter type                       out_t  = logic,
    parameter type                       snap_t = logic
) (
    input  logic  clk,
    input  logic  rst_n,
    input  out_t  out,        // R6
    output snap_t snap,
    output logic  snap_valid  // first cycle of a new snapshot, E + SNAP_DELAY
);

  import chg_iqc_pkg::*;

  localparam int S = CFG.samples;
  localparam int W = CFG.width;
  localparam int T = CFG.taps;
  localparam int SPAN = span(CFG);
  localparam int PRODUCT_W = 2 * W;
  localparam int BEAT_MEAN_W = W + sample_bits(CFG);
  localparam int BEAT_LAG_W = PRODUCT_W + sample_bits(CFG);
  localparam int BEAT_COUNT_W = $clog2(S + 1);
  localparam int MEAN_W = mean_w(CFG);
  localparam int LAG_W = lag_w(CFG);

  // Each accumulator is split in halves. The carry out of the low half enters
  // the high half with the next beat, and a carry still pending after the
  // last beat is added in the snapshot copy.
  localparam int MEAN_LOW_W = MEAN_W / 2;
  localparam int MEAN_HIGH_W = MEAN_W - MEAN_LOW_W;
  localparam int LAG_LOW_W = LAG_W / 2;
  localparam int LAG_HIGH_W = LAG_W - LAG_LOW_W;

  typedef logic signed [W-1:0] sample_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [BEAT_MEAN_W-1:0] beat_mean_t;
  typedef logic signed [BEAT_LAG_W-1:0] beat_lag_t;
  typedef logic [BEAT_COUNT_W-1:0] beat_count_t;
  typedef logic signed [MEAN_W-1:0] mean_t;
  typedef logic signed [LAG_W-1:0] lag_t;
  typedef logic [COUNT_W-1:0] count_t;

  typedef struct packed {
    logic [MEAN_HIGH_W-1:0] high;
    logic                   carry;
    logic [MEAN_LOW_W-1:0]  low;
  } mean_acc_t;

  typedef struct packed {
    logic [LAG_HIGH_W-1:0] high;
    logic                  carry;
    logic [LAG_LOW_W-1:0]  low;
  } lag_acc_t;

  // ==========================================================================
  // Window
  // ==========================================================================

  // win_i[T-1+s] is sample s of the beat and win_i[T-1+s-k] the k-th valid
  // sample before it. The window moves on valid beats only, so the history
  // reaches across idle beats and is zero after reset.
  sample_t         win_i     [SPAN];
  sample_t         win_q     [SPAN];
  logic    [S-1:0] win_ovr;
  logic    [S-1:0] win_sat;
  logic            win_take;
  logic            win_first;
  logic            win_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_i <= '{default: '0};
      win_q <= '{default: '0};
    end else if (out.valid) begin
      for (int pos = 0; pos < T - 1; pos++) begin
        win_i[pos] <= win_i[pos+S];
        win_q[pos] <= win_q[pos+S];
      end
      for (int s = 0; s < S; s++) begin
        win_i[T-1+s] <= out.z[s].i;
        win_q[T-1+s] <= out.z[s].q;
      end
    end
  end

  always_ff @(posedge clk) begin
    win_ovr <= out.ovr;
    win_sat <= out.sat;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_take  <= 1'b0;
      win_first <= 1'b0;
      win_last  <= 1'b0;
    end else begin
      win_take  <= out.valid && out.tags.acc;
      win_first <= out.valid && out.tags.win_first;
      win_last  <= out.valid && out.tags.win_last;
    end
  end

  // ==========================================================================
  // Products
  // ==========================================================================

  // IQ and QI are the same product at lag 0, so QI starts at lag 1 in every
  // stage and the snapshot copies IQ(0) into QI(0).
  sample_t          prod_i     [    S];
  sample_t          prod_q     [    S];
  product_t         prod_ii    [    T] [S];
  product_t         prod_qq    [    T] [S];
  product_t         prod_iq    [    T] [S];
  product_t         prod_qi    [1:T-1] [S];
  logic     [S-1:0] prod_ovr;
  logic     [S-1:0] prod_sat;
  logic             prod_take;
  logic             prod_first;
  logic             prod_last;

  always_ff @(posedge clk) begin
    for (int s = 0; s < S; s++) begin
      prod_i[s] <= win_i[T-1+s];
      prod_q[s] <= win_q[T-1+s];
      for (int k = 0; k < T; k++) begin
        prod_ii[k][s] <= win_i[T-1+s] * win_i[T-1+s-k];
        prod_qq[k][s] <= win_q[T-1+s] * win_q[T-1+s-k];
        prod_iq[k][s] <= win_i[T-1+s] * win_q[T-1+s-k];
      end
      for (int k = 1; k < T; k++) begin
        prod_qi[k][s] <= win_q[T-1+s] * win_i[T-1+s-k];
      end
    end
    prod_ovr <= win_ovr;
    prod_sat <= win_sat;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_take  <= 1'b0;
      prod_first <= 1'b0;
      prod_last  <= 1'b0;
    end else begin
      prod_take  <= win_take;
      prod_first <= win_first;
      prod_last  <= win_last;
    end
  end

  // ==========================================================================
  // Beat sums
  // ==========================================================================

  beat_mean_t  beat_i_next;
  beat_mean_t  beat_q_next;
  beat_lag_t   beat_ii_next   [    T];
  beat_lag_t   beat_qq_next   [    T];
  beat_lag_t   beat_iq_next   [    T];
  beat_lag_t   beat_qi_next   [1:T-1];
  beat_count_t beat_clip_next;
  beat_count_t beat_sat_next;
  beat_mean_t  beat_i;
  beat_mean_t  beat_q;
  beat_lag_t   beat_ii        [    T];
  beat_lag_t   beat_qq        [    T];
  beat_lag_t   beat_iq        [    T];
  beat_lag_t   beat_qi        [1:T-1];
  beat_count_t beat_clip;
  beat_count_t beat_sat;
  logic        beat_take;
  logic        beat_first;
  logic        beat_last;

  // samples and flags
  always_comb begin
    beat_i_next    = '0;
    beat_q_next    = '0;
    beat_clip_next = '0;
    beat_sat_next  = '0;
    for (int s = 0; s < S; s++) begin
      beat_i_next += BEAT_MEAN_W'(prod_i[s]);
      beat_q_next += BEAT_MEAN_W'(prod_q[s]);
      beat_clip_next += BEAT_COUNT_W'(prod_ovr[s]);
      beat_sat_next += BEAT_COUNT_W'(prod_sat[s]);
    end
  end

  // lag products
  always_comb begin
    for (int k = 0; k < T; k++) begin
      beat_ii_next[k] = '0;
      beat_qq_next[k] = '0;
      beat_iq_next[k] = '0;
      for (int s = 0; s < S; s++) begin
        beat_ii_next[k] += BEAT_LAG_W'(prod_ii[k][s]);
        beat_qq_next[k] += BEAT_LAG_W'(prod_qq[k][s]);
        beat_iq_next[k] += BEAT_LAG_W'(prod_iq[k][s]);
      end
    end
    for (int k = 1; k < T; k++) begin
      beat_qi_next[k] = '0;
      for (int s = 0; s < S; s++) begin
        beat_qi_next[k] += BEAT_LAG_W'(prod_qi[k][s]);
      end
    end
  end

  always_ff @(posedge clk) begin
    beat_i    <= beat_i_next;
    beat_q    <= beat_q_next;
    beat_ii   <= beat_ii_next;
    beat_qq   <= beat_qq_next;
    beat_iq   <= beat_iq_next;
    beat_qi   <= beat_qi_next;
    beat_clip <= beat_clip_next;
    beat_sat  <= beat_sat_next;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_take  <= 1'b0;
      beat_first <= 1'b0;
      beat_last  <= 1'b0;
    end else begin
      beat_take  <= prod_take;
      beat_first <= prod_first;
      beat_last  <= prod_last;
    end
  end

  // ==========================================================================
  // Accumulators
  // ==========================================================================

  // The first beat of a window loads its terms, so a window cut by a restart
  // leaves nothing behind.
  function automatic mean_acc_t mean_add(mean_acc_t sum, beat_mean_t term, logic fresh);
    mean_acc_t              base;
    mean_acc_t              next;
    logic      [MEAN_W-1:0] wide;
    base = fresh ? '0 : sum;
    wide = MEAN_W'(term);
    {next.carry, next.low} = {1'b0, base.low} + {1'b0, wide[MEAN_LOW_W-1:0]};
    next.high = base.high + wide[MEAN_W-1:MEAN_LOW_W] + MEAN_HIGH_W'(base.carry);
    return next;
  endfunction

  function automatic lag_acc_t lag_add(lag_acc_t sum, beat_lag_t term, logic fresh);
    lag_acc_t             base;
    lag_acc_t             next;
    logic     [LAG_W-1:0] wide;
    base = fresh ? '0 : sum;
    wide = LAG_W'(term);
    {next.carry, next.low} = {1'b0, base.low} + {1'b0, wide[LAG_LOW_W-1:0]};
    next.high = base.high + wide[LAG_W-1:LAG_LOW_W] + LAG_HIGH_W'(base.carry);
    return next;
  endfunction

  function automatic mean_t mean_total(mean_acc_t sum);
    return {sum.high + MEAN_HIGH_W'(sum.carry), sum.low};
  endfunction

  function automatic lag_t lag_total(lag_acc_t sum);
    return {sum.high + LAG_HIGH_W'(sum.carry), sum.low};
  endfunction

  mean_acc_t acc_i;
  mean_acc_t acc_q;
  lag_acc_t  acc_ii   [    T];
  lag_acc_t  acc_qq   [    T];
  lag_acc_t  acc_iq   [    T];
  lag_acc_t  acc_qi   [1:T-1];
  count_t    acc_clip;
  count_t    acc_sat;
  logic      acc_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_i    <= '0;
      acc_q    <= '0;
      acc_ii   <= '{default: '0};
      acc_qq   <= '{default: '0};
      acc_iq   <= '{default: '0};
      acc_qi   <= '{default: '0};
      acc_clip <= '0;
      acc_sat  <= '0;
    end else if (beat_take) begin
      acc_i    <= mean_add(acc_i, beat_i, beat_first);
      acc_q    <= mean_add(acc_q, beat_q, beat_first);
      acc_clip <= (beat_first ? '0 : acc_clip) + COUNT_W'(beat_clip);
      acc_sat  <= (beat_first ? '0 : acc_sat) + COUNT_W'(beat_sat);
      for (int k = 0; k < T; k++) begin
        acc_ii[k] <= lag_add(acc_ii[k], beat_ii[k], beat_first);
        acc_qq[k] <= lag_add(acc_qq[k], beat_qq[k], beat_first);
        acc_iq[k] <= lag_add(acc_iq[k], beat_iq[k], beat_first);
      end
      for (int k = 1; k < T; k++) begin
        acc_qi[k] <= lag_add(acc_qi[k], beat_qi[k], beat_first);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_done <= 1'b0;
    end else begin
      acc_done <= beat_take && beat_last;
    end
  end

  // ==========================================================================
  // Snapshot
  // ==========================================================================

  mean_t  snap_i;
  mean_t  snap_q;
  lag_t   snap_ii   [    T];
  lag_t   snap_qq   [    T];
  lag_t   snap_iq   [    T];
  lag_t   snap_qi   [1:T-1];
  count_t snap_clip;
  count_t snap_sat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_i    <= '0;
      snap_q    <= '0;
      snap_ii   <= '{default: '0};
      snap_qq   <= '{default: '0};
      snap_iq   <= '{default: '0};
      snap_qi   <= '{default: '0};
      snap_clip <= '0;
      snap_sat  <= '0;
    end else if (acc_done) begin
      snap_i    <= mean_total(acc_i);
      snap_q    <= mean_total(acc_q);
      snap_clip <= acc_clip;
      snap_sat  <= acc_sat;
      for (int k = 0; k < T; k++) begin
        snap_ii[k] <= lag_total(acc_ii[k]);
        snap_qq[k] <= lag_total(acc_qq[k]);
        snap_iq[k] <= lag_total(acc_iq[k]);
      end
      for (int k = 1; k < T; k++) begin
        snap_qi[k] <= lag_total(acc_qi[k]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_valid <= 1'b0;
    end else begin
      snap_valid <= acc_done;
    end
  end

  always_comb begin
    snap.sum_i      = snap_i;
    snap.sum_q      = snap_q;
    snap.clip_count = snap_clip;
    snap.sat_count  = snap_sat;
    for (int k = 0; k < T; k++) begin
      snap.lag[k].ii = snap_ii[k];
      snap.lag[k].qq = snap_qq[k];
      snap.lag[k].iq = snap_iq[k];
    end
    snap.lag[0].qi = snap_iq[0];
    for (int k = 1; k < T; k++) begin
      snap.lag[k].qi = snap_qi[k];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // The Verilator lint takes a reset named in disable iff as a synchronous use
  // of it, so the checks are disabled through a copy.
  logic check_off;

  assign check_off = !rst_n;

  default clocking @(posedge clk);
  endclocking

  default disable iff (check_off);

  // window, products, beat sums, accumulators, snapshot
  localparam int STAGES = 5;

  if (SNAP_DELAY - LATENCY != STAGES) begin : g_delay_check
    $error("chg_iqc_stats: the stages do not match SNAP_DELAY");
  end

  localparam int CHECK_W = 64;
  localparam longint CHECK_BEATS_MAX = longint'(1) << BLOCK_LOG2_MAX;
  localparam longint CHECK_SAMPLE_MAX = longint'(1) << (W - 1);
  localparam longint CHECK_PRODUCT_MAX = longint'(1) << (2 * W - 2);

  typedef logic signed [CHECK_W-1:0] check_t;

  logic in_take;
  logic in_first;
  logic in_last;

  assign in_take  = out.valid && out.tags.acc;
  assign in_first = out.valid && out.tags.win_first;
  assign in_last  = out.valid && out.tags.win_last;

  // tags at the input
  logic check_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_open <= 1'b0;
    end else if (in_last) begin
      check_open <= 1'b0;
    end else if (in_first) begin
      check_open <= 1'b1;
    end
  end

  a_edges_in_window :
  assert property ((in_first || in_last) |-> out.tags.acc)
  else $error("chg_iqc_stats: window edge on a beat outside the window");

  a_window_opened :
  assert property (in_take && !out.tags.win_first |-> check_open)
  else $error("chg_iqc_stats: window beat without a first beat");

  a_start_outside_window :
  assert property (out.valid && out.tags.blk_start |-> !out.tags.acc)
  else $error("chg_iqc_stats: block start inside the window");

  // snapshot timing
  a_snap_after_last :
  assert property (in_last |-> ##(SNAP_DELAY-LATENCY) snap_valid)
  else $error("chg_iqc_stats: window end without a snapshot");

  a_snap_from_last :
  assert property (snap_valid |-> $past(in_last, SNAP_DELAY - LATENCY))
  else $error("chg_iqc_stats: snapshot without a window end");

  // The previous snapshot is kept in a reset register rather than taken with
  // $stable, which would compare across a reset of a single edge.
  snap_t check_snap_prev;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_snap_prev <= '0;
    end else begin
      check_snap_prev <= snap;
    end
  end

  a_snap_held :
  assert property (!snap_valid |-> snap == check_snap_prev)
  else $error("chg_iqc_stats: snapshot changed between window ends");

  // Every sum is formed again with one 64-bit adder. The split sum must match
  // it, and the exact sum must fit the accumulator width.
  function automatic logic fits(check_t value, int width);
    check_t upper;
    upper = value >>> (width - 1);
    return (upper == check_t'(0)) || (upper == -check_t'(1));
  endfunction

  function automatic logic in_bound(check_t value, longint limit);
    return (value <= limit) && (value >= -limit);
  endfunction

  check_t check_i;
  check_t check_q;
  check_t check_ii    [T];
  check_t check_qq    [T];
  check_t check_iq    [T];
  check_t check_qi    [T];
  check_t check_beats;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_i     <= '0;
      check_q     <= '0;
      check_ii    <= '{default: '0};
      check_qq    <= '{default: '0};
      check_iq    <= '{default: '0};
      check_qi    <= '{default: '0};
      check_beats <= '0;
    end else if (beat_take) begin
      check_i     <= (beat_first ? '0 : check_i) + CHECK_W'(beat_i);
      check_q     <= (beat_first ? '0 : check_q) + CHECK_W'(beat_q);
      check_beats <= (beat_first ? '0 : check_beats) + 1;
      for (int k = 0; k < T; k++) begin
        check_ii[k] <= (beat_first ? '0 : check_ii[k]) + CHECK_W'(beat_ii[k]);
        check_qq[k] <= (beat_first ? '0 : check_qq[k]) + CHECK_W'(beat_qq[k]);
        check_iq[k] <= (beat_first ? '0 : check_iq[k]) + CHECK_W'(beat_iq[k]);
        check_qi[k] <= (beat_first ? '0 : check_qi[k])
            + ((k == 0) ? CHECK_W'(beat_iq[0]) : CHECK_W'(beat_qi[k]));
      end
    end
  end

  logic check_split;
  logic check_fit;
  logic check_bound;

  always_comb begin
    longint samples;
    samples = longint'(check_beats) * longint'(S);
    check_split = (mean_total(acc_i) == MEAN_W'(check_i)) &&
        (mean_total(acc_q) == MEAN_W'(check_q));
    check_fit = fits(check_i, MEAN_W) && fits(check_q, MEAN_W);
    check_bound = (check_beats <= CHECK_BEATS_MAX);
    check_bound &= in_bound(check_i, samples * CHECK_SAMPLE_MAX);
    check_bound &= in_bound(check_q, samples * CHECK_SAMPLE_MAX);
    check_bound &= (longint'(acc_clip) <= samples) && (longint'(acc_sat) <= samples);
    for (int k = 0; k < T; k++) begin
      check_split &= (lag_total(acc_ii[k]) == LAG_W'(check_ii[k]));
      check_split &= (lag_total(acc_qq[k]) == LAG_W'(check_qq[k]));
      check_split &= (lag_total(acc_iq[k]) == LAG_W'(check_iq[k]));
      check_fit &= fits(check_ii[k], LAG_W) && fits(check_qq[k], LAG_W);
      check_fit &= fits(check_iq[k], LAG_W) && fits(check_qi[k], LAG_W);
      check_bound &= in_bound(check_ii[k], samples * CHECK_PRODUCT_MAX);
      check_bound &= in_bound(check_qq[k], samples * CHECK_PRODUCT_MAX);
      check_bound &= in_bound(check_iq[k], samples * CHECK_PRODUCT_MAX);
      check_bound &= in_bound(check_qi[k], samples * CHECK_PRODUCT_MAX);
    end
    for (int k = 1; k < T; k++) begin
      check_split &= (lag_total(acc_qi[k]) == LAG_W'(check_qi[k]));
    end
  end

  a_split_sums :
  assert property (check_split)
  else $error("chg_iqc_stats: accumulator differs from its single-adder sum");

  a_no_overflow :
  assert property (check_fit)
  else $error("chg_iqc_stats: accumulator overflow");

  a_sums_bounded :
  assert property (check_bound)
  else $error("chg_iqc_stats: sum beyond the window samples times the largest term");

  a_counts_bounded :
  assert property ((longint'(acc_clip) <= longint'(S) * CHECK_BEATS_MAX)
                   && (longint'(acc_sat) <= longint'(S) * CHECK_BEATS_MAX))
  else $error("chg_iqc_stats: count beyond S * 2^24");

  // The bound at the longest window fits every width.
  initial begin
    a_bound_fits :
    assert (longint'(S) * CHECK_BEATS_MAX * CHECK_SAMPLE_MAX <= (longint'(1) << (MEAN_W - 1))
            && longint'(S) * CHECK_BEATS_MAX * CHECK_PRODUCT_MAX < (longint'(1) << (LAG_W - 1))
            && longint'(S) * CHECK_BEATS_MAX < (longint'(1) << COUNT_W))
    else $error("chg_iqc_stats: an accumulator is too narrow for 2^24 beats");
  end
`endif

endmodule
