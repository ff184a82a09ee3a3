// ============================================================================
// chg_bank_carry_formal.sv : proof harness of the carries kept with banks
// ============================================================================

// Ports are declared in the body because their types come from
// chg_types.svh, which must be included after the build is chosen.
module chg_bank_carry_formal (
    clk,
    rst_n,
    swap_point,
    sw_wr,
    commit,
    clamp_staged,
    eng_wr,
    eng_swap_req,
    copy_good,
    revert,
    alt_hold,
    change_valid,
    change_last,
    change_write,
    change_odd,
    change,
    change_limited
);

  import chg_pkg::*;

  localparam chg_cfg_t CFG = CFG_B2W8C14;

  `include "chg_types.svh"

  localparam int C = CFG.coef_w;
  localparam int CARRY_W = $clog2(CFG.lanes) + 1;

  typedef logic [NUM_FIELDS-1:0][CARRY_W-1:0] carries_t;

  input logic                            clk;
  input logic                            rst_n;
  input logic                            swap_point;
  input chg_field_wr_t                   sw_wr;
  input logic                            commit;
  input chg_clamp_t                      clamp_staged;
  input chg_lane_wr_t                    eng_wr;
  input logic                            eng_swap_req;
  input logic                            copy_good;
  input logic                            revert;
  input logic                            alt_hold;
  input logic                            change_valid;
  input logic                            change_last;
  input logic                            change_write;
  input logic                            change_odd;
  input logic [NUM_FIELDS-1:0][C:0]      change;
  input logic [NUM_FIELDS-1:0]           change_limited;

  // ==========================================================================
  // Units under proof
  // ==========================================================================

  `include "chg_bank_unit.svh"

  // The decision and the commit reach the hold pass as chg_adapt passes
  // them. Its writes stay free, as engine writes of the bank environment.
  logic                                  hold_valid;
  logic                                  hold_write;
  logic                                  hold_last;
  logic [lane_bits(CFG)-1:0]             hold_lane;
  logic [NUM_FIELDS-1:0][C+1:0]          hold_value;
  logic                                  hold_busy;

  chg_adapt_hold #(
      .CFG   (CFG),
      .bank_t(chg_bank_t)
  ) u_hold (
      .clk           (clk),
      .rst_n         (rst_n),
      .good          (copy_good),
      .revert        (revert),
      .commit        (commit_done),
      .alt_hold      (alt_hold),
      .change_valid  (change_valid),
      .change_last   (change_last),
      .change_write  (change_write),
      .change_odd    (change_odd),
      .change        (change),
      .change_limited(change_limited),
      .shadow        (shadow),
      .hold_valid    (hold_valid),
      .hold_write    (hold_write),
      .hold_last     (hold_last),
      .hold_lane     (hold_lane),
      .hold_value    (hold_value),
      .busy          (hold_busy)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================

  `include "chg_bank_env.svh"

  always_comb begin
    // chg_adapt issues no lane during the hold pass
    e_change_quiet :
    assume (!change_valid || (!u_hold.block_end && !u_hold.issue && !u_hold.held_valid));

    // decisions and commits wait for the hold pass
    e_restart_quiet : assume (!(copy_good || revert || commit_done) || !hold_busy);

    // chg_guard decides only apart from a landing commit
    e_commit_apart : assume (!(commit_done && (copy_good || revert)));
  end

  // ==========================================================================
  // Carries of the hold pass
  // ==========================================================================

  carries_t carry;
  carries_t active_carry;
  carries_t good_carry;

  for (genvar field = 0; field < NUM_FIELDS; field++) begin : g_carry
    assign carry[field]        = u_hold.carry[field];
    assign active_carry[field] = u_hold.active_carry[field];
    assign good_carry[field]   = u_hold.good_carry[field];
  end

  // The kept carries follow the bank's own last-good writes, so a hold pass
  // that kept them at other edges shows.
  logic                 observed;
  logic                 past_commit;
  logic                 past_commit_done;
  logic                 past_revert;
  carries_t             kept;
  logic [CARRY_W-1:0]   kept_alt;
  carries_t             past_kept;
  logic [CARRY_W-1:0]   past_kept_alt;
  chg_bank_t            past_last_good;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept     <= '0;
      kept_alt <= '0;
    end else if (swap_point && commit_pending) begin
      kept     <= '0;
      kept_alt <= '0;
    end else if (copy_good) begin
      kept     <= active_carry;
      kept_alt <= u_hold.active_alt_carry;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      observed <= 1'b0;
    end else begin
      observed <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    past_commit      <= swap_point && commit_pending;
    past_commit_done <= commit_done;
    past_revert      <= revert;
    past_kept        <= kept;
    past_kept_alt    <= kept_alt;
    past_last_good   <= last_good;
  end

  always_comb begin
    f_good_keeps_carry :
    assert (commit_done || (good_carry == kept && u_hold.good_alt_carry == kept_alt));

    f_revert_loads_pair :
    assert (!observed || !past_revert || past_commit
            || (shadow == past_last_good && carry == past_kept
                && u_hold.alt_carry == past_kept_alt));

    f_commit_clears_carries :
    assert (!observed || !past_commit_done
            || (carry == '0 && u_hold.alt_carry == '0 && good_carry == '0
                && u_hold.good_alt_carry == '0));

    // induction aid, as in the bank harness
    f_commit_within_swap : assert (!commit_pending || swap_pending);
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  always_comb begin
    c_revert_with_carry : cover (observed && past_revert && carry != '0 && u_hold.alt_carry != '0);

    c_commit_clears : cover (commit_done && u_hold.good_alt_carry != '0);
  end

endmodule
