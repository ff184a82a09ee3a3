# ============================================================================
# Makefile : lint, tests, coverage, proofs and synthesis of Chegutu-TIADC
# ============================================================================

include tools/tools.mk

SHELL        := /bin/bash
BUILD_DIR    ?= build
RTL_LIST     := rtl/chg_tiadc.f
TB_LIST      := dv/tb/tb.f
MODEL_SRC    := dv/model/chg_model.c
TOP          := chg_tiadc
JOBS         ?= 4

# ----------------------------------------------------------------------------
# Builds
# ----------------------------------------------------------------------------

BUILDS       := default b2w8c14 b4w14c20 b16w14c20 b16w8c14 b2w14c20
cfg_of        = CFG_$(if $(filter default,$(1)),DEFAULT,$(shell echo $(1) | tr a-z A-Z))

# I/Q corrector
IQC_RTL_LIST  := rtl/chg_iqc.f
IQC_TB_LIST   := dv/iqc/tb/chg_iqc_tb.f
IQC_MODEL_SRC := dv/iqc/model/chg_iqc_model.c
IQC_TOP       := chg_iqc
IQC_BUILDS    := default s1w16t4c20 s2w14t12c20 s8w10t4c16 s1w8t2c12
IQC_KNOWN     := dv/tests/iqc_known_failures.list

.PHONY: all ci lint test elab synth pnr formal coverage gate targets misadjust mutants clean model-test unit-test top-test long-test verilator-test
.PHONY: iqc-lint iqc-test iqc-elab iqc-synth iqc-gate iqc-targets iqc-mutants iqc-model-test iqc-unit-test iqc-top-test

all: lint test elab

ci: lint test elab coverage formal mutants

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------

VERILATOR_LINT := verilator --lint-only -Wall -Irtl rtl/lint/waivers.vlt
SLANG_LINT     := slang --quiet --error-limit=50

lint: format-check $(addprefix lint-,$(BUILDS)) iqc-lint

lint-%:
	@echo "lint $*"
	$(VERILATOR_LINT) -f $(RTL_LIST) +define+CHG_BUILD=$(call cfg_of,$*) --top-module $(TOP)
	$(SLANG_LINT) -f $(RTL_LIST) -DCHG_BUILD=$(call cfg_of,$*) --top $(TOP)

iqc-lint: $(addprefix lint-iqc-,$(IQC_BUILDS))

lint-iqc-%:
	@echo "lint I/Q corrector $*"
	$(VERILATOR_LINT) -f $(IQC_RTL_LIST) +define+CHG_BUILD=$(call cfg_of,$*) --top-module $(IQC_TOP)
	$(SLANG_LINT) -f $(IQC_RTL_LIST) -DCHG_BUILD=$(call cfg_of,$*) --top $(IQC_TOP)

# Verible format of every file of both lists
.PHONY: format format-check

format-check:
	python3 scripts/format_check.py $(RTL_LIST) $(IQC_RTL_LIST)

format:
	python3 scripts/format_check.py --inplace $(RTL_LIST) $(IQC_RTL_LIST)

# ----------------------------------------------------------------------------
# Elaboration check
# ----------------------------------------------------------------------------

elab: $(addprefix elab-,$(BUILDS)) iqc-elab

elab-%:
	@echo "elab $*"
	$(call elab_run,$(RTL_LIST),$(TOP),$(call elab_define,CHG_BUILD=$(call cfg_of,$*)))

iqc-elab: $(addprefix elab-iqc-,$(IQC_BUILDS))

elab-iqc-%:
	@echo "elab I/Q corrector $*"
	$(call elab_run,$(IQC_RTL_LIST),$(IQC_TOP),$(call elab_define,CHG_BUILD=$(call cfg_of,$*)))

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------

test: model-test unit-test top-test verilator-test iqc-model-test iqc-unit-test iqc-top-test
	@python3 scripts/summarize_tests.py $(BUILD_DIR)/test

iqc-test: iqc-model-test iqc-unit-test iqc-top-test

model-test:
	@mkdir -p $(BUILD_DIR)/model
	gcc -std=c99 -O2 -Wall -Wextra -Werror -Iinclude -Idv/model \
	  -o $(BUILD_DIR)/model/test_model dv/model/test_model.c $(MODEL_SRC) -lm
	$(BUILD_DIR)/model/test_model

