# ============================================================================
# chg_bank_carry.sby : hold carries kept and reverted with the banks
# ============================================================================

# Run from the repository root, because sby takes the paths under [files]
# relative to the working folder and not to this file.

[tasks]
prove
cover

[options]
# a proof still running after 15 minutes ends as TIMEOUT, which fails
timeout 900
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 14

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --top chg_bank_carry_formal chg_pkg.sv chg_bank.sv chg_adapt_hold.sv chg_bank_carry_formal.sv
prep -top chg_bank_carry_formal

[files]
rtl/chg_pkg.sv
rtl/chg_types.svh
rtl/chg_bank.sv
rtl/chg_adapt_hold.sv
formal/chg_bank_unit.svh
formal/chg_bank_env.svh
formal/chg_bank_carry_formal.sv
