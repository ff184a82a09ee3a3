// ============================================================================
// tb.f : testbench source files
// ============================================================================

-f rtl/chg_tiadc.f
+incdir+rtl
+incdir+dv/tb
dv/tb/chg_tb_pkg.sv
dv/tb/chg_carry_check.sv
dv/tb/tb.sv
