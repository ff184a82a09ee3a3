// ============================================================================
// chg_tiadc.f : source files of the calibration engine
// ============================================================================

rtl/chg_pkg.sv
rtl/chg_regs_pkg.sv
+incdir+rtl
rtl/chg_lead_one.sv
rtl/chg_reset_sync.sv
rtl/chg_framer.sv
rtl/chg_lane_fir.sv
rtl/chg_correct.sv
rtl/chg_bank.sv
rtl/chg_stats_sums.sv
rtl/chg_stats.sv
rtl/chg_error_norm.sv
rtl/chg_error_mult.sv
rtl/chg_error_front.sv
rtl/chg_error_figures.sv
rtl/chg_error_pass2.sv
rtl/chg_error_qual.sv
rtl/chg_error_sequence.sv
rtl/chg_error_normalizers.sv
rtl/chg_error.sv
rtl/chg_adapt_hold.sv
rtl/chg_adapt_step.sv
rtl/chg_adapt.sv
rtl/chg_guard.sv
rtl/chg_regs_events.sv
rtl/chg_regs_decode.sv
rtl/chg_regs_read.sv
rtl/chg_regs.sv
rtl/chg_tiadc.sv
