// ============================================================================
// chg_adapt_tb.f : adaptation engine and guard unit testbench
// ============================================================================

rtl/chg_pkg.sv
+incdir+rtl
rtl/chg_lead_one.sv
rtl/chg_adapt_hold.sv
rtl/chg_adapt_step.sv
rtl/chg_adapt.sv
rtl/chg_guard.sv
dv/unit/chg_adapt_tb.sv
