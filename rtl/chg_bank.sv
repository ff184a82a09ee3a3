// ============================================================================
// chg_bank.sv : coefficient banks, clamps in force and swaps
// ============================================================================

module chg_bank #(
    parameter chg_pkg::chg_cfg_t CFG        = chg_pkg::CFG_DEFAULT,
    parameter type               bank_t     = logic,
    parameter type               clamp_t    = logic,
    parameter type               lane_wr_t  = logic,
    parameter type               field_wr_t = logic
) (
    input  logic      clk,
    input  logic      rst_n,
    input  logic      swap_point,
    input  field_wr_t sw_wr,           // accepted software write to the shadow bank
    input  logic      commit,          // accepted commit
    input  clamp_t    clamp_staged,    // clamps as last written by software
    input  lane_wr_t  eng_wr,          // engine write of one shadow lane
    input  logic      eng_swap_req,    // update or revert decided
    input  logic      copy_good,       // active bank becomes last good
    input  logic      revert,          // last good bank copied into the shadow
    output bank_t     active,
    output bank_t     shadow,
    output bank_t     last_good,
    output clamp_t    clamp_force,     // clamps in force
    output logic      swap_pending,
    output logic      commit_pending,
    output logic      swap_done,       // a swap landed at the last edge
    output logic      commit_done      // the swap that landed was a commit
);

  import chg_pkg::*;

  `include "chg_types.svh"

  localparam int LANES = CFG.lanes;
  localparam int C = CFG.coef_w;
  localparam int LANE_W = lane_bits(CFG);

  typedef logic signed [C-1:0] coef_word_t;

  // ==========================================================================
  // Field helpers
  // ==========================================================================

  function automatic coef_word_t field_value(chg_coef_t coef, int field);
    case (field)
      FIELD_K: return coef.k;
      FIELD_G: return coef.g;
      FIELD_S: return coef.s;
      default: return coef.b;
    endcase
  endfunction

  function automatic coef_word_t limit(coef_word_t value, chg_clamp_field_t clamp);
    if (value < clamp.min) begin
      return clamp.min;
    end else if (value > clamp.max) begin
      return clamp.max;
    end
    return value;
  endfunction

  function automatic chg_coef_t limit_lane(chg_coef_t coef, chg_clamp_t clamp);
    chg_coef_t result;
    result.k = limit(coef.k, clamp[FIELD_K]);
    result.g = limit(coef.g, clamp[FIELD_G]);
    result.s = limit(coef.s, clamp[FIELD_S]);
    result.b = limit(coef.b, clamp[FIELD_B]);
    return result;
  endfunction

  function automatic chg_clamp_t full_range();
    chg_clamp_t clamp;
    for (int field = 0; field < NUM_FIELDS; field++) begin
      clamp[field].min = {1'b1, {(C - 1) {1'b0}}};
      clamp[field].max = {1'b0, {(C - 1) {1'b1}}};
    end
    return clamp;
  endfunction

  localparam chg_clamp_t CLAMP_RESET = full_range();

  // ==========================================================================
  // Swap requests
  // ==========================================================================

  logic swap_now;
  logic commit_now;

  assign swap_now   = swap_point && swap_pending;
  assign commit_now = swap_now && commit_pending;

  // A request at the edge of a swap point stays pending for the next one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swap_pending   <= 1'b0;
      commit_pending <= 1'b0;
      swap_done      <= 1'b0;
      commit_done    <= 1'b0;
    end else begin
      swap_pending   <= (swap_pending && !swap_point) || eng_swap_req || commit;
      commit_pending <= (commit_pending && !swap_point) || commit;
      swap_done      <= swap_now;
      commit_done    <= commit_now;
    end
  end

  // ==========================================================================
  // Commit image
  // ==========================================================================

  bank_t committed;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      committed[lane] = limit_lane(shadow[lane], clamp_staged);
    end
  end

  // ==========================================================================
  // Software write
  // ==========================================================================

  coef_word_t sw_value;

  assign sw_value = limit(sw_wr.value, clamp_force[sw_wr.field]);

  // ==========================================================================
  // Banks and clamps
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clamp_force <= CLAMP_RESET;
    end else if (commit_now) begin
      clamp_force <= clamp_staged;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= '0;
    end else if (commit_now) begin
      active <= committed;
    end else if (swap_now) begin
      active <= shadow;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_good <= '0;
    end else if (commit_now) begin
      last_good <= committed;
    end else if (copy_good) begin
      last_good <= active;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow <= '0;
    end else if (commit_now) begin
      shadow <= committed;
    end else if (revert) begin
      shadow <= last_good;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (eng_wr.valid && eng_wr.lane == LANE_W'(lane)) begin
          shadow[lane] <= eng_wr.coef;
        end else if (sw_wr.valid && sw_wr.lane == LANE_W'(lane)) begin
          case (sw_wr.field)
            2'(FIELD_K): shadow[lane].k <= sw_value;
            2'(FIELD_G): shadow[lane].g <= sw_value;
            2'(FIELD_S): shadow[lane].s <= sw_value;
            default:     shadow[lane].b <= sw_value;
          endcase
        end
      end
    end
  end

  // ==========================================================================
  // Check helpers
  // ==========================================================================

  function automatic logic lane_in_range(chg_coef_t coef, chg_clamp_t clamp);
    logic in_range;
    in_range = 1'b1;
    for (int field = 0; field < NUM_FIELDS; field++) begin
      in_range &= (field_value(coef, field) >= clamp[field].min);
      in_range &= (field_value(coef, field) <= clamp[field].max);
    end
    return in_range;
  endfunction

  function automatic logic bank_in_range(chg_bank_t bank, chg_clamp_t clamp);
    logic in_range;
    in_range = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      in_range &= lane_in_range(bank[lane], clamp);
    end
    return in_range;
  endfunction

  function automatic logic clamp_ordered(chg_clamp_t clamp);
    logic ordered;
    ordered = 1'b1;
    for (int field = 0; field < NUM_FIELDS; field++) begin
      ordered &= (clamp[field].min <= clamp[field].max);
    end
    return ordered;
  endfunction

  // result is source saturated to clamp: inside the clamp, and equal to the
  // source unless it sits on the bound that the source lies beyond
  function automatic logic value_saturated(coef_word_t result, coef_word_t source,
                                           chg_clamp_field_t clamp);
    return result >= clamp.min && result <= clamp.max
        && ((result == source)
            || (result == clamp.min && source < result)
            || (result == clamp.max && source > result));
  endfunction

  function automatic logic bank_saturated(chg_bank_t result, chg_bank_t source, chg_clamp_t clamp);
    logic saturated;
    saturated = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int field = 0; field < NUM_FIELDS; field++) begin
        saturated &= value_saturated(field_value(result[lane], field),
                                     field_value(source[lane], field), clamp[field]);
      end
    end
    return saturated;
  endfunction

  // Shadow after an edge without a commit or a revert. An engine write takes
  // its lane whole and wins over a software write to the same lane, which
  // the registers refuse at such a time anyway.
  function automatic logic shadow_written(chg_bank_t result, chg_bank_t source,
                                          chg_lane_wr_t engine, chg_field_wr_t software,
                                          chg_clamp_t clamp);
    logic       written;
    logic       engine_lane;
    logic       software_field;
    logic       from_engine;
    logic       from_software;
    logic       held;
    coef_word_t result_field;
    written = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      engine_lane = engine.valid && engine.lane == LANE_W'(lane);
      for (int field = 0; field < NUM_FIELDS; field++) begin
        software_field = software.valid && software.lane == LANE_W'(lane)
            && software.field == 2'(field);
        result_field = field_value(result[lane], field);
        from_engine = (result_field == field_value(engine.coef, field));
        from_software = value_saturated(result_field, software.value, clamp[field]);
        held = (result_field == field_value(source[lane], field));
        written &= (engine_lane && from_engine) || (!engine_lane && software_field && from_software)
            || (!engine_lane && !software_field && held);
      end
    end
    return written;
  endfunction

  // ==========================================================================
  // Formal checks
  // ==========================================================================

  // The formal reader takes no implication, so each property is a single
  // expression over registered copies of the previous cycle.
`ifdef FORMAL
  logic          formal_past_valid;
  logic          past_swap;
  logic          past_commit;
  logic          past_good;
  logic          past_revert;
  chg_bank_t     past_active;
  chg_bank_t     past_shadow;
  chg_bank_t     past_last_good;
  chg_clamp_t    past_clamp_force;
  chg_clamp_t    past_clamp_staged;
  chg_lane_wr_t  past_eng_wr;
  chg_field_wr_t past_sw_wr;
  logic          formal_saturated;
  logic          formal_aligned;
  logic          formal_written;
  logic          formal_in_range;
  logic          formal_commit_ordered;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      formal_past_valid <= 1'b0;
      past_swap         <= 1'b0;
      past_commit       <= 1'b0;
      past_good         <= 1'b0;
      past_revert       <= 1'b0;
      past_active       <= '0;
      past_shadow       <= '0;
      past_last_good    <= '0;
      past_clamp_force  <= '0;
      past_clamp_staged <= '0;
      past_eng_wr       <= '0;
      past_sw_wr        <= '0;
    end else begin
      formal_past_valid <= 1'b1;
      past_swap         <= swap_point && swap_pending;
      past_commit       <= swap_point && commit_pending;
      past_good         <= copy_good;
      past_revert       <= revert;
      past_active       <= active;
      past_shadow       <= shadow;
      past_last_good    <= last_good;
      past_clamp_force  <= clamp_force;
      past_clamp_staged <= clamp_staged;
      past_eng_wr       <= eng_wr;
      past_sw_wr        <= sw_wr;
    end
  end

  assign formal_saturated = bank_saturated(active, past_shadow, past_clamp_staged);
  assign formal_aligned   = (shadow == active) && (last_good == active);

  always_comb begin
    formal_written = shadow_written(shadow, past_shadow, past_eng_wr, past_sw_wr, past_clamp_force);
    formal_in_range = bank_in_range(active, clamp_force);
    formal_in_range &= bank_in_range(shadow, clamp_force);
    formal_in_range &= bank_in_range(last_good, clamp_force);
    formal_in_range &= clamp_ordered(clamp_force);
    formal_commit_ordered = !commit_pending || clamp_ordered(clamp_staged);
  end

  always_comb begin
    f_active_held : assert (!formal_past_valid || past_swap || active == past_active);

    f_swap_loads_shadow :
    assert (!formal_past_valid || !past_swap || past_commit || active == past_shadow);

    f_commit_loads_saturated : assert (!formal_past_valid || !past_commit || formal_saturated);

    f_commit_aligns_banks : assert (!formal_past_valid || !past_commit || formal_aligned);

    f_clamp_force_at_commit :
    assert (!formal_past_valid || clamp_force == (past_commit ? past_clamp_staged : past_clamp_force));

    f_banks_in_range : assert (formal_in_range);

    f_commit_clamps_ordered : assert (formal_commit_ordered);

    f_good_copies_active :
    assert (!formal_past_valid || !past_good || past_commit || last_good == past_active);

    f_last_good_held :
    assert (!formal_past_valid || past_good || past_commit || last_good == past_last_good);

    f_revert_loads_last_good :
    assert (!formal_past_valid || !past_revert || past_commit || shadow == past_last_good);

    f_shadow_written : assert (!formal_past_valid || past_revert || past_commit || formal_written);
  end
