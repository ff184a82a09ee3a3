// ============================================================================
// chg_iqc_stats.sv : lag-product statistics and snapshot of the I/Q corrector
// ============================================================================

module chg_iqc_stats #(
    parameter chg_iqc_pkg::chg_iqc_cfg_t CFG = chg_iqc_pkg::CFG_SELECTED,
    parameter type out_t = logic,
    parameter type snap_t = logic
) (
    input  logic  clk,
    input  logic  rst_n,
    input  out_t  out,          // R6
    output snap_t snap,
    output logic  snap_valid    // first cycle of a new snapshot, E + SNAP_DELAY
);

endmodule
