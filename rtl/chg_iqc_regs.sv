// ============================================================================
// chg_iqc_regs.sv : I/Q corrector APB4 register file and interrupt
// ============================================================================

module chg_iqc_regs #(
    parameter chg_iqc_pkg::chg_iqc_cfg_t CFG = chg_iqc_pkg::CFG_SELECTED,
    parameter type ctrl_t = logic,
    parameter type beat_t = logic,
    parameter type out_t = logic,
    parameter type snap_t = logic,
    parameter type bank_t = logic,
    parameter type econst_t = logic,
    parameter type clamp_t = logic,
    parameter type field_wr_t = logic,
    parameter type figures_t = logic,
    parameter type decision_t = logic
) (
    input  logic                                clk,
    input  logic                                rst_n,
    // APB4 slave
    input  logic                                psel,
    input  logic                                penable,
    input  logic                                pwrite,
    input  logic [ chg_iqc_pkg::APB_ADDR_W-1:0] paddr,
    input  logic [                        31:0] pwdata,
    input  logic [                         3:0] pstrb,
    input  logic [                         2:0] pprot,
    output logic [                        31:0] prdata,
    output logic                                pready,
    output logic                                pslverr,
    output logic                                irq,
    // settings and requests
    output ctrl_t                               ctrl,
    output logic                                commit,          // accepted, this cycle
    output logic                                restart,         // accepted, this cycle
    output field_wr_t                           sw_wr,           // accepted shadow write, this cycle
    // block state
    input  chg_iqc_pkg::blk_cfg_t               blk_cfg,
    input  chg_iqc_pkg::blk_cfg_t               win_cfg,
    input  logic                                seq_busy,
    input  logic                                aborted,
    input  logic                                swap_load,
    input  logic                                swap_pending,
    input  logic                                commit_pending,
    input  logic                                gear,
    input  logic                                armed,
    input  logic [                         3:0] bad_run,
    // events and figures
    input  beat_t                               beat,            // R0, overrange
    input  out_t                                out,             // R6, saturation
    input  figures_t                            figures,
    input  decision_t                           decision,
    input  logic                                done,
    // readback
    input  snap_t                               snap,
    input  bank_t                               active,
    input  econst_t                             active_e,
    input  bank_t                               shadow,
    input  bank_t                               last_good,
    input  clamp_t                              clamp_force
);

endmodule
