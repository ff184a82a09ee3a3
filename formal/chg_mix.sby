# ============================================================================
# chg_mix.sby : one bank image per word across swaps, commits and reverts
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
cover: depth 10

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --top chg_mix_formal chg_pkg.sv chg_bank.sv chg_lane_fir.sv chg_correct.sv chg_mix_formal.sv
prep -top chg_mix_formal

[files]
rtl/chg_pkg.sv
rtl/chg_types.svh
rtl/chg_bank.sv
rtl/chg_lane_fir.sv
rtl/chg_correct.sv
formal/chg_bank_unit.svh
formal/chg_bank_env.svh
formal/chg_mix_formal.sv