unit-test:
	@python3 scripts/run_tests.py --list dv/tests/cases/unit.list --out $(BUILD_DIR)/test --jobs $(JOBS) \
	  --command '$(call sim_run,{filelist},$(MODEL_SRC),{top},{seed},$(call sim_define,CHG_BUILD={cfg}) +seed_name={seed_name} {plusargs})'

top-test:
	@python3 scripts/run_tests.py --list dv/tests/cases/regress.list --out $(BUILD_DIR)/test --jobs $(JOBS) \
	  --command '$(call sim_run,$(TB_LIST),$(MODEL_SRC),tb,{seed},$(call sim_define,CHG_BUILD={cfg}) $(call sim_random,{seed}) +test={test} +seed_name={seed_name} {plusargs})'

iqc-model-test:
	@mkdir -p $(BUILD_DIR)/iqc_model
	gcc -std=c99 -O2 -Wall -Wextra -Werror -Iinclude -Idv/iqc/model \
	  -o $(BUILD_DIR)/iqc_model/test_model dv/iqc/model/test_model.c $(IQC_MODEL_SRC) -lm
	$(BUILD_DIR)/iqc_model/test_model

iqc-unit-test:
	@python3 scripts/run_tests.py --list dv/tests/cases/iqc_unit.list --out $(BUILD_DIR)/test --jobs $(JOBS) \
	  --known $(IQC_KNOWN) \
	  --command '$(call sim_run,{filelist},$(IQC_MODEL_SRC),{top},{seed},$(call sim_define,CHG_BUILD={cfg}) +seed_name={seed_name} {plusargs})'

iqc-top-test:
	@python3 scripts/run_tests.py --list dv/tests/cases/iqc_regress.list --out $(BUILD_DIR)/test --jobs $(JOBS) \
	  --known $(IQC_KNOWN) \
	  --command '$(call sim_run,$(IQC_TB_LIST),$(IQC_MODEL_SRC),chg_iqc_tb,{seed},$(call sim_define,CHG_BUILD={cfg}) $(call sim_random_of,{seed},$(IQC_TOP)) +test={test} +seed_name={seed_name} {plusargs})'

# long runs, outside continuous integration
long-test:
	@python3 scripts/run_tests.py --list dv/tests/cases/long.list --out $(BUILD_DIR)/long --jobs $(JOBS) \
	  --command '$(call sim_run,$(TB_LIST),$(MODEL_SRC),tb,{seed},$(call sim_define,CHG_BUILD={cfg}) $(call sim_random,{seed}) +test={test} +seed_name={seed_name} {plusargs})'

# The Verilator runs are built for coverage, which the coverage target reads.
verilator-test:
	@python3 scripts/run_tests.py --list dv/tests/cases/verilator.list --out $(BUILD_DIR)/test --jobs $(JOBS) \
	  --verilator --coverage

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------

# one build per call, e.g. make synth BUILD=b16w14c20
BUILD        ?= default
SYNTH_DIR     = $(BUILD_DIR)/synth/$(BUILD)

synth:
	$(if $(filter $(BUILD),$(BUILDS)),,$(error BUILD must be one of: $(BUILDS)))
	@rm -rf $(SYNTH_DIR) && mkdir -p $(SYNTH_DIR)
	$(call synth_run,$(RTL_LIST),$(TOP),syn/chg_tiadc.sdc,$(SYNTH_DIR),CHG_BUILD=$(call cfg_of,$(BUILD)))
	@python3 scripts/synth_summary.py $(SYNTH_DIR)

# I/Q corrector, one build per call, e.g. make iqc-synth IQC_BUILD=s2w14t12c20
IQC_BUILD    ?= default
IQC_SYNTH_DIR = $(BUILD_DIR)/iqc_synth/$(IQC_BUILD)

iqc-synth:
	$(if $(filter $(IQC_BUILD),$(IQC_BUILDS)),,$(error IQC_BUILD must be one of: $(IQC_BUILDS)))
	@rm -rf $(IQC_SYNTH_DIR) && mkdir -p $(IQC_SYNTH_DIR)
	$(call synth_run,$(IQC_RTL_LIST),$(IQC_TOP),syn/chg_iqc.sdc,$(IQC_SYNTH_DIR),CHG_BUILD=$(call cfg_of,$(IQC_BUILD)))
	@python3 scripts/synth_summary.py $(IQC_SYNTH_DIR)

# ----------------------------------------------------------------------------
# Layout of the default build, equivalence and gate-level test (outside ci)
# ----------------------------------------------------------------------------

