// ============================================================================
// chg_error_tb.f : error former unit testbench
// ============================================================================

rtl/chg_pkg.sv
+incdir+rtl
rtl/chg_lead_one.sv
rtl/chg_error_mult.sv
rtl/chg_error_norm.sv
rtl/chg_error_front.sv
rtl/chg_error_figures.sv
rtl/chg_error_pass2.sv
rtl/chg_error_qual.sv
rtl/chg_error_sequence.sv
rtl/chg_error_normalizers.sv
rtl/chg_error.sv
dv/unit/chg_error_tb.sv
