// ============================================================================
// waivers.vlt : Verilator lint waivers, each with its reason
// ============================================================================

`verilator_config

// The package serves every build, so each build leaves some of its constants
// and width functions unused.
lint_off -rule UNUSEDPARAM  -file "*/chg_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/chg_pkg.sv"
lint_off -rule UNUSEDPARAM  -file "*/chg_iqc_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/chg_iqc_pkg.sv"
lint_off -rule UNUSEDPARAM  -file "*/chg_iqc_regs_pkg.sv"

// The error former reads only the snapshot and qualifier fields of its own
// step, from the settings and from its copy of them; the sat count and the
// guard settings are read elsewhere.
lint_off -rule UNUSEDSIGNAL -file "*/chg_error.sv" -match "*'snap'*"
lint_off -rule UNUSEDSIGNAL -file "*/chg_error.sv" -match "*'qual'*"
lint_off -rule UNUSEDSIGNAL -file "*/chg_error.sv" -match "*'qual_q'*"

// The read data takes neither the writable flag of the decode nor the
// sequence flag of the status, which only the access logic of chg_regs reads.
lint_off -rule UNUSEDSIGNAL -file "*/chg_regs_read.sv" -match "*'decode_q'*"
lint_off -rule UNUSEDSIGNAL -file "*/chg_regs_read.sv" -match "*'status'*"

// The top's latency check takes the synchronized reset as sampled data, so a
// beat in the cycle that ends the reset is not expected on the output.
lint_off -rule SYNCASYNCNET -file "*/chg_iqc.sv" -match "*core_rst_n*"