`endif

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

  logic check_in_range;
  logic check_commit_ordered;
  logic check_engine_in_range;
  logic check_plain_edge;

  assign check_plain_edge = !commit_now && !revert;

  always_comb begin
    check_in_range = bank_in_range(active, clamp_force);
    check_in_range &= bank_in_range(shadow, clamp_force);
    check_in_range &= bank_in_range(last_good, clamp_force);
    check_in_range &= clamp_ordered(clamp_force);
    check_commit_ordered  = !commit_pending || clamp_ordered(clamp_staged);
    check_engine_in_range = !eng_wr.valid || lane_in_range(eng_wr.coef, clamp_force);
  end

  // swaps
  a_active_at_swap_only :
  assert property (!$stable(active) |-> $past(swap_point && swap_pending))
  else $error("chg_bank: active bank changed outside a swap point");

  a_swap_loads_shadow :
  assert property ($past(swap_now && !commit_pending) |-> active == $past(shadow))
  else $error("chg_bank: swap did not load the shadow bank");

  a_commit_loads_saturated :
  assert property ($past(commit_now) |-> bank_saturated(active, $past(shadow), $past(clamp_staged)))
  else $error("chg_bank: commit did not load the saturated shadow bank");

  a_commit_aligns_banks :
  assert property ($past(commit_now) |-> shadow == active && last_good == active)
  else $error("chg_bank: banks differ after a commit");

  a_swap_done_clears :
  assert property (swap_done |-> !swap_pending || $past(eng_swap_req || commit))
  else $error("chg_bank: swap still pending after it landed");

  a_commit_within_swap :
  assert property (commit_pending |-> swap_pending)
  else $error("chg_bank: commit pending without a swap pending");

  // last-good bank and revert
  a_good_copies_active :
  assert property ($past(copy_good && !commit_now) |-> last_good == $past(active))
  else $error("chg_bank: good block did not copy the active bank into the last-good bank");

  a_last_good_held :
  assert property (!$stable(last_good) |-> $past(copy_good || commit_now))
  else $error("chg_bank: last-good bank changed outside a good block or a commit");

  a_revert_loads_last_good :
  assert property ($past(revert && !commit_now) |-> shadow == $past(last_good))
  else $error("chg_bank: revert did not load the last-good bank into the shadow");

  // shadow writes
  a_shadow_written :
  assert property ($past(
      check_plain_edge
  ) |-> shadow_written(
      shadow, $past(shadow), $past(eng_wr), $past(sw_wr), $past(clamp_force)
  ))
  else $error("chg_bank: shadow bank differs from its writes");

  // clamps
  a_clamp_force_at_commit :
  assert property (!$stable(clamp_force) |-> $past(swap_point && commit_pending))
  else $error("chg_bank: clamps in force changed outside a commit");

  a_clamp_force_staged :
  assert property ($past(commit_now) |-> clamp_force == $past(clamp_staged))
  else $error("chg_bank: clamps in force differ from the staged clamps");

  a_banks_in_range :
  assert property (check_in_range)
  else $error("chg_bank: a bank field lies outside the clamps in force");

  a_commit_clamps_ordered :
  assert property (check_commit_ordered)
  else $error("chg_bank: commit pending with a staged minimum above its maximum");

  a_engine_in_range :
  assert property (check_engine_in_range)
  else $error("chg_bank: engine write outside the clamps in force");

  // requests that never meet
  a_no_revert_with_engine_write :
  assert property (!(revert && eng_wr.valid))
  else $error("chg_bank: revert and engine write on one edge");

  a_no_good_with_revert :
  assert property (!(copy_good && revert))
  else $error("chg_bank: good block and revert on one edge");

  a_no_engine_write_in_commit :
  assert property (commit_pending |-> !eng_wr.valid && !eng_swap_req)
  else $error("chg_bank: engine write while a commit is pending");

  a_no_software_write_in_swap :
  assert property (sw_wr.valid |-> !swap_pending && !eng_wr.valid && !revert)
  else $error("chg_bank: software write while a swap is pending or the engine writes");

  a_no_commit_in_swap :
  assert property (commit |-> !swap_pending)
  else $error("chg_bank: commit accepted while a swap is pending");

  a_no_engine_at_swap_point :
  assert property (swap_point |-> !eng_wr.valid && !eng_swap_req && !revert && !copy_good)
  else $error("chg_bank: engine request at a swap point");
`endif

endmodule
