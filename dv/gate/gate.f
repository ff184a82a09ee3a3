// ============================================================================
// gate.f : testbench sources around a synthesized netlist
// ============================================================================

rtl/chg_pkg.sv
+incdir+rtl
+incdir+dv/tb
dv/tb/chg_tb_pkg.sv
dv/tb/tb.sv
dv/gate/chg_tiadc_gate.sv
