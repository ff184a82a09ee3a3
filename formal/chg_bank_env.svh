// ============================================================================
// chg_bank_env.svh : environment of the bank ports in proof harnesses
// ============================================================================

// Included in a harness body that has clk, rst_n, the bank's request inputs,
// clamp_force and swap_pending.

// ----------------------------------------------------------------------------
// Helpers
// ----------------------------------------------------------------------------

function automatic logic signed [CFG.coef_w-1:0] field_of(chg_coef_t coef, int field);
  case (field)
    FIELD_K: return coef.k;
    FIELD_G: return coef.g;
    FIELD_S: return coef.s;
    default: return coef.b;
  endcase
endfunction

function automatic logic lane_in_clamps(chg_coef_t coef, chg_clamp_t clamp);
  return coef.k >= clamp[FIELD_K].min && coef.k <= clamp[FIELD_K].max
      && coef.g >= clamp[FIELD_G].min && coef.g <= clamp[FIELD_G].max
      && coef.s >= clamp[FIELD_S].min && coef.s <= clamp[FIELD_S].max
      && coef.b >= clamp[FIELD_B].min && coef.b <= clamp[FIELD_B].max;
endfunction

function automatic logic clamps_ordered(chg_clamp_t clamp);
  logic ordered;
  ordered = 1'b1;
  for (int field = 0; field < NUM_FIELDS; field++) begin
    ordered &= (clamp[field].min <= clamp[field].max);
  end
  return ordered;
endfunction

// ----------------------------------------------------------------------------
// Environment
// ----------------------------------------------------------------------------

logic       reset_seen = 1'b0;
logic       staged_locked;
chg_clamp_t past_staged;

always_ff @(posedge clk) begin
  reset_seen  <= reset_seen || !rst_n;
  past_staged <= clamp_staged;
end

always_ff @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    staged_locked <= 1'b0;
  end else begin
    staged_locked <= swap_pending || commit;
  end
end

// Requests that the rest of the design keeps apart (software against the
// engine, revert against engine writes) are left free, because the proofs
// hold without them.
always_comb begin
  // power-on reset from chg_reset_sync
  e_reset_first : assume (reset_seen || !rst_n);

  // chg_regs refuses a commit while a staged minimum lies above its maximum
  e_commit_ordered : assume (!commit || clamps_ordered(clamp_staged));

  // chg_regs refuses clamp writes while a swap is pending, and the commit
  // itself is the only write of its cycle
  e_staged_held : assume (!staged_locked || clamp_staged == past_staged);

  // chg_adapt saturates every engine write to the clamps in force
  e_engine_in_clamps : assume (!eng_wr.valid || lane_in_clamps(eng_wr.coef, clamp_force));
end
