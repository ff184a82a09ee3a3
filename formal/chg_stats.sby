# ============================================================================
# chg_stats.sby : no statistics accumulator overflows at the longest block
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
prove: depth 4
cover: mode cover
cover: depth 14

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL --top chg_stats_formal chg_pkg.sv chg_stats_sums.sv chg_stats.sv chg_stats_formal.sv
prep -top chg_stats_formal

[files]
rtl/chg_pkg.sv
rtl/chg_types.svh
rtl/chg_stats_sums.sv
rtl/chg_stats.sv
formal/chg_stats_formal.sv