PNR_BUILD    := default
PNR_DIR      := $(BUILD_DIR)/pnr
PNR_FLOW     := $(PNR_DIR)/flow
PNR_STAGE    := asap7/$(TOP)/base
PNR_NETLIST  := $(PNR_DIR)/synth/$(TOP).v
GATE_LIST    := dv/gate/gate.f
GATE_TEST    := random
GATE_SEED    := velvet
GATE_ARGS    := +cycles=250000

pnr:
	rm -rf $(PNR_DIR)
	mkdir -p $(PNR_DIR)/synth $(PNR_FLOW) $(PNR_DIR)/equiv/in $(PNR_DIR)/gate
	$(call pnr_synth,$(RTL_LIST),$(TOP),syn/chg_tiadc.sdc,$(PNR_DIR)/synth,CHG_BUILD=$(call cfg_of,$(PNR_BUILD)))
	$(call pnr_flow,pnr/config.mk,$(PNR_NETLIST),$(PNR_FLOW))

# routed netlist against the RTL
	$(call equiv_ref,$(RTL_LIST),$(TOP),$(PNR_DIR)/equiv/in/ref.v,CHG_BUILD=$(call cfg_of,$(PNR_BUILD)))
	cp $(PNR_FLOW)/results/$(PNR_STAGE)/6_final.v $(PNR_DIR)/equiv/in/routed.v
	cp -r $(PNR_DIR)/synth/stages $(PNR_DIR)/equiv/in/stages
	$(call equiv_run,$(PNR_DIR)/equiv,$(TOP))

# synthesized netlist in the top-level testbench
	sed 's/^module $(TOP)(/module $(TOP)_netlist(/' $(PNR_NETLIST) > $(PNR_DIR)/gate/netlist.v
	$(call gate_sim,$(GATE_LIST),$(PNR_DIR)/gate/netlist.v,$(MODEL_SRC),$(shell python3 -c \
	  'import zlib; print(zlib.crc32(b"$(GATE_SEED)") & 0x7FFFFFFF)'),$(call sim_define,CHG_GATE_LEVEL) \
	  +test=$(GATE_TEST) +seed_name=$(GATE_SEED) $(GATE_ARGS)) > $(PNR_DIR)/gate/gate.log 2>&1; \
	  echo $$? > $(PNR_DIR)/gate/exit_code

	python3 scripts/pnr_summary.py --reports $(PNR_FLOW)/reports/$(PNR_STAGE) \
	  --logs $(PNR_FLOW)/logs/$(PNR_STAGE) --equiv $(PNR_DIR)/equiv/exit_code --gate $(PNR_DIR)/gate

# ----------------------------------------------------------------------------
# Algorithm gate on the C model (converter model in NumPy and SciPy)
# ----------------------------------------------------------------------------

PYLIB        := $(BUILD_DIR)/pylib
PYTHON_ENV   := PYTHONPATH=$(abspath $(PYLIB))

$(PYLIB)/.installed: dv/convmodel/requirements.txt
	python3 -m pip install --quiet --target $(PYLIB) -r $<
	@touch $@

# GATE_OPTIONS=--magnitude runs the engine in magnitude mode, and
# GATE_OPTIONS=--near the tones near multiples of fs/LANES in place of the gate list
gate: $(PYLIB)/.installed
	@mkdir -p $(BUILD_DIR)/gate
	$(PYTHON_ENV) python3 dv/convmodel/gate.py --build-dir $(BUILD_DIR)/gate --gears reset \
	  --json $(BUILD_DIR)/gate/results.json $(GATE_OPTIONS)

# customer targets on the RTL
TARGETS_DIR  ?= $(BUILD_DIR)/targets

targets: $(PYLIB)/.installed
	@mkdir -p $(TARGETS_DIR)
	$(PYTHON_ENV) python3 dv/convmodel/rtl_targets.py --build-dir $(TARGETS_DIR) --jobs 2 \
	  --json $(TARGETS_DIR)/results.json \
	  --sim-command '$(call sim_run,$(TB_LIST),$(MODEL_SRC),tb,{seed},$(call sim_define,CHG_BUILD={cfg}) +test=measure +seed_name={seed_name} +stim_file={stim_file} +out_file={out_file} +words={words})'

misadjust: $(PYLIB)/.installed
	@mkdir -p $(BUILD_DIR)/misadjust
	$(PYTHON_ENV) python3 dv/convmodel/misadjust.py --build-dir $(BUILD_DIR)/misadjust

