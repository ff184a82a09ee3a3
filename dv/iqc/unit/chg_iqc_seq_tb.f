// ============================================================================
// chg_iqc_seq_tb.f : error former, guard, adaptation and bank unit testbench
// ============================================================================

rtl/chg_iqc_pkg.sv
+incdir+rtl
rtl/chg_lead_one.sv
rtl/chg_iqc_error_lags.sv
rtl/chg_iqc_error.sv
rtl/chg_iqc_guard.sv
rtl/chg_iqc_adapt.sv
rtl/chg_iqc_bank.sv
dv/iqc/unit/chg_iqc_seq_tb.sv
