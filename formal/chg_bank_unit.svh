// ============================================================================
// chg_bank_unit.svh : bank unit and its outputs in proof harnesses
// ============================================================================

// Included in a harness body that has clk, rst_n, swap_point and the bank's
// request inputs.

chg_bank_t  active;
chg_bank_t  shadow;
chg_bank_t  last_good;
chg_clamp_t clamp_force;
logic       swap_pending;
logic       commit_pending;
logic       swap_done;
logic       commit_done;

chg_bank #(
    .CFG       (CFG),
    .bank_t    (chg_bank_t),
    .clamp_t   (chg_clamp_t),
    .lane_wr_t (chg_lane_wr_t),
    .field_wr_t(chg_field_wr_t)
) u_bank (
    .clk           (clk),
    .rst_n         (rst_n),
    .swap_point    (swap_point),
    .sw_wr         (sw_wr),
    .commit        (commit),
    .clamp_staged  (clamp_staged),
    .eng_wr        (eng_wr),
    .eng_swap_req  (eng_swap_req),
    .copy_good     (copy_good),
    .revert        (revert),
    .active        (active),
    .shadow        (shadow),
    .last_good     (last_good),
    .clamp_force   (clamp_force),
    .swap_pending  (swap_pending),
    .commit_pending(commit_pending),
    .swap_done     (swap_done),
    .commit_done   (commit_done)
);
