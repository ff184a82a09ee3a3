# ============================================================================
# pnr.mk : layout, equivalence and gate-level commands
# ============================================================================

PNR_BIN      ?= $(shell command -v laypnr)
EQ_BIN       ?= eqcheck

ASAP7_DIR       = $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR   = $(ASAP7_DIR)/lib/NLDM
ASAP7_SLOW_LIBS = $(addprefix $(ASAP7_LIB_DIR)/,   \
                    asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib      \
                    asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz    \
                    asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                    asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz    \
                    asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
ASAP7_DONT_USE  = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
ASAP7_MODELS    = $(addprefix $(ASAP7_DIR)/verilog/stdcell/,    \
                    asap7sc7p5t_AO_RVT_TT_201020.v              \
                    asap7sc7p5t_INVBUF_RVT_TT_201020.v          \
                    asap7sc7p5t_OA_RVT_TT_201020.v              \
                    asap7sc7p5t_SEQ_RVT_TT_220101.v             \
                    asap7sc7p5t_SIMPLE_RVT_TT_201020.v          \
                    empty.v)

# ----------------------------------------------------------------------------
# Synthesis for layout (gatesyn)
# ----------------------------------------------------------------------------

# $(call pnr_synth,FILELIST,TOP,SDC,OUT_DIR,DEFINE)
# The stages folder guides the equivalence check of the routed netlist.
pnr_synth     = $(SYN_BIN) --top $(2) $(addprefix --lib ,$(ASAP7_SLOW_LIBS)) \
                $(foreach cell,$(ASAP7_DONT_USE),--dont-use '$(cell)') --sdc $(3) --same-polarity \
                --threads 2 --stages $(4)/stages -o $(4)/$(2).v -D $(5) -f $(1) > $(4)/synth.log 2>&1

# ----------------------------------------------------------------------------
# Placement and routing (laypnr running the OpenROAD flow scripts)
# ----------------------------------------------------------------------------

# $(call pnr_flow,CONFIG,NETLIST,WORK_DIR)
pnr_flow      = cd $(3) && $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
                DESIGN_CONFIG=$(abspath $(1)) WORK_HOME=$(abspath $(3)) OPENROAD_EXE=$(PNR_BIN) \
                SYNTH_NETLIST_FILES=$(abspath $(2)) > $(abspath $(3))/flow.log 2>&1

# ----------------------------------------------------------------------------
# Equivalence (eqcheck)
# ----------------------------------------------------------------------------

# $(call equiv_ref,FILELIST,TOP,OUT_FILE,DEFINE)
equiv_ref     = $(SYN_BIN) ref --top $(2) $(addprefix --lib ,$(ASAP7_SLOW_LIBS)) -o $(3) \
                --findings $(3).found -D $(4) -f $(1) > $(3).log 2>&1

# $(call equiv_run,DIR,TOP)
# DIR/in holds ref.v, routed.v and stages. eqcheck refuses inputs in its own
# working folder, so they stay one folder below it. Only exit 0 is a proof.
equiv_run     = sed -e '/^\#/d' -e 's|@LIB_DIR@|$(ASAP7_LIB_DIR)|g' -e 's|@TOP@|$(2)|g' tools/equiv_job.yaml \
                > $(1)/job.yaml && (cd $(1) && $(EQ_BIN) --config job.yaml) > $(1)/equiv.log 2>&1; \
                echo $$? > $(1)/exit_code

# ----------------------------------------------------------------------------
# Gate-level simulation (Poppy)
# ----------------------------------------------------------------------------

# $(call gate_sim,FILELIST,NETLIST,C_SOURCES,SEED,DEFINES_AND_PLUSARGS)
# The kit's cell models run without their specify blocks, from X.
gate_sim      = $(SIM_BIN) sim -f $(1) $(2) $(ASAP7_MODELS) $(3) --c-include include --top tb \
                --seed $(4) --build-threads 2 -nospecify $(5)
