// ============================================================================
// chg_iqc.f : source files of the I/Q corrector
// ============================================================================

rtl/chg_iqc_pkg.sv
rtl/chg_iqc_regs_pkg.sv
+incdir+rtl
rtl/chg_lead_one.sv
rtl/chg_reset_sync.sv
rtl/chg_iqc_input.sv
rtl/chg_iqc_correct.sv
rtl/chg_iqc_bank.sv
rtl/chg_iqc_stats.sv
rtl/chg_iqc_error_lags.sv
rtl/chg_iqc_error.sv
rtl/chg_iqc_guard.sv
rtl/chg_iqc_adapt.sv
rtl/chg_iqc_regs_decode.sv
rtl/chg_iqc_regs_events.sv
rtl/chg_iqc_regs_read.sv
rtl/chg_iqc_regs.sv
rtl/chg_iqc.sv
