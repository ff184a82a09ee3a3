// ============================================================================
// chg_bank_formal.sv : proof harness of the coefficient banks
// ============================================================================

// Ports are declared in the body because their types come from
// chg_types.svh, which must be included after the build is chosen.
module chg_bank_formal (
    clk,
    rst_n,
    swap_point,
    sw_wr,
    commit,
    clamp_staged,
    eng_wr,
    eng_swap_req,
    copy_good,
    revert
);

  import chg_pkg::*;

  localparam chg_cfg_t CFG = CFG_B2W8C14;

  `include "chg_types.svh"

  input logic          clk;
  input logic          rst_n;
  input logic          swap_point;
  input chg_field_wr_t sw_wr;
  input logic          commit;
  input chg_clamp_t    clamp_staged;
  input chg_lane_wr_t  eng_wr;
  input logic          eng_swap_req;
  input logic          copy_good;
  input logic          revert;

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

  `include "chg_bank_unit.svh"

  // ==========================================================================
  // Environment
  // ==========================================================================

  `include "chg_bank_env.svh"

  // ==========================================================================
  // Previous cycle
  // ==========================================================================

  logic          observed;
  logic          expected_pending;
  logic          expected_commit;
  logic          swap_due;
  logic          commit_due;
  logic          past_good;
  logic          past_revert;
  chg_lane_wr_t  past_eng_wr;
  chg_field_wr_t past_sw_wr;
  chg_clamp_t    past_clamp_force;
  chg_bank_t     past_active;
  chg_bank_t     past_shadow;
  chg_bank_t     past_last_good;

  always_ff @(posedge clk) begin
    past_good        <= copy_good;
    past_revert      <= revert;
    past_eng_wr      <= eng_wr;
    past_sw_wr       <= sw_wr;
    past_clamp_force <= clamp_force;
    past_active      <= active;
    past_shadow      <= shadow;
    past_last_good   <= last_good;
  end

  // Pending swaps are modelled here from the requests, apart from the unit's
  // own swap_now, so a fault in its definition still shows.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      observed         <= 1'b0;
      expected_pending <= 1'b0;
      expected_commit  <= 1'b0;
      swap_due         <= 1'b0;
      commit_due       <= 1'b0;
    end else begin
      observed         <= 1'b1;
      expected_pending <= (expected_pending && !swap_point) || eng_swap_req || commit;
      expected_commit  <= (expected_commit && !swap_point) || commit;
      swap_due         <= swap_point && expected_pending;
      commit_due       <= swap_point && expected_commit;
    end
  end

  // ==========================================================================
  // Swaps seen at the ports
  // ==========================================================================

  always_comb begin
    f_pending_as_requested :
    assert (swap_pending == expected_pending && commit_pending == expected_commit);

    f_done_at_swap : assert (!observed || (swap_done == swap_due && commit_done == commit_due));

    f_active_at_swap_only : assert (!observed || swap_due || active == past_active);

    f_swap_takes_shadow : assert (!observed || !swap_due || commit_due || active == past_shadow);

    f_clamps_at_commit_only : assert (!observed || commit_due || clamp_force == past_clamp_force);

    // Without it the induction step starts from a commit pending with no
    // swap pending, where the staged clamps are free to change.
    f_commit_within_swap : assert (!commit_pending || swap_pending);
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  always_comb begin
    c_commit_swap : cover (commit_done);

    c_engine_swap : cover (swap_done && !commit_done && active != past_active);

    c_commit_saturates : cover (commit_done && active != past_shadow);

    c_good_copy : cover (observed && past_good && !commit_done && last_good != past_last_good);

    c_revert_load : cover (observed && past_revert && !commit_done && shadow != past_shadow);
  end

  // a software write to lane 0 with no other write or commit on its edge
  logic software_alone;

  assign software_alone = observed && past_sw_wr.valid && past_sw_wr.lane == '0
      && !past_eng_wr.valid && !past_revert && !commit_done;

  for (genvar field = 0; field < NUM_FIELDS; field++) begin : g_field
    always_comb begin
      c_commit_clamps_field :
      cover (commit_done && field_of(active[0], field) != field_of(past_shadow[0], field));

      c_software_clamps_field :
      cover (software_alone && past_sw_wr.field == 2'(field)
             && field_of(shadow[0], field) != past_sw_wr.value);
    end
  end

endmodule
