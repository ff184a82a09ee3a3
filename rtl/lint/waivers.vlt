// ============================================================================
// waivers.vlt : Verilator lint waivers, each with its reason
// ============================================================================

`verilator_config

// The package serves every build, so each build leaves some of its constants
// and width functions unused.
lint_off -rule UNUSEDPARAM  -file "*/chg_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/chg_pkg.sv"
