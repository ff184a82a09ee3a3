// ============================================================================
// chg_iqc_bank.sv : active, shadow and last-good banks of the I/Q corrector
// ============================================================================

module chg_iqc_bank #(
    parameter chg_iqc_pkg::chg_iqc_cfg_t CFG        = chg_iqc_pkg::CFG_SELECTED,
    parameter type                       bank_t     = logic,
    parameter type                       econst_t   = logic,
    parameter type                       clamp_t    = logic,
    parameter type                       field_wr_t = logic,
    parameter type                       bank_cmd_t = logic
) (
    input  logic      clk,
    input  logic      rst_n,
    input  logic      swap_load,       // active <= shadow at this edge
    input  field_wr_t sw_wr,           // accepted software write of the shadow
    input  logic      commit,          // accepted commit
    input  clamp_t    clamp_staged,
    input  field_wr_t eng_wr,          // sequence write of the shadow
    input  bank_cmd_t cmd,             // end of a block's sequence
    output bank_t     active,
    output econst_t   active_e,
    output bank_t     shadow,
    output bank_t     last_good,
    output clamp_t    clamp_force,
    output logic      swap_pending,
    output logic      commit_pending,
    output logic      swap_ready       // pending, and the shadow constant is formed
);

  import chg_iqc_pkg::*;

  `include "chg_iqc_types.svh"

  localparam int C = CFG.coef_w;
  localparam int T = CFG.taps;
  localparam int FIELDS = num_fields(CFG);
  localparam int FIELD_W = field_bits(CFG);
  localparam int E_W = econst_w(CFG);
  localparam int F_D = offset_frac(CFG);
  localparam int TAP_SUM_W = C + $clog2(T);
  localparam int TAP_LOW_W = TAP_SUM_W / 2;
  localparam int TAP_HIGH_W = TAP_SUM_W - TAP_LOW_W;
  localparam int LOW_PRODUCT_W = C + TAP_LOW_W + 1;
  localparam int HIGH_PRODUCT_W = C + TAP_HIGH_W;
  localparam int E_SUM_W = C + TAP_SUM_W + 2;

  typedef logic signed [C-1:0] coef_t;
  typedef coef_t [FIELDS-1:0] field_array_t;
  typedef logic signed [TAP_SUM_W-1:0] tap_sum_t;
  typedef logic signed [LOW_PRODUCT_W-1:0] low_product_t;
  typedef logic signed [HIGH_PRODUCT_W-1:0] high_product_t;
  typedef logic signed [E_SUM_W-1:0] e_sum_t;

  typedef struct packed {
    high_product_t high;
    low_product_t  low;
  } product_t;

  // ==========================================================================
  // Field helpers
  // ==========================================================================

  function automatic field_array_t bank_fields(chg_iqc_bank_t bank);
    field_array_t fields;
    fields[0] = bank.d_i;
    fields[1] = bank.d_q;
    for (int k = 0; k < T; k++) begin
      fields[2+2*k] = bank.w[k].re;
      fields[3+2*k] = bank.w[k].im;
    end
    return fields;
  endfunction

  function automatic chg_iqc_bank_t fields_bank(field_array_t fields);
    chg_iqc_bank_t bank;
    bank.d_i = fields[0];
    bank.d_q = fields[1];
    for (int k = 0; k < T; k++) begin
      bank.w[k].re = fields[2+2*k];
      bank.w[k].im = fields[3+2*k];
    end
    return bank;
  endfunction

  function automatic int class_of(int field);
    return (field < 2) ? CLASS_OFFSET : CLASS_TAP;
  endfunction

  // lower bound first, so a minimum above the maximum gives the maximum
  function automatic coef_t saturate(coef_t value, chg_iqc_clamp_field_t clamp);
    coef_t raised;
    raised = (value < clamp.min) ? clamp.min : value;
    return (raised > clamp.max) ? clamp.max : raised;
  endfunction

  function automatic field_array_t saturate_fields(field_array_t fields, chg_iqc_clamp_t clamp);
    field_array_t result;
    for (int field = 0; field < FIELDS; field++) begin
      result[field] = saturate(fields[field], clamp[class_of(field)]);
    end
    return result;
  endfunction

  function automatic chg_iqc_clamp_t full_range();
    chg_iqc_clamp_t clamp;
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      clamp[cls].min = {1'b1, {(C - 1) {1'b0}}};
      clamp[cls].max = {1'b0, {(C - 1) {1'b1}}};
    end
    return clamp;
  endfunction

  localparam chg_iqc_clamp_t CLAMP_RESET = full_range();

  // ==========================================================================
  // Requests
  // ==========================================================================

  chg_iqc_field_wr_t sw_in;
  chg_iqc_field_wr_t eng_in;
  chg_iqc_bank_cmd_t cmd_in;
  chg_iqc_clamp_t    staged;
  logic              swap_request;
  logic              keep_good;
  logic              revert;
  logic              shadow_write;

  assign sw_in        = sw_wr;
  assign eng_in       = eng_wr;
  assign cmd_in       = cmd;
  assign staged       = clamp_staged;
  assign swap_request = cmd_in.valid && cmd_in.swap;
  assign keep_good    = cmd_in.valid && cmd_in.keep_good;
  assign revert       = cmd_in.valid && cmd_in.revert;
  assign shadow_write = commit || revert || sw_in.valid || eng_in.valid;

  // ==========================================================================
  // Swap requests
  // ==========================================================================

  logic shadow_written;

  // A request at the edge of a swap load stays pending for the next one. A
  // block end that requests a swap counts as a shadow write, because the
  // block's results all take effect at that edge.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swap_pending   <= 1'b0;
      commit_pending <= 1'b0;
      shadow_written <= 1'b0;
    end else begin
      swap_pending   <= (swap_pending && !swap_load) || commit || swap_request;
      commit_pending <= (commit_pending && !swap_load) || commit;
      shadow_written <= shadow_write || swap_request;
    end
  end

  assign swap_ready = swap_pending && !shadow_written;

  // ==========================================================================
  // Banks and clamps
  // ==========================================================================

  field_array_t   active_fields;
  field_array_t   shadow_fields;
  field_array_t   good_fields;
  field_array_t   committed;
  chg_iqc_clamp_t clamp_in_force;

  assign committed = saturate_fields(shadow_fields, staged);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clamp_in_force <= CLAMP_RESET;
    end else if (commit) begin
      clamp_in_force <= staged;
    end
  end

  // The engine write is applied after the software write, so it wins a
  // field that both name. The ownership rule keeps them apart anyway.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_fields <= '0;
    end else if (commit) begin
      shadow_fields <= committed;
    end else if (revert) begin
      // the offsets keep the values that the sequence wrote
      for (int field = 0; field < FIELDS; field++) begin
        if (class_of(field) == CLASS_TAP) begin
          shadow_fields[field] <= good_fields[field];
        end
      end
    end else begin
      for (int field = 0; field < FIELDS; field++) begin
        if (sw_in.valid && sw_in.field == FIELD_W'(field)) begin
          shadow_fields[field] <= sw_in.value;
        end
        if (eng_in.valid && eng_in.field == FIELD_W'(field)) begin
          shadow_fields[field] <= eng_in.value;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      good_fields <= '0;
    end else if (commit) begin
      good_fields <= committed;
    end else if (keep_good) begin
      good_fields <= active_fields;
    end
  end

  // ==========================================================================
  // Shadow constant e
  // ==========================================================================

  // The tap sums are registered at the first edge after a shadow change and
  // the products at the second. The final sum lies in front of active_e, so
  // e is ready for a swap load two edges after the last write.

  // A full product of the widest build misses the clock at the slow corner,
  // so each is formed as two narrow ones, split at the middle of the tap sum,
  // and the halves are joined in the final sum.
  function automatic product_t multiply(coef_t offset, tap_sum_t sum);
    product_t product;
    product.low  = low_product_t'(offset) * low_product_t'({1'b0, sum[TAP_LOW_W-1:0]});
    product.high = high_product_t'(offset) * high_product_t'(signed'(sum[TAP_SUM_W-1:TAP_LOW_W]));
    return product;
  endfunction

  function automatic e_sum_t joined(product_t product);
    return (e_sum_t'(product.high) <<< TAP_LOW_W) + e_sum_t'(product.low);
  endfunction

  tap_sum_t tap_re;
  tap_sum_t tap_im;

  always_comb begin
    tap_re = '0;
    tap_im = '0;
    for (int k = 0; k < T; k++) begin
      tap_re += tap_sum_t'(shadow_fields[2+2*k]);
      tap_im += tap_sum_t'(shadow_fields[3+2*k]);
    end
  end

  coef_t    sum_d_i;
  coef_t    sum_d_q;
  tap_sum_t sum_re;
  tap_sum_t sum_im;

  always_ff @(posedge clk) begin
    sum_d_i <= shadow_fields[0];
    sum_d_q <= shadow_fields[1];
    sum_re  <= tap_re;
    sum_im  <= tap_im;
  end

  coef_t    prod_d_i;
  coef_t    prod_d_q;
  product_t prod_i_re;
  product_t prod_q_im;
  product_t prod_i_im;
  product_t prod_q_re;

  always_ff @(posedge clk) begin
    prod_d_i  <= sum_d_i;
    prod_d_q  <= sum_d_q;
    prod_i_re <= multiply(sum_d_i, sum_re);
    prod_q_im <= multiply(sum_d_q, sum_im);
    prod_i_im <= multiply(sum_d_i, sum_im);
    prod_q_re <= multiply(sum_d_q, sum_re);
  end

  // d * 2^(W-3) + floor(p / 2^F_D), taken as one floor of d * 2^(C+1) + p
  e_sum_t          e_sum_i;
  e_sum_t          e_sum_q;
  chg_iqc_econst_t shadow_e;

  always_comb begin
    e_sum_i    = (e_sum_t'(prod_d_i) <<< (C + 1)) + joined(prod_i_re) + joined(prod_q_im);
    e_sum_q    = (e_sum_t'(prod_d_q) <<< (C + 1)) + joined(prod_i_im) - joined(prod_q_re);
    shadow_e.i = E_W'(e_sum_i >>> F_D);
    shadow_e.q = E_W'(e_sum_q >>> F_D);
  end

  // ==========================================================================
  // Active bank
  // ==========================================================================

  chg_iqc_econst_t active_e_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_fields <= '0;
      active_e_q    <= '0;
    end else if (swap_load) begin
      active_fields <= shadow_fields;
      active_e_q    <= shadow_e;
    end
  end

  assign active      = fields_bank(active_fields);
  assign active_e    = active_e_q;
  assign shadow      = fields_bank(shadow_fields);
  assign last_good   = fields_bank(good_fields);
  assign clamp_force = clamp_in_force;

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

  localparam int W = CFG.width;

  // e of a bank by the formula, with the tap sums formed first
  function automatic chg_iqc_econst_t econst_of(field_array_t fields);
    chg_iqc_econst_t e;
    longint          d_i;
    longint          d_q;
    longint          sum_r;
    longint          sum_i;
    longint          p_i;
    longint          p_q;
    d_i   = longint'(fields[0]);
    d_q   = longint'(fields[1]);
    sum_r = 0;
    sum_i = 0;
    for (int k = 0; k < T; k++) begin
      sum_r += longint'(fields[2+2*k]);
      sum_i += longint'(fields[3+2*k]);
    end
    p_i = d_i * sum_r + d_q * sum_i;
    p_q = d_i * sum_i - d_q * sum_r;
    e.i = E_W'(d_i * (longint'(1) << (W - 3)) + (p_i >>> F_D));
    e.q = E_W'(d_q * (longint'(1) << (W - 3)) + (p_q >>> F_D));
    return e;
  endfunction

  function automatic logic clamps_ordered(chg_iqc_clamp_t clamp);
    logic ordered;
    ordered = 1'b1;
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      ordered &= (clamp[cls].min <= clamp[cls].max);
    end
    return ordered;
  endfunction

  function automatic logic field_in_range(coef_t value, chg_iqc_clamp_field_t clamp);
    return (value >= clamp.min) && (value <= clamp.max);
  endfunction

  function automatic logic bank_in_range(field_array_t fields, chg_iqc_clamp_t clamp);
    logic in_range;
    in_range = 1'b1;
    for (int field = 0; field < FIELDS; field++) begin
      in_range &= field_in_range(fields[field], clamp[class_of(field)]);
    end
    return in_range;
  endfunction

  // result is source saturated to an ordered clamp: equal to the source
  // inside it, otherwise on the bound that the source lies beyond
  function automatic logic bank_saturated(field_array_t result, field_array_t source,
                                          chg_iqc_clamp_t clamp);
    logic                 saturated;
    chg_iqc_clamp_field_t bounds;
    saturated = 1'b1;
    for (int field = 0; field < FIELDS; field++) begin
      bounds = clamp[class_of(field)];
      if (source[field] < bounds.min) begin
        saturated &= (result[field] == bounds.min);
      end else if (source[field] > bounds.max) begin
        saturated &= (result[field] == bounds.max);
      end else begin
        saturated &= (result[field] == source[field]);
      end
    end
    return saturated;
  endfunction

  function automatic logic class_equal(field_array_t left, field_array_t right, int cls);
    logic equal;
    equal = 1'b1;
    for (int field = 0; field < FIELDS; field++) begin
      if (class_of(field) == cls) begin
        equal &= (left[field] == right[field]);
      end
    end
    return equal;
  endfunction

  // shadow after an edge without a commit or a revert
  function automatic logic shadow_follows(field_array_t result, field_array_t source,
                                          chg_iqc_field_wr_t engine, chg_iqc_field_wr_t software);
    logic follows;
    follows = 1'b1;
    for (int field = 0; field < FIELDS; field++) begin
      if (engine.valid && engine.field == FIELD_W'(field)) begin
        follows &= (result[field] == engine.value);
      end else if (software.valid && software.field == FIELD_W'(field)) begin
        follows &= (result[field] == software.value);
      end else begin
        follows &= (result[field] == source[field]);
      end
    end
    return follows;
  endfunction

  // shadow writes at the last two edges, and software writes since a commit
  logic [       1:0] check_recent;
  logic [FIELDS-1:0] check_loaded;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_recent <= 2'b11;
      check_loaded <= '0;
    end else begin
      check_recent <= {check_recent[0], shadow_write};
      if (commit) begin
        check_loaded <= '0;
      end else begin
        for (int field = 0; field < FIELDS; field++) begin
          if (revert && class_of(field) == CLASS_TAP) begin
            check_loaded[field] <= 1'b0;
          end else if (eng_in.valid && eng_in.field == FIELD_W'(field)) begin
            check_loaded[field] <= 1'b0;
          end else if (sw_in.valid && sw_in.field == FIELD_W'(field)) begin
            check_loaded[field] <= 1'b1;
          end
        end
      end
    end
  end

  logic check_ordered;
  logic check_active_in_range;
  logic check_good_in_range;
  logic check_shadow_in_range;

  always_comb begin
    check_ordered         = clamps_ordered(clamp_in_force);
    check_active_in_range = bank_in_range(active_fields, clamp_in_force);
    check_good_in_range   = bank_in_range(good_fields, clamp_in_force);
    check_shadow_in_range = 1'b1;
    for (int field = 0; field < FIELDS; field++) begin
      check_shadow_in_range &= check_loaded[field] ||
          field_in_range(shadow_fields[field], clamp_in_force[class_of(field)]);
    end
  end

  // active bank and its e
  a_active_at_swap_only :
  assert property (!$stable(active_fields) || !$stable(active_e_q) |-> $past(swap_load))
  else $error("chg_iqc_bank: active bank changed outside a swap load");

  a_swap_loads_shadow :
  assert property ($past(swap_load) |-> active_fields == $past(shadow_fields))
  else $error("chg_iqc_bank: swap load did not take the shadow bank");

  a_active_e_formula :
  assert property (active_e_q == econst_of(active_fields))
  else $error("chg_iqc_bank: active e differs from the formula on the active bank");

  a_shadow_e_formed :
  assert property (check_recent == 2'b00 |-> shadow_e == econst_of(shadow_fields))
  else $error("chg_iqc_bank: shadow e not formed two edges after the last write");

  a_load_after_ready :
  assert property (swap_load |-> $past(swap_ready) && swap_pending && !$past(shadow_write))
  else $error("chg_iqc_bank: swap load without a decision one cycle before");

  a_commit_within_swap :
  assert property (commit_pending |-> swap_pending)
  else $error("chg_iqc_bank: commit pending without a swap pending");

  a_load_clears :
  assert property ($past(
      swap_load && !commit && !swap_request
  ) |-> !swap_pending && !commit_pending)
  else $error("chg_iqc_bank: swap still pending after its load");

  // Clamps that come into force at a commit can exclude the active bank
  // until the committed bank is loaded, so the active bank is held to them
  // only while no commit waits.
  a_active_in_range :
  assert property (check_ordered && !commit_pending |-> check_active_in_range)
  else $error("chg_iqc_bank: active bank outside the clamps in force");

  a_last_good_in_range :
  assert property (check_ordered |-> check_good_in_range)
  else $error("chg_iqc_bank: last-good bank outside the clamps in force");

  a_shadow_in_range :
  assert property (check_ordered |-> check_shadow_in_range)
  else $error("chg_iqc_bank: shadow field outside the clamps without a software write");

  // commit
  a_commit_saturates :
  assert property ($past(
      commit && clamps_ordered(staged)
  ) |-> bank_saturated(
      shadow_fields, $past(shadow_fields), $past(staged)
  ))
  else $error("chg_iqc_bank: commit did not saturate the shadow bank");

  a_commit_aligns :
  assert property ($past(
      commit
  ) |-> good_fields == shadow_fields && clamp_in_force == $past(
      staged
  ) && swap_pending && commit_pending)
  else $error("chg_iqc_bank: commit did not load last good, the clamps and the swap request");

  a_clamp_at_commit_only :
  assert property (!$stable(clamp_in_force) |-> $past(commit))
  else $error("chg_iqc_bank: clamps in force changed outside a commit");

  // last good and revert
  a_good_copies_active :
  assert property ($past(keep_good && !commit) |-> good_fields == $past(active_fields))
  else $error("chg_iqc_bank: good block did not copy the active bank");

  a_good_held :
  assert property (!$stable(good_fields) |-> $past(keep_good || commit))
  else $error("chg_iqc_bank: last-good bank changed outside a good block or a commit");

  a_revert_loads_good :
  assert property ($past(
      revert && !commit
  ) |-> class_equal(
      shadow_fields, $past(good_fields), CLASS_TAP
  ))
  else $error("chg_iqc_bank: revert did not load the last-good taps");

  a_revert_keeps_offsets :
  assert property ($past(
      revert && !commit
  ) |-> class_equal(
      shadow_fields, $past(shadow_fields), CLASS_OFFSET
  ))
  else $error("chg_iqc_bank: revert changed the shadow offsets");

  a_shadow_written :
  assert property ($past(
      !commit && !revert
  ) |-> shadow_follows(
      shadow_fields, $past(shadow_fields), $past(eng_in), $past(sw_in)
  ))
  else $error("chg_iqc_bank: shadow bank differs from its writes");

  // requests that never meet
  a_no_engine_write_in_swap :
  assert property (eng_in.valid |-> !swap_pending)
  else $error("chg_iqc_bank: engine write while a swap is pending");

  a_no_software_in_swap :
  assert property (sw_in.valid || commit |-> !swap_pending)
  else $error("chg_iqc_bank: software write or commit while a swap is pending");

  a_no_commit_with_engine :
  assert property (commit |-> !eng_in.valid && !sw_in.valid && !revert && !keep_good && !swap_request)
  else $error("chg_iqc_bank: commit together with a write or a bank action");

  a_no_software_with_engine :
  assert property (sw_in.valid |-> !eng_in.valid && !revert)
  else $error("chg_iqc_bank: software write together with an engine write");

  a_revert_alone :
  assert property (revert |-> !eng_in.valid && !keep_good && swap_request)
  else $error("chg_iqc_bank: revert together with a write or a good block, or without a swap");
`endif

endmodule
