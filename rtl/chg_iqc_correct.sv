// ============================================================================
// chg_iqc_correct.sv : widely linear FIRs, rounding and saturation
// ============================================================================

module chg_iqc_correct #(
    parameter chg_iqc_pkg::chg_iqc_cfg_t CFG      = chg_iqc_pkg::CFG_SELECTED,
    parameter type                       win_t    = logic,
    parameter type                       out_t    = logic,
    parameter type                       bank_t   = logic,
    parameter type                       econst_t = logic
) (
    input  logic    clk,
    input  logic    rst_n,
    input  win_t    win,       // R1
    input  bank_t   active,    // read at R2 only
    input  econst_t active_e,
    output out_t    out        // R6
);

  import chg_iqc_pkg::*;

  `include "chg_iqc_types.svh"

  // taps per group sum of R3, so that R3 and R4 add about as many terms
  function automatic int group_taps(int taps);
    int size;
    size = 1;
    while (2 * size * size < taps) begin
      size++;
    end
    return size;
  endfunction

  localparam int S = CFG.samples;
  localparam int W = CFG.width;
  localparam int T = CFG.taps;
  localparam int C = CFG.coef_w;
  localparam int TF = tap_frac(CFG);
  localparam int E_W = econst_w(CFG);
  localparam int SUM_W = sum_w(CFG);
  localparam int PRODUCT_W = C + W;
  localparam int QUOTIENT_W = SUM_W - TF;
  localparam int GROUP_TAPS = group_taps(T);
  localparam int GROUPS = (T + GROUP_TAPS - 1) / GROUP_TAPS;

  // tap halves, the low one unsigned
  localparam int TAP_LOW_W = C / 2;
  localparam int TAP_HIGH_W = C - TAP_LOW_W;
  localparam int PART_W = W + TAP_HIGH_W;
  localparam int GROUP_W = PART_W + $clog2(2 * GROUP_TAPS);

  // fraction field of R4: the low TF bits of every group sum and of -e
  localparam int CARRY_W = $clog2(2 * GROUPS + 1);
  localparam int FRACTION_W = TF + CARRY_W;

  localparam logic signed [W-1:0] Z_MAX = {1'b0, {(W - 1) {1'b1}}};
  localparam logic signed [W-1:0] Z_MIN = {1'b1, {(W - 1) {1'b0}}};

  typedef logic signed [C-1:0] tap_t;
  typedef logic signed [W-1:0] sample_t;
  typedef logic signed [PART_W-1:0] part_t;
  typedef logic signed [GROUP_W-1:0] group_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [QUOTIENT_W-1:0] quotient_t;
  typedef logic [FRACTION_W-1:0] fraction_t;

  // a product as the low and the high tap half times the sample
  typedef struct packed {
    part_t low;
    part_t high;  // weight 2^TAP_LOW_W
  } split_t;

  // the four real products of w[m] * conj(y)
  typedef struct packed {
    split_t re_i;  // wr * yI
    split_t im_q;  // wi * yQ
    split_t im_i;  // wi * yI
    split_t re_q;  // wr * yQ
  } cross_t;

  typedef struct packed {
    group_t low;
    group_t high;  // weight 2^TAP_LOW_W
  } group_sum_t;

  typedef struct packed {
    group_sum_t i;
    group_sum_t q;
  } group_iq_t;

  // the sum as a quotient without the carries out of the fraction
  typedef struct packed {
    quotient_t quotient;
    fraction_t fraction;
  } field_t;

  typedef struct packed {
    field_t i;
    field_t q;
  } field_iq_t;

  typedef struct packed {
    sum_t i;
    sum_t q;
  } sum_iq_t;

  typedef struct packed {
    logic          valid;
    chg_iqc_tags_t tags;
    logic [S-1:0]  ovr;
  } tag_t;

  typedef struct packed {
    logic                sat;
    logic signed [W-1:0] z;
  } rounded_t;

  // tap halves times a sample
  function automatic split_t times(tap_t tap, sample_t sample);
    split_t product;
    product.low  = part_t'($signed({1'b0, tap[TAP_LOW_W-1:0]})) * part_t'(sample);
    product.high = part_t'($signed(tap[C-1:TAP_LOW_W])) * part_t'(sample);
    return product;
  endfunction

  // The fraction and quotient fields are summed apart, so neither carry chain
  // spans the whole sum. The term -e enters as its complement and a carry-in.
  function automatic field_t field_sum(group_sum_t [GROUPS-1:0] groups, sample_t direct,
                                       logic signed [E_W-1:0] e);
    sum_t   term;
    field_t field;
    term           = ~sum_t'(e);
    field.fraction = fraction_t'(term[TF-1:0]) + fraction_t'(1);
    field.quotient = term[SUM_W-1:TF] + quotient_t'(direct);
    for (int group = 0; group < GROUPS; group++) begin
      term = sum_t'(groups[group].low);
      field.fraction += fraction_t'(term[TF-1:0]);
      field.quotient += term[SUM_W-1:TF];
      term = sum_t'(groups[group].high) <<< TAP_LOW_W;
      field.fraction += fraction_t'(term[TF-1:0]);
      field.quotient += term[SUM_W-1:TF];
    end
    return field;
  endfunction

  // fraction carries into the quotient
  function automatic sum_t exact_sum(field_t field);
    return {field.quotient + quotient_t'(field.fraction[FRACTION_W-1:TF]), field.fraction[TF-1:0]};
  endfunction

  // Half to even: round up above one half, and at exactly one half only when
  // the truncated quotient is odd.
  function automatic rounded_t round_saturate(sum_t value);
    logic signed [  QUOTIENT_W-1:0] quotient;
    logic                           round_up;
    logic signed [    QUOTIENT_W:0] rounded;
    logic        [QUOTIENT_W-W+1:0] top;
    rounded_t                       result;
    quotient   = value[SUM_W-1:TF];
    round_up   = value[TF-1] && ((|value[TF-2:0]) || quotient[0]);
    rounded    = (QUOTIENT_W + 1)'(quotient) + (QUOTIENT_W + 1)'(round_up);
    top        = rounded[QUOTIENT_W:W-1];
    result.sat = !((&top) || !(|top));
    if (!result.sat) begin
      result.z = rounded[W-1:0];
    end else if (rounded[QUOTIENT_W]) begin
      result.z = Z_MIN;
    end else begin
      result.z = Z_MAX;
    end
    return result;
  endfunction

  // ==========================================================================
  // R2 partial products with the active bank
  // ==========================================================================

  cross_t      [S-1:0][T-1:0] cross_r2;
  chg_iqc_iq_t [S-1:0]        direct_r2;
  econst_t                    e_r2;
  tag_t                       tag_r2;

  // The bank and e are sampled here and nowhere else, so the first beat that
  // reaches R2 after a load is the first beat filtered with the new bank.
  // Each tap is split in halves because a full product with its carry chain
  // does not fit in one cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cross_r2  <= '0;
      direct_r2 <= '0;
      e_r2      <= '0;
      tag_r2    <= '0;
    end else begin
      for (int s = 0; s < S; s++) begin
        for (int m = 0; m < T; m++) begin
          cross_r2[s][m].re_i <= times(active.w[m].re, win.x[T-1+s-m].i);
          cross_r2[s][m].im_q <= times(active.w[m].im, win.x[T-1+s-m].q);
          cross_r2[s][m].im_i <= times(active.w[m].im, win.x[T-1+s-m].i);
          cross_r2[s][m].re_q <= times(active.w[m].re, win.x[T-1+s-m].q);
        end
        direct_r2[s] <= win.x[T-1+s];
      end
      e_r2         <= active_e;
      tag_r2.valid <= win.valid;
      tag_r2.tags  <= win.tags;
      tag_r2.ovr   <= win.ovr;
    end
  end

  // The offsets reach the filter through e only, and the swap mark is read
  // by the checks alone.
  logic unused_fields;

  assign unused_fields = ^{active.d_i, active.d_q, win.swap};

  // ==========================================================================
  // R3 group sums
  // ==========================================================================

  group_iq_t   [S-1:0][GROUPS-1:0] group_next;
  group_iq_t   [S-1:0][GROUPS-1:0] group_r3;
  chg_iqc_iq_t [S-1:0]             direct_r3;
  econst_t                         e_r3;
  tag_t                            tag_r3;

  always_comb begin
    group_next = '0;
    for (int s = 0; s < S; s++) begin
      for (int group = 0; group < GROUPS; group++) begin
        for (int k = 0; k < GROUP_TAPS; k++) begin
          if (group * GROUP_TAPS + k < T) begin
            cross_t products;
            products = cross_r2[s][group*GROUP_TAPS+k];
            group_next[s][group].i.low += group_t'(products.re_i.low) + group_t'(products.im_q.low);
            group_next[s][group].q.low += group_t'(products.im_i.low) - group_t'(products.re_q.low);
            group_next[s][group].i.high += group_t'(products.re_i.high)
                + group_t'(products.im_q.high);
            group_next[s][group].q.high += group_t'(products.im_i.high)
                - group_t'(products.re_q.high);
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_r3  <= '0;
      direct_r3 <= '0;
      e_r3      <= '0;
      tag_r3    <= '0;
    end else begin
      group_r3  <= group_next;
      direct_r3 <= direct_r2;
      e_r3      <= e_r2;
      tag_r3    <= tag_r2;
    end
  end

  // ==========================================================================
  // R4 fraction and quotient fields, minus e
  // ==========================================================================

  field_iq_t [S-1:0] field_next;
  field_iq_t [S-1:0] field_r4;
  tag_t              tag_r4;

  always_comb begin
    for (int s = 0; s < S; s++) begin
      group_sum_t [GROUPS-1:0] groups_i;
      group_sum_t [GROUPS-1:0] groups_q;
      for (int group = 0; group < GROUPS; group++) begin
        groups_i[group] = group_r3[s][group].i;
        groups_q[group] = group_r3[s][group].q;
      end
      field_next[s].i = field_sum(groups_i, direct_r3[s].i, e_r3.i);
      field_next[s].q = field_sum(groups_q, direct_r3[s].q, e_r3.q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      field_r4 <= '0;
      tag_r4   <= '0;
    end else begin
      field_r4 <= field_next;
      tag_r4   <= tag_r3;
    end
  end

  // ==========================================================================
  // R5 exact sums
  // ==========================================================================

  sum_iq_t [S-1:0] sum_r5;
  tag_t            tag_r5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_r5 <= '0;
      tag_r5 <= '0;
    end else begin
      for (int s = 0; s < S; s++) begin
        sum_r5[s].i <= exact_sum(field_r4[s].i);
        sum_r5[s].q <= exact_sum(field_r4[s].q);
      end
      tag_r5 <= tag_r4;
    end
  end

  // ==========================================================================
  // R6 rounding, saturation and output register
  // ==========================================================================

  chg_iqc_iq_t [S-1:0] z_next;
  logic        [S-1:0] sat_next;

  always_comb begin
    for (int s = 0; s < S; s++) begin
      rounded_t rounded_i;
      rounded_t rounded_q;
      rounded_i   = round_saturate(sum_r5[s].i);
      rounded_q   = round_saturate(sum_r5[s].q);
      z_next[s].i = rounded_i.z;
      z_next[s].q = rounded_q.z;
      sat_next[s] = rounded_i.sat || rounded_q.sat;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out <= '0;
    end else if (tag_r5.valid) begin
      out.valid <= 1'b1;
      out.tags  <= tag_r5.tags;
      out.ovr   <= tag_r5.ovr;
      out.sat   <= sat_next;
      out.z     <= z_next;
    end else begin
      out <= '0;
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

  localparam int STAGES = 5;  // R2 to R6

  // $past would reach back before reset for the first beats
  logic [2:0] check_edges;
  logic       check_settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_edges <= '0;
    end else if (!check_settled) begin
      check_edges <= check_edges + 3'd1;
    end
  end

  assign check_settled = (check_edges == 3'(STAGES));

  // pass-through
  a_idle_quiet :
  assert property (!out.valid |-> out == '0)
  else $error("chg_iqc_correct: idle beat with a flag or sample");

  a_valid_aligned :
  assert property (check_settled |-> out.valid == $past(win.valid, STAGES))
  else $error("chg_iqc_correct: valid not LATENCY - 2 cycles after R1");

  a_tags_aligned :
  assert property (check_settled && out.valid |-> out.tags == $past(
      win.tags, STAGES
  ) && out.ovr == $past(
      win.ovr, STAGES
  ))
  else $error("chg_iqc_correct: tags or overrange misaligned with the samples");

  // one bank per beat
  bank_t                       check_bank_r2;
  econst_t                     check_e_r2;
  logic                        check_swap_r2;
  chg_iqc_iq_t [span(CFG)-1:0] check_x_r2;
  logic                        check_products;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_bank_r2 <= '0;
      check_e_r2    <= '0;
      check_swap_r2 <= 1'b0;
      check_x_r2    <= '0;
    end else begin
      check_bank_r2 <= active;
      check_e_r2    <= active_e;
      check_swap_r2 <= win.swap;
      check_x_r2    <= win.x;
    end
  end

  function automatic logic product_exact(split_t product, tap_t tap, sample_t sample);
    product_t low;
    low = product_t'($signed({1'b0, tap[TAP_LOW_W-1:0]})) * product_t'(sample);
    return product_t'(product.low) == low
        && (product_t'(product.high) <<< TAP_LOW_W) + low == product_t'(tap) * product_t'(sample);
  endfunction

  always_comb begin
    chg_iqc_iq_t [span(CFG)-1:0] window;
    window         = check_x_r2;
    check_products = (e_r2 == check_e_r2);
    for (int s = 0; s < S; s++) begin
      check_products &= (direct_r2[s] == window[T-1+s]);
      for (int m = 0; m < T; m++) begin
        check_products &= product_exact(
            cross_r2[s][m].re_i, check_bank_r2.w[m].re, window[T-1+s-m].i
        );
        check_products &= product_exact(
            cross_r2[s][m].im_q, check_bank_r2.w[m].im, window[T-1+s-m].q
        );
        check_products &= product_exact(
            cross_r2[s][m].im_i, check_bank_r2.w[m].im, window[T-1+s-m].i
        );
        check_products &= product_exact(
            cross_r2[s][m].re_q, check_bank_r2.w[m].re, window[T-1+s-m].q
        );
      end
    end
  end

  a_products_exact :
  assert property (check_products)
  else $error("chg_iqc_correct: R2 partial products differ from the bank and window of that edge");

  a_bank_at_swap_only :
  assert property (check_settled && !$stable({check_bank_r2, check_e_r2}) |-> check_swap_r2)
  else $error("chg_iqc_correct: bank seen at R2 changed on a beat not marked swap");

  // exact sums against the bank and window of their R2 edge
  sum_iq_t [S-1:0] check_sum_r2;
  sum_iq_t [S-1:0] check_sum_r3;
  sum_iq_t [S-1:0] check_sum_r4;
  sum_iq_t [S-1:0] check_sum_r5;
  sum_iq_t [S-1:0] check_sum_r6;

  always_comb begin
    chg_iqc_iq_t [span(CFG)-1:0] window;
    window = check_x_r2;
    for (int s = 0; s < S; s++) begin
      check_sum_r2[s].i = (sum_t'(window[T-1+s].i) <<< TF) - sum_t'(check_e_r2.i);
      check_sum_r2[s].q = (sum_t'(window[T-1+s].q) <<< TF) - sum_t'(check_e_r2.q);
      for (int m = 0; m < T; m++) begin
        check_sum_r2[s].i += sum_t'(check_bank_r2.w[m].re) * sum_t'(window[T-1+s-m].i)
            + sum_t'(check_bank_r2.w[m].im) * sum_t'(window[T-1+s-m].q);
        check_sum_r2[s].q += sum_t'(check_bank_r2.w[m].im) * sum_t'(window[T-1+s-m].i)
            - sum_t'(check_bank_r2.w[m].re) * sum_t'(window[T-1+s-m].q);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_sum_r3 <= '0;
      check_sum_r4 <= '0;
      check_sum_r5 <= '0;
      check_sum_r6 <= '0;
    end else begin
      check_sum_r3 <= check_sum_r2;
      check_sum_r4 <= check_sum_r3;
      check_sum_r5 <= check_sum_r4;
      check_sum_r6 <= check_sum_r5;
    end
  end

  a_sum_exact :
  assert property (check_settled |-> sum_r5 == check_sum_r5)
  else $error("chg_iqc_correct: R5 sum differs from the filter of its bank and window");

  // rounding and saturation against the exact sum
  localparam logic signed [SUM_W-1:0] HALF = SUM_W'(1) <<< (TF - 1);
  localparam logic signed [SUM_W-1:0] UPPER = (SUM_W'(Z_MAX) <<< TF) + HALF;
  localparam logic signed [SUM_W-1:0] LOWER = (SUM_W'(Z_MIN) <<< TF) - HALF;

  for (genvar s = 0; s < S; s++) begin : g_check_sample
    logic signed [SUM_W:0] error_i;
    logic signed [SUM_W:0] error_q;
    logic                  over_i;
    logic                  over_q;

    // exactly at MAX + 1/2 the even neighbour lies outside, at MIN - 1/2 inside
    assign over_i  = (check_sum_r6[s].i >= UPPER) || (check_sum_r6[s].i < LOWER);
    assign over_q  = (check_sum_r6[s].q >= UPPER) || (check_sum_r6[s].q < LOWER);
    assign error_i = ((SUM_W + 1)'(out.z[s].i) <<< TF) - (SUM_W + 1)'(check_sum_r6[s].i);
    assign error_q = ((SUM_W + 1)'(out.z[s].q) <<< TF) - (SUM_W + 1)'(check_sum_r6[s].q);

    a_sat_flag :
    assert property (out.valid |-> out.sat[s] == (over_i || over_q))
    else $error("chg_iqc_correct: saturation flag of sample %0d wrong", s);

    a_sat_limit_i :
    assert property (out.valid && over_i |-> out.z[s].i == (check_sum_r6[s].i < 0 ? Z_MIN : Z_MAX))
    else $error("chg_iqc_correct: I of sample %0d not saturated to its limit", s);

    a_sat_limit_q :
    assert property (out.valid && over_q |-> out.z[s].q == (check_sum_r6[s].q < 0 ? Z_MIN : Z_MAX))
    else $error("chg_iqc_correct: Q of sample %0d not saturated to its limit", s);

    a_round_i :
    assert property (out.valid && !over_i
                     |-> error_i <= (SUM_W + 1)'(HALF) && error_i >= -(SUM_W + 1)'(HALF)
                         && (error_i != (SUM_W + 1)'(HALF) && error_i != -(SUM_W + 1)'(HALF)
                             || !out.z[s].i[0]))
    else $error("chg_iqc_correct: I of sample %0d not rounded half to even", s);

    a_round_q :
    assert property (out.valid && !over_q
                     |-> error_q <= (SUM_W + 1)'(HALF) && error_q >= -(SUM_W + 1)'(HALF)
                         && (error_q != (SUM_W + 1)'(HALF) && error_q != -(SUM_W + 1)'(HALF)
                             || !out.z[s].q[0]))
    else $error("chg_iqc_correct: Q of sample %0d not rounded half to even", s);
  end
`endif

endmodule
