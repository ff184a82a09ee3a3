// ============================================================================
// chg_iqc_tb.f : source files of the I/Q corrector testbench
// ============================================================================

-f rtl/chg_iqc.f
+incdir+rtl
+incdir+dv/iqc/tb
dv/iqc/tb/chg_iqc_tb_pkg.sv
dv/iqc/tb/chg_iqc_tb.sv
dv/iqc/tb/chg_iqc_model_dpi.c
