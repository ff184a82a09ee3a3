// ============================================================================
// chg_carry_check.sv : hold carries kept and reverted with the banks
// ============================================================================

module chg_carry_check #(
    parameter int BANK_W = 1,
    parameter int CARRY_W = 2
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      swap_now,
    input logic                      commit_now,
    input logic                      commit_done,
    input logic                      copy_good,
    input logic                      revert,
    input logic        [ BANK_W-1:0] shadow,
    input logic        [ BANK_W-1:0] last_good,
    input logic signed [CARRY_W-1:0] carry           [chg_pkg::NUM_FIELDS],
    input logic signed [CARRY_W-1:0] alt_carry,
    input logic signed [CARRY_W-1:0] active_carry    [chg_pkg::NUM_FIELDS],
    input logic signed [CARRY_W-1:0] active_alt_carry,
    input logic signed [CARRY_W-1:0] good_carry      [chg_pkg::NUM_FIELDS],
    input logic signed [CARRY_W-1:0] good_alt_carry
);

  // The alternating carry of B is held beside the four field carries.
  typedef logic [chg_pkg::NUM_FIELDS:0][CARRY_W-1:0] carries_t;

  carries_t carry_word;
  carries_t active_word;
  carries_t good_word;

  always_comb begin
    carry_word[chg_pkg::NUM_FIELDS]  = alt_carry;
    active_word[chg_pkg::NUM_FIELDS] = active_alt_carry;
    good_word[chg_pkg::NUM_FIELDS]   = good_alt_carry;
    for (int field = 0; field < chg_pkg::NUM_FIELDS; field++) begin
      carry_word[field]  = carry[field];
      active_word[field] = active_carry[field];
      good_word[field]   = good_carry[field];
    end
  end

  logic check_off;

  assign check_off = !rst_n;

  default clocking @(posedge clk);
  endclocking

  default disable iff (check_off);

  // ==========================================================================
  // Carries of the banks
  // ==========================================================================

  // The copies follow the bank's own swaps and last-good writes. A commit
  // clears them at its swap, one edge before the hold pass clears its own.
  carries_t landed;
  carries_t kept;
  carries_t kept_from_active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      landed           <= '0;
      kept             <= '0;
      kept_from_active <= '0;
    end else begin
      if (commit_now) begin
        landed <= '0;
      end else if (swap_now) begin
        landed <= carry_word;
      end

      if (commit_now) begin
        kept             <= '0;
        kept_from_active <= '0;
      end else if (copy_good) begin
        kept             <= landed;
        kept_from_active <= active_word;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // same properties as the bank carry proof
  a_good_keeps_carry :
  assert property (commit_done || good_word == kept_from_active)
  else $error("chg_carry_check: carries kept differ from the active carries at the last good block");

  a_revert_loads_pair :
  assert property ($past(revert && !commit_now) |-> shadow == $past(last_good)
                   && carry_word == $past(kept_from_active))
  else $error("chg_carry_check: revert did not load the last-good bank with its carries");

  a_commit_clears_carries :
  assert property ($past(commit_done) |-> carry_word == '0 && good_word == '0)
  else $error("chg_carry_check: carries not cleared by a commit");

  // These two hold only on the block schedule of the design, which the
  // proof leaves free.
  a_active_carry_landed :
  assert property (copy_good |-> active_word == landed)
  else $error("chg_carry_check: carries of the active bank differ from those of the bank that landed");

  a_revert_loads_landed :
  assert property ($past(revert && !commit_now) |-> carry_word == $past(kept))
  else $error("chg_carry_check: revert did not load the carries of the last-good bank");

endmodule

// ============================================================================
// Binding
// ============================================================================

bind chg_tiadc chg_carry_check #(
    .BANK_W ($bits(shadow)),
    .CARRY_W($clog2(CFG.lanes) + 1)
) u_carry_check (
    .clk             (clk),
    .rst_n           (core_rst_n),
    .swap_now        (u_bank.swap_now),
    .commit_now      (u_bank.commit_now),
    .commit_done     (commit_done),
    .copy_good       (decision.valid && decision.good),
    .revert          (decision.valid && decision.revert),
    .shadow          (shadow),
    .last_good       (last_good),
    .carry           (u_adapt.u_hold.carry),
    .alt_carry       (u_adapt.u_hold.alt_carry),
    .active_carry    (u_adapt.u_hold.active_carry),
    .active_alt_carry(u_adapt.u_hold.active_alt_carry),
    .good_carry      (u_adapt.u_hold.good_carry),
    .good_alt_carry  (u_adapt.u_hold.good_alt_carry)
);
