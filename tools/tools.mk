# ============================================================================
# tools.mk : commands of the team's simulator and synthesis tools
# ============================================================================

# ----------------------------------------------------------------------------
# Simulator (Poppy)
# ----------------------------------------------------------------------------

SIM_BIN      ?= poppy
# $(call sim_run,FILELIST,C_SOURCES,TOP,SEED,DEFINES_AND_PLUSARGS)
sim_run       = $(SIM_BIN) sim -f $(1) $(2) --c-include include --top $(3) --seed $(4) --build-threads 2 $(5)
# random start state of the design under test: $(call sim_random,SEED) for the
# calibration engine, $(call sim_random_of,SEED,MODULE) for another top
sim_random    = $(call sim_random_of,$(1),chg_tiadc)
sim_random_of = --two-state=random:$(1) --two-state-module $(2)
sim_define    = +define+$(1)

# ----------------------------------------------------------------------------
# Synthesis (gatesyn)
# ----------------------------------------------------------------------------

SYN_BIN      ?= gatesyn
# $(call elab_run,FILELIST,TOP,DEFINES)
elab_run      = $(SYN_BIN) lint --top $(2) --rules chip --no-latches -f $(1) $(3)
elab_define   = -D $(1)

# $(call synth_run,FILELIST,TOP,SDC,OUT_DIR,DEFINES)
synth_run     = $(SYN_BIN) tools/synth.tcl $(1) $(2) $(3) $(4) $(5)

# ----------------------------------------------------------------------------
# Layout, equivalence and gate level
# ----------------------------------------------------------------------------

include tools/pnr.mk
