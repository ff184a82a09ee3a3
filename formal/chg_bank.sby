# ============================================================================
# chg_bank.sby : swap and clamp proofs of the coefficient banks
# ============================================================================

# Run from the repository root, because sby takes the paths under [files]
# relative to the working folder and not to this file.

[tasks]
prove
bmc
cover

[options]
# a proof still running after 15 minutes ends as TIMEOUT, which fails
timeout 900
prove: mode prove
prove: depth 6
# the proof holds at every depth, and the bounded run is cut to 12 steps
# to keep make formal within its time
bmc:   mode bmc
bmc:   depth 12
cover: mode cover
cover: depth 8

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --top chg_bank_formal chg_pkg.sv chg_bank.sv chg_bank_formal.sv
prep -top chg_bank_formal

[files]
rtl/chg_pkg.sv
rtl/chg_types.svh
rtl/chg_bank.sv
formal/chg_bank_unit.svh
formal/chg_bank_env.svh
formal/chg_bank_formal.sv