# I/Q corrector: the C model in closed loop on the front-end model, and the
# same cases on the RTL
iqc-gate: $(PYLIB)/.installed
	@mkdir -p $(BUILD_DIR)/iqc_gate
	$(PYTHON_ENV) python3 dv/iqc/frontend/gate.py --build-dir $(BUILD_DIR)/iqc_gate \
	  --json $(BUILD_DIR)/iqc_gate/results.json $(IQC_GATE_OPTIONS)

iqc-targets: $(PYLIB)/.installed
	@mkdir -p $(BUILD_DIR)/iqc_targets
	$(PYTHON_ENV) python3 dv/iqc/frontend/rtl_targets.py --build-dir $(BUILD_DIR)/iqc_targets --jobs 4 \
	  --json $(BUILD_DIR)/iqc_targets/results.json \
	  --sim-command '$(call sim_run,$(IQC_TB_LIST),$(IQC_MODEL_SRC),chg_iqc_tb,{seed},$(call sim_define,CHG_BUILD={cfg}) +test=measure +seed_name={seed_name} +stim_file={stim_file} +out_file={out_file} +regs_file={regs_file})'

# ----------------------------------------------------------------------------
# Formal proofs
# ----------------------------------------------------------------------------

# Each .sby file runs its tasks two at a time, and FORMAL_JOBS files run at
# once. Any task that does not end in PASS fails the target.
SBY_FILES    := $(sort $(wildcard formal/*.sby))
SBY_NAMES    := $(patsubst formal/%.sby,%,$(SBY_FILES))
FORMAL_JOBS  ?= 3

formal:
	@mkdir -p $(BUILD_DIR)/formal
	-@$(MAKE) --no-print-directory -j $(FORMAL_JOBS) $(addprefix formal-,$(SBY_NAMES))
	@python3 scripts/formal_summary.py --out $(BUILD_DIR)/formal $(SBY_FILES)

formal-%:
	@rm -rf $(BUILD_DIR)/formal/$*_*
	sby -f -j 2 --prefix $(BUILD_DIR)/formal/$* formal/$*.sby > $(BUILD_DIR)/formal/$*.log 2>&1 \
	  || { tail -n 20 $(BUILD_DIR)/formal/$*.log; exit 1; }

# ----------------------------------------------------------------------------
# Coverage
# ----------------------------------------------------------------------------

COVERAGE_DIR := $(BUILD_DIR)/coverage

coverage: verilator-test
	@rm -rf $(COVERAGE_DIR) && mkdir -p $(COVERAGE_DIR)
	verilator_coverage --write $(COVERAGE_DIR)/merged.dat $$(cat $(BUILD_DIR)/test/verilator_verilator_coverage.txt)
	verilator_coverage --annotate $(COVERAGE_DIR)/annotated $(COVERAGE_DIR)/merged.dat > /dev/null
	@python3 scripts/coverage_summary.py $(COVERAGE_DIR)/merged.dat --exclusions dv/tests/coverage_exclusions.list \
	  --plan doc/verification_plan.rst --json $(COVERAGE_DIR)/summary.json --missed $(COVERAGE_DIR)/missed.txt

# ----------------------------------------------------------------------------
# Mutants
# ----------------------------------------------------------------------------

mutants: iqc-mutants
	@python3 scripts/mutants.py run --table dv/mutants/table.csv --out $(BUILD_DIR)/mutants --jobs $(JOBS) \
	  --command '$(call sim_run,{filelist},$(MODEL_SRC),{top},{seed},$(call sim_define,CHG_BUILD={cfg}) +test={test} +seed_name={seed_name} {plusargs})'

iqc-mutants:
	@python3 scripts/mutants.py run --table dv/mutants/iqc_table.csv --out $(BUILD_DIR)/iqc_mutants --jobs $(JOBS) \
	  --filelist $(IQC_TB_LIST) --top chg_iqc_tb --lists dv/tests/cases/iqc_regress.list,dv/tests/cases/iqc_unit.list \
	  --rtl-list $(IQC_RTL_LIST) --rtl-top $(IQC_TOP) \
	  --command '$(call sim_run,{filelist},$(IQC_MODEL_SRC),{top},{seed},$(call sim_define,CHG_BUILD={cfg}) +test={test} +seed_name={seed_name} {plusargs})'

clean:
	rm -rf $(BUILD_DIR)
