// ============================================================================
// chg_iqc_error_lags.sv : lag pipeline of the error former
// ============================================================================

module chg_iqc_error_lags #(
    parameter chg_iqc_pkg::chg_iqc_cfg_t CFG    = chg_iqc_pkg::CFG_SELECTED,
    parameter type                       snap_t = logic,
    parameter type                       tag_t  = logic,
    parameter int                        LOW_W  = chg_iqc_pkg::corr_w(CFG) / 2
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  snap_t                                          snap,           // held in the sequence
    input  logic signed [    chg_iqc_pkg::corr_w(CFG)-1:0] const_cr,       // mean terms, held
    input  logic signed [    chg_iqc_pkg::corr_w(CFG)-1:0] const_ci,
    input  logic signed [    chg_iqc_pkg::corr_w(CFG)-1:0] const_rr,
    input  tag_t                                           issue,          // lag issued now
    output tag_t                                           corr_tag,       // stage 4
    output logic signed [    chg_iqc_pkg::corr_w(CFG)-1:0] neg_cr,
    output logic signed [    chg_iqc_pkg::corr_w(CFG)-1:0] neg_ci,
    output logic signed [    chg_iqc_pkg::corr_w(CFG)-1:0] rr,
    output logic signed [    chg_iqc_pkg::corr_w(CFG)-1:0] ri,
    output tag_t                                           pair_low_tag,   // stage 5
    output logic        [                       LOW_W-1:0] pair_c_low,
    output logic        [                       LOW_W-1:0] pair_r_low,
    output tag_t                                           pair_high_tag,  // stage 6
    output logic        [chg_iqc_pkg::corr_w(CFG)-LOW_W:0] pair_c_high,
    output logic        [chg_iqc_pkg::corr_w(CFG)-LOW_W:0] pair_r_high
);

  import chg_iqc_pkg::*;

  // ==========================================================================
  // Formats
  // ==========================================================================

  localparam int LAG_W = lag_w(CFG);
  localparam int CORR_W = corr_w(CFG);
  localparam int PAIR_W = CORR_W + 1;
  localparam int LAG_HIGH_W = LAG_W - LOW_W;
  localparam int CORR_HIGH_W = CORR_W - LOW_W;
  localparam int PAIR_HIGH_W = PAIR_W - LOW_W;

  // select, low sums, low corr, corr, low pair, high pair
  localparam int STAGE_CORR = 4;
  localparam int STAGE_PAIR_LOW = 5;
  localparam int STAGE_PAIR_HIGH = 6;
  localparam int STAGES = STAGE_PAIR_HIGH;

  typedef logic signed [LAG_W-1:0] lag_value_t;
  typedef logic signed [CORR_W-1:0] corr_t;
  typedef logic [CORR_W-1:0] size_t;
  typedef logic [PAIR_W-1:0] pair_t;
  typedef logic [LOW_W-1:0] low_t;
  typedef logic signed [LAG_HIGH_W-1:0] lag_high_t;
  typedef logic signed [CORR_HIGH_W-1:0] corr_high_t;
  typedef logic [CORR_HIGH_W-1:0] size_high_t;
  typedef logic [PAIR_HIGH_W-1:0] pair_high_t;

  // low half and the carry, or borrow, out of it
  typedef struct packed {
    logic carry;
    low_t value;
  } low_sum_t;

  // two magnitudes and their signs carry up to twice out of the low half
  typedef struct packed {
    logic [1:0] carry;
    low_t       value;
  } pair_low_t;

  if (LOW_W < 1 || LOW_W >= LAG_W) begin : g_split_check
    $error("chg_iqc_error_lags: split point outside the lag sums");
  end

  function automatic low_sum_t low_add(low_t left, low_t right);
    return {1'b0, left} + {1'b0, right};
  endfunction

  function automatic low_sum_t low_sub(low_t left, low_t right);
    return {1'b0, left} - {1'b0, right};
  endfunction

  // x XOR s for the sign s of x; |x| once s is added
  function automatic size_t ones_size(corr_t value);
    return value[CORR_W-1] ? size_t'(~value) : size_t'(value);
  endfunction

  function automatic pair_low_t pair_low(low_t left, low_t right, logic left_sign,
                                         logic right_sign);
    return (LOW_W + 2)'(left) + (LOW_W + 2)'(right) + (LOW_W + 2)'(left_sign)
        + (LOW_W + 2)'(right_sign);
  endfunction

  // ==========================================================================
  // Stage tags
  // ==========================================================================

  tag_t stage_tag[1:STAGES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 1; stage <= STAGES; stage++) begin
        stage_tag[stage] <= '0;
      end
    end else begin
      stage_tag[1] <= issue;
      for (int stage = 2; stage <= STAGES; stage++) begin
        stage_tag[stage] <= stage_tag[stage-1];
      end
    end
  end

  assign corr_tag      = stage_tag[STAGE_CORR];
  assign pair_low_tag  = stage_tag[STAGE_PAIR_LOW];
  assign pair_high_tag = stage_tag[STAGE_PAIR_HIGH];

  // ==========================================================================
  // Selection
  // ==========================================================================

  // Every sum is split at LOW_W, and each high half is formed a stage after
  // its low half, with the carry registered between them. Stage 2 therefore
  // selects the high halves of the lag in stage 1 from the snapshot, which
  // holds still for the whole sequence.
  low_t      issue_ii_low;
  low_t      issue_qq_low;
  low_t      issue_iq_low;
  low_t      issue_qi_low;
  lag_high_t stage1_ii_high;
  lag_high_t stage1_qq_high;
  lag_high_t stage1_iq_high;
  lag_high_t stage1_qi_high;

  // lag select as a loop, so no index can pass the array on builds whose
  // T is not a power of two
  always_comb begin
    issue_ii_low   = snap.lag[0].ii[LOW_W-1:0];
    issue_qq_low   = snap.lag[0].qq[LOW_W-1:0];
    issue_iq_low   = snap.lag[0].iq[LOW_W-1:0];
    issue_qi_low   = snap.lag[0].qi[LOW_W-1:0];
    stage1_ii_high = snap.lag[0].ii[LAG_W-1:LOW_W];
    stage1_qq_high = snap.lag[0].qq[LAG_W-1:LOW_W];
    stage1_iq_high = snap.lag[0].iq[LAG_W-1:LOW_W];
    stage1_qi_high = snap.lag[0].qi[LAG_W-1:LOW_W];
    for (int lag = 1; lag < CFG.taps; lag++) begin
      if (issue.lag == $bits(issue.lag)'(lag)) begin
        issue_ii_low = snap.lag[lag].ii[LOW_W-1:0];
        issue_qq_low = snap.lag[lag].qq[LOW_W-1:0];
        issue_iq_low = snap.lag[lag].iq[LOW_W-1:0];
        issue_qi_low = snap.lag[lag].qi[LOW_W-1:0];
      end
      if (stage_tag[1].lag == $bits(issue.lag)'(lag)) begin
        stage1_ii_high = snap.lag[lag].ii[LAG_W-1:LOW_W];
        stage1_qq_high = snap.lag[lag].qq[LAG_W-1:LOW_W];
        stage1_iq_high = snap.lag[lag].iq[LAG_W-1:LOW_W];
        stage1_qi_high = snap.lag[lag].qi[LAG_W-1:LOW_W];
      end
    end
  end

  // stage 1: low halves of the issued lag
  low_t sel_ii_low_q;
  low_t sel_qq_low_q;
  low_t sel_iq_low_q;
  low_t sel_qi_low_q;

  always_ff @(posedge clk) begin
    if (issue.valid) begin
      sel_ii_low_q <= issue_ii_low;
      sel_qq_low_q <= issue_qq_low;
      sel_iq_low_q <= issue_iq_low;
      sel_qi_low_q <= issue_qi_low;
    end
  end

  // ==========================================================================
  // Lag sums and correlations
  // ==========================================================================

  // stage 2: high halves of the lag and the low halves of its four sums
  lag_high_t sel_ii_high_q;
  lag_high_t sel_qq_high_q;
  lag_high_t sel_iq_high_q;
  lag_high_t sel_qi_high_q;
  low_sum_t  diff_cr_low_q;
  low_sum_t  sum_ci_low_q;
  low_sum_t  sum_rr_low_q;
  low_sum_t  diff_ri_low_q;

  always_ff @(posedge clk) begin
    if (stage_tag[1].valid) begin
      sel_ii_high_q <= stage1_ii_high;
      sel_qq_high_q <= stage1_qq_high;
      sel_iq_high_q <= stage1_iq_high;
      sel_qi_high_q <= stage1_qi_high;
    end
    diff_cr_low_q <= low_sub(sel_ii_low_q, sel_qq_low_q);
    sum_ci_low_q  <= low_add(sel_iq_low_q, sel_qi_low_q);
    sum_rr_low_q  <= low_add(sel_ii_low_q, sel_qq_low_q);
    diff_ri_low_q <= low_sub(sel_qi_low_q, sel_iq_low_q);
  end

  // stage 3: high halves of the sums at the correlation width, low halves of
  // -cr(k), -ci(k), rr(k) and ri(k); the mean terms of ri cancel
  corr_high_t diff_cr_high_q;
  corr_high_t sum_ci_high_q;
  corr_high_t sum_rr_high_q;
  corr_high_t diff_ri_high_q;
  low_sum_t   neg_cr_low_q;
  low_sum_t   neg_ci_low_q;
  low_sum_t   rr_low_q;
  low_t       ri_low_q;

  always_ff @(posedge clk) begin
    diff_cr_high_q <= corr_high_t'(sel_ii_high_q) - corr_high_t'(sel_qq_high_q)
        - corr_high_t'(diff_cr_low_q.carry);
    sum_ci_high_q  <= corr_high_t'(sel_iq_high_q) + corr_high_t'(sel_qi_high_q)
        + corr_high_t'(sum_ci_low_q.carry);
    sum_rr_high_q  <= corr_high_t'(sel_ii_high_q) + corr_high_t'(sel_qq_high_q)
        + corr_high_t'(sum_rr_low_q.carry);
    diff_ri_high_q <= corr_high_t'(sel_qi_high_q) - corr_high_t'(sel_iq_high_q)
        - corr_high_t'(diff_ri_low_q.carry);
    neg_cr_low_q <= low_sub(const_cr[LOW_W-1:0], diff_cr_low_q.value);
    neg_ci_low_q <= low_sub(const_ci[LOW_W-1:0], sum_ci_low_q.value);
    rr_low_q <= low_sub(sum_rr_low_q.value, const_rr[LOW_W-1:0]);
    ri_low_q <= diff_ri_low_q.value;
  end

  // stage 4: -cr(k), -ci(k), rr(k) and ri(k) whole
  corr_t      neg_cr_q;
  corr_t      neg_ci_q;
  corr_t      rr_q;
  corr_t      ri_q;
  corr_high_t const_cr_high;
  corr_high_t const_ci_high;
  corr_high_t const_rr_high;

  assign const_cr_high = const_cr[CORR_W-1:LOW_W];
  assign const_ci_high = const_ci[CORR_W-1:LOW_W];
  assign const_rr_high = const_rr[CORR_W-1:LOW_W];

  always_ff @(posedge clk) begin
    neg_cr_q <= {
      const_cr_high - diff_cr_high_q - corr_high_t'(neg_cr_low_q.carry), neg_cr_low_q.value
    };
    neg_ci_q <= {
      const_ci_high - sum_ci_high_q - corr_high_t'(neg_ci_low_q.carry), neg_ci_low_q.value
    };
    rr_q <= {sum_rr_high_q - const_rr_high - corr_high_t'(rr_low_q.carry), rr_low_q.value};
    ri_q <= {diff_ri_high_q, ri_low_q};
  end

  assign neg_cr = neg_cr_q;
  assign neg_ci = neg_ci_q;
  assign rr     = rr_q;
  assign ri     = ri_q;

  // ==========================================================================
  // Pair sums
  // ==========================================================================

  // Each magnitude enters as x XOR s, and the low half adds both signs s, so
  // the negation needs no carry chain of its own.
  size_t      ones_cr;
  size_t      ones_ci;
  size_t      ones_rr;
  size_t      ones_ri;
  pair_low_t  pair_c_low_q;
  pair_low_t  pair_r_low_q;
  size_high_t ones_cr_high_q;
  size_high_t ones_ci_high_q;
  size_high_t ones_rr_high_q;
  size_high_t ones_ri_high_q;
  pair_high_t pair_c_high_q;
  pair_high_t pair_r_high_q;

  assign ones_cr = ones_size(neg_cr_q);
  assign ones_ci = ones_size(neg_ci_q);
  assign ones_rr = ones_size(rr_q);
  assign ones_ri = ones_size(ri_q);

  // stage 5: low halves
  always_ff @(posedge clk) begin
    pair_c_low_q <= pair_low(
        ones_cr[LOW_W-1:0], ones_ci[LOW_W-1:0], neg_cr_q[CORR_W-1], neg_ci_q[CORR_W-1]
    );
    pair_r_low_q <= pair_low(
        ones_rr[LOW_W-1:0], ones_ri[LOW_W-1:0], rr_q[CORR_W-1], ri_q[CORR_W-1]
    );
    ones_cr_high_q <= ones_cr[CORR_W-1:LOW_W];
    ones_ci_high_q <= ones_ci[CORR_W-1:LOW_W];
    ones_rr_high_q <= ones_rr[CORR_W-1:LOW_W];
    ones_ri_high_q <= ones_ri[CORR_W-1:LOW_W];
  end

  // stage 6: high halves
  always_ff @(posedge clk) begin
    pair_c_high_q <= pair_high_t'(ones_cr_high_q) + pair_high_t'(ones_ci_high_q)
        + pair_high_t'(pair_c_low_q.carry);
    pair_r_high_q <= pair_high_t'(ones_rr_high_q) + pair_high_t'(ones_ri_high_q)
        + pair_high_t'(pair_r_low_q.carry);
  end

  assign pair_c_low  = pair_c_low_q.value;
  assign pair_r_low  = pair_r_low_q.value;
  assign pair_c_high = pair_c_high_q;
  assign pair_r_high = pair_r_high_q;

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

  // whole-width references of the split sums
  function automatic size_t check_size(corr_t value);
    return value[CORR_W-1] ? size_t'(-value) : size_t'(value);
  endfunction

  corr_t check_neg_cr;
  corr_t check_neg_ci;
  corr_t check_rr;
  corr_t check_ri;

  always_comb begin
    lag_value_t ii;
    lag_value_t qq;
    lag_value_t iq;
    lag_value_t qi;
    ii = snap.lag[0].ii;
    qq = snap.lag[0].qq;
    iq = snap.lag[0].iq;
    qi = snap.lag[0].qi;
    for (int lag = 1; lag < CFG.taps; lag++) begin
      if (corr_tag.lag == $bits(issue.lag)'(lag)) begin
        ii = snap.lag[lag].ii;
        qq = snap.lag[lag].qq;
        iq = snap.lag[lag].iq;
        qi = snap.lag[lag].qi;
      end
    end
    check_neg_cr = const_cr - (corr_t'(ii) - corr_t'(qq));
    check_neg_ci = const_ci - (corr_t'(iq) + corr_t'(qi));
    check_rr     = corr_t'(ii) + corr_t'(qq) - const_rr;
    check_ri     = corr_t'(qi) - corr_t'(iq);
  end

  pair_t      check_pair_c_q;
  pair_t      check_pair_r_q;
  pair_high_t check_pair_c_high_q;
  pair_high_t check_pair_r_high_q;

  always_ff @(posedge clk) begin
    check_pair_c_q      <= pair_t'(check_size(neg_cr_q)) + pair_t'(check_size(neg_ci_q));
    check_pair_r_q      <= pair_t'(check_size(rr_q)) + pair_t'(check_size(ri_q));
    check_pair_c_high_q <= check_pair_c_q[PAIR_W-1:LOW_W];
    check_pair_r_high_q <= check_pair_r_q[PAIR_W-1:LOW_W];
  end

  // the high halves read the snapshot and the mean terms a cycle after the low
  a_inputs_held :
  assert property ((stage_tag[1].valid |-> $stable(
      snap
  )) and(stage_tag[3].valid |-> $stable(
      {const_cr, const_ci, const_rr}
  )))
  else $error("chg_iqc_error_lags: snapshot or mean terms changed under a lag");

  a_corr_whole :
  assert property (corr_tag.valid |->
      neg_cr_q == check_neg_cr && neg_ci_q == check_neg_ci && rr_q == check_rr
      && ri_q == check_ri)
  else $error("chg_iqc_error_lags: split correlation differs from the whole one");

  a_pair_low :
  assert property (pair_low_tag.valid |->
      pair_c_low_q.value == check_pair_c_q[LOW_W-1:0]
      && pair_r_low_q.value == check_pair_r_q[LOW_W-1:0])
  else $error("chg_iqc_error_lags: low half of a pair sum wrong");

  a_pair_high :
  assert property (pair_high_tag.valid |->
      pair_c_high_q == check_pair_c_high_q && pair_r_high_q == check_pair_r_high_q)
  else $error("chg_iqc_error_lags: high half of a pair sum wrong");
`endif

endmodule
