# ============================================================================
# Makefile  Lint, elaboration check, tests, models and mutants
# ============================================================================

ROOT      := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
BUILD_DIR ?= $(ROOT)/build

SHELL       := bash
.SHELLFLAGS := -eu -o pipefail -c

# ----------------------------------------------------------------------------
# Design and builds
# ----------------------------------------------------------------------------

TOP    := mbp_top
BUILDS := default min

default_FILES  := rtl/mbp.f
default_PARAMS := HAS_DFE=1 HAS_CGEN=1 HAS_BUTTERFLY=1
min_FILES      := rtl/mbp_min.f
min_PARAMS     := HAS_DFE=0 HAS_CGEN=0 HAS_BUTTERFLY=0

MACRO_CELLS  := fakeram7_256x32 fakeram7_2048x39 fakeram_512x8
MACRO_MODELS := $(addprefix dv/macro/,$(addsuffix .sv,$(MACRO_CELLS)))
LINT_WAIVERS := rtl/lint_waivers.vlt

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------

TEST_LIST  := dv/tests/list.txt
TEST_KNOWN := dv/tests/known_fail.txt
TEST_SEEDS ?= 1
TEST_JOBS  ?= $(shell nproc 2>/dev/null || echo 2)
TESTS      ?=
PRUNE      ?= 0

MUTANT_TABLE  := dv/mutants/mutants.tsv
MUTANT_JOINED := dv/mutants/joined.txt
MUTANTS       ?=

COVERAGE_DIR         = $(BUILD_DIR)/coverage
COVERAGE_EXCLUSIONS := dv/coverage/exclusions
COVERAGE_POINTS     := dv/tb/mbp_top_tb.f
COVERAGE_TARGET     := 90
COVERAGE_GATE       ?= 0

# ----------------------------------------------------------------------------
# Synthesis and layout
# ----------------------------------------------------------------------------

ASAP7_DIR = $(FLOW_HOME)/platforms/asap7

SYNTH_BUILD    ?= default
SYNTH_SDC      := syn/mbp_top.sdc
SYNTH_DIR       = $(BUILD_DIR)/synth
SYNTH_PATHS    := 10
SYNTH_UNITS    := mbp_ctl=u_ctl mbp_vseq=u_alu.u_vseq mbp_vlsu=u_alu.u_vlsu mbp_calu=u_alu.u_calu \
                  mbp_mac_cluster=u_mac mbp_vseq=u_mac/u_vseq mbp_vlsu=u_mac/u_vlsu mbp_cmac=u_mac/u_cmac \
                  mbp_mem=u_mem mbp_xbar=u_xbar mbp_dma=u_dma mbp_dma_host=u_host mbp_dma_mbx=u_mbx \
                  mbp_dfe=g_dfe.u_dfe mbp_evt=u_evt mbp_regdec=u_regdec mbp_glb=u_glb mbp_cgen=g_cgen.u_cgen
# The build without the optional units keeps the units it has
ifeq ($(SYNTH_BUILD),min)
SYNTH_UNITS    := $(filter-out mbp_dfe=% mbp_cgen=%,$(SYNTH_UNITS))
endif
SYNTH_KEEP     := $(sort $(foreach unit,$(SYNTH_UNITS),$(firstword $(subst =, ,$(unit)))))
SYNTH_LIBS      = $(addprefix $(ASAP7_DIR)/lib/NLDM/asap7sc7p5t_, \
                      AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
                      OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
                      SIMPLE_RVT_SS_nldm_211120.lib.gz) \
                  $(MACRO_CELLS:%=$(ASAP7_DIR)/lib/NLDM/%.lib)
SYNTH_LEFS      = $(ASAP7_DIR)/lef/asap7_tech_1x_201209.lef $(ASAP7_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
                  $(MACRO_CELLS:%=$(ASAP7_DIR)/lef/%.lef)
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_TIE_CELLS := TIEHIx1_ASAP7_75t_R H TIELOx1_ASAP7_75t_R L

# The gate-level run takes the netlist of the default build
GLS_LIST     := dv/tests/gls_list.txt
GLS_DIR       = $(BUILD_DIR)/gls
GLS_NETLIST  ?= $(SYNTH_DIR)/$(TOP).v
GLS_TESTS    ?= top_alu_stride
GLS_SOURCES  := $(addprefix $(ROOT)/,$(shell sed -n '/^rtl\//p' $(ROOT)/$(default_FILES)))

PNR_CONFIG := syn/config.mk
PNR_UNIT   ?= mbp_ctl
PNR_DIR     = $(BUILD_DIR)/pnr/$(PNR_UNIT)
PNR_NETLIST = $(PNR_DIR)/results/asap7/$(PNR_UNIT)/base/6_final.v
LEC_DIR     = $(PNR_DIR)/lec

include $(ROOT)/tools/tools.mk

.PHONY: all lint elab test test-sim test-verilator model-test coverage model equiv-base mutants mutants-draw synth gls pnr lec versions clean \
        $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))

all: lint elab test

# ----------------------------------------------------------------------------
# Lint and elaboration check
# ----------------------------------------------------------------------------

lint: $(addprefix lint-,$(BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%:
	@mkdir -p $(BUILD_DIR)/lint
	@cd $(ROOT) && for file in $($*_FILES) $(MACRO_MODELS) $(LINT_WAIVERS); do \
	    test -f $$file || { echo "lint-$*: missing $$file"; exit 1; }; \
	done
	cd $(ROOT) && { $(call LINT,$($*_FILES),$(TOP),$($*_PARAMS)); } 2>&1 | tee $(BUILD_DIR)/lint/$*.log
	@echo "lint-$*: clean"

elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	@mkdir -p $(BUILD_DIR)/elab
	@cd $(ROOT) && for file in $($*_FILES) $(MACRO_MODELS); do \
	    test -f $$file || { echo "elab-$*: missing $$file"; exit 1; }; \
	done
	cd $(ROOT) && { $(call ELAB,$($*_FILES),$(TOP),$($*_PARAMS)); } 2>&1 | tee $(BUILD_DIR)/elab/$*.log
	@echo "elab-$*: no latch, loop, undriven or multiply driven net"

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------

ifeq ($(VERILATOR),1)
test: test-verilator model-test
else
test: test-sim model-test
endif

# Self-tests of the reference model and the comparison scripts
model-test:
	cd $(ROOT)/dv/model && $(PYTHON) -m unittest discover --start-directory tests

RUN_TESTS = cd $(ROOT) && $(PYTHON) scripts/run_tests.py --list $(TEST_LIST) --known $(TEST_KNOWN) \
                --build-dir $(BUILD_DIR)/$@ --seeds "$(TEST_SEEDS)" --jobs $(TEST_JOBS) --only "$(TESTS)" \
                --results $(BUILD_DIR)/$@/results.json $(if $(filter 1,$(PRUNE)),--prune-builds)

export RISCV_PREFIX PROGRAM_FLAGS

test-sim mutants: export TEST_SIM_BUILD       = $(SIM_BUILD)
test-sim mutants: export TEST_SIM_RUN         = $(SIM_RUN)
test-sim mutants: export TEST_SIM_PARAM       = $(SIM_PARAM)
test-sim mutants: export TEST_SIM_DEFINE      = $(SIM_DEFINE)
test-sim mutants: export TEST_SIM_RANDOM_INIT = $(SIM_RANDOM_INIT)

test-verilator: export TEST_SIM_BUILD       = $(COVSIM_BUILD)
test-verilator: export TEST_SIM_RUN         = $(COVSIM_RUN)
test-verilator: export TEST_SIM_PARAM       = $(COVSIM_PARAM)
test-verilator: export TEST_SIM_DEFINE      = $(COVSIM_DEFINE)
test-verilator: export TEST_SIM_RANDOM_INIT = $(COVSIM_RANDOM_INIT)
test-verilator: export TEST_SIM_TIDY        = $(COVSIM_TIDY)

test-sim test-verilator:
	@mkdir -p $(BUILD_DIR)/$@
	$(RUN_TESTS)

# ----------------------------------------------------------------------------
# Coverage
# ----------------------------------------------------------------------------

coverage: export TEST_SIM_BUILD       = $(COVERAGE_BUILD)
coverage: export TEST_SIM_RUN         = $(COVERAGE_RUN)
coverage: export TEST_SIM_PARAM       = $(COVSIM_PARAM)
coverage: export TEST_SIM_DEFINE      = $(COVSIM_DEFINE)
coverage: export TEST_SIM_RANDOM_INIT = $(COVSIM_RANDOM_INIT)
coverage: export TEST_SIM_TIDY        = $(COVSIM_TIDY)

# Data files of an earlier run are removed so that a seed which stops writing
# one is caught. The summary runs even after a failed test and the target then
# fails with the tests' own status. A source edited during the run fails the
# summary, because the testbenches would then count different versions of it.
coverage:
	@mkdir -p $(COVERAGE_DIR)
	@find $(COVERAGE_DIR) -name coverage.dat -delete
	@rm -f $(COVERAGE_DIR)/results.json $(COVERAGE_DIR)/merged.* $(COVERAGE_DIR)/summary.txt $(COVERAGE_DIR)/holes.txt
	@touch $(COVERAGE_DIR)/started
	status=0; { $(RUN_TESTS); } || status=$$?; \
	cd $(ROOT) && $(PYTHON) scripts/coverage_summary.py --results $(COVERAGE_DIR)/results.json \
	    --started $(COVERAGE_DIR)/started \
	    --out $(COVERAGE_DIR) --merge '$(COVERAGE_MERGE)' --files $(default_FILES) \
	    --exclusions $(COVERAGE_EXCLUSIONS) --points $(COVERAGE_POINTS) \
	    --target $(COVERAGE_TARGET) --gate $(COVERAGE_GATE); \
	exit $$status

# ----------------------------------------------------------------------------
# Protocol models, outside CI
# ----------------------------------------------------------------------------

model:
	cd $(ROOT) && bash dv/murphi/run.sh $(BUILD_DIR)/murphi

# ----------------------------------------------------------------------------
# Formal proofs
# ----------------------------------------------------------------------------

FORMAL_DIR      = $(BUILD_DIR)/formal
FORMAL_TARGETS := xbar vseq evt dfe
FORMAL_TASKS   := prove cover
FORMAL_RUNS    := $(foreach target,$(FORMAL_TARGETS),$(addprefix $(target)_,$(FORMAL_TASKS)))

.PHONY: formal $(addprefix formal-,$(FORMAL_RUNS))

# Every target runs every task, TEST_JOBS of them at a time, and the summary
# lists each result. A task that left no result counts as failed.
formal:
	@rm -rf $(FORMAL_DIR) && mkdir -p $(FORMAL_DIR)
	@$(MAKE) --no-print-directory -k -j $(TEST_JOBS) $(addprefix formal-,$(FORMAL_RUNS)) || true
	@failed=""; \
	for run in $(FORMAL_RUNS); do \
	    result=$$(cat $(FORMAL_DIR)/$$run.result 2> /dev/null || echo fail); \
	    test "$$result" = pass || failed="$$failed $$run"; \
	    printf '%-14s %-6s %s\n' "$${run%_*}" "$${run##*_}" "$$result" | tee -a $(FORMAL_DIR)/summary.txt; \
	done; \
	test -z "$$failed" || { echo "formal: failed:$$failed"; exit 1; }

$(addprefix formal-,$(FORMAL_RUNS)): formal-%:
	@cd $(ROOT)/dv/formal && \
	if $(call FORMAL,mbp_$(firstword $(subst _, ,$*)).sby,$(FORMAL_DIR)/$(firstword $(subst _, ,$*)),$(lastword $(subst _, ,$*))) \
	        > $(FORMAL_DIR)/$*.log 2>&1; then \
	    echo pass > $(FORMAL_DIR)/$*.result; \
	else \
	    echo fail > $(FORMAL_DIR)/$*.result; \
	fi

# ----------------------------------------------------------------------------
# Equivalence of the ALU cluster with a release, outside CI
# ----------------------------------------------------------------------------

BASE ?= v1.0

equiv-base:
	cd $(ROOT) && bash dv/formal/equiv_base.sh $(BASE) $(BUILD_DIR)/equiv

# ----------------------------------------------------------------------------
# Mutants
# ----------------------------------------------------------------------------

mutants:
	@mkdir -p $(BUILD_DIR)/mutants
	cd $(ROOT) && $(PYTHON) scripts/mutant_run.py --table $(MUTANT_TABLE) --joined $(MUTANT_JOINED) \
	    --list $(TEST_LIST) --build-dir $(BUILD_DIR)/mutants --ids "$(MUTANTS)" --jobs $(TEST_JOBS)

mutants-draw:
	@test -n "$(UNIT)" -a -n "$(N)" || { echo "usage: make mutants-draw UNIT=name N=count [KIND=control|datapath] [SINCE=rev]"; exit 1; }
	cd $(ROOT) && SINCE=$(SINCE) bash dv/mutants/draw.sh $(UNIT) $(N) $(KIND)

# ----------------------------------------------------------------------------
# Synthesis and layout, outside CI
# ----------------------------------------------------------------------------

synth:
	@test -d "$(ASAP7_DIR)" || { echo "synth: FLOW_HOME does not hold the asap7 platform"; exit 1; }
	@rm -rf $(SYNTH_DIR) && mkdir -p $(SYNTH_DIR)
	cd $(ROOT) && { $(call SYNTH,$($(SYNTH_BUILD)_FILES),$(TOP),$($(SYNTH_BUILD)_PARAMS),$(SYNTH_DIR),$(SYNTH_KEEP)); } \
	    2>&1 | tee $(SYNTH_DIR)/synth.log
	cd $(ROOT) && $(call SYNTH_SUMMARY,$(SYNTH_DIR),$(SYNTH_UNITS)) | tee $(SYNTH_DIR)/summary.txt

# An existing netlist is reused unless a source of the default build or the
# synthesis setup is newer. A netlist of the minimal build fails the run at
# the identity check, which expects the default build.
$(SYNTH_DIR)/$(TOP).v: $(GLS_SOURCES) $(ROOT)/$(SYNTH_SDC) $(ROOT)/tools/synth.tcl
	$(MAKE) --no-print-directory -C $(ROOT) synth SYNTH_BUILD=default BUILD_DIR=$(BUILD_DIR)

gls: export TEST_SIM_BUILD       = $(GLS_BUILD)
gls: export TEST_SIM_RUN         = $(GLS_RUN)
gls: export TEST_SIM_PARAM       = $(SIM_PARAM)
gls: export TEST_SIM_DEFINE      = $(SIM_DEFINE)
gls: export TEST_SIM_RANDOM_INIT =

gls: $(GLS_NETLIST)
	@test -d "$(ASAP7_DIR)" || { echo "gls: FLOW_HOME does not hold the asap7 platform"; exit 1; }
	@mkdir -p $(GLS_DIR)
	cd $(ROOT) && $(PYTHON) scripts/run_tests.py --list $(GLS_LIST) --build-dir $(GLS_DIR) --jobs 1 \
	    --only "$(GLS_TESTS)" --results $(GLS_DIR)/results.json

pnr:
	@test -d "$(ASAP7_DIR)" || { echo "pnr: FLOW_HOME does not hold the asap7 platform"; exit 1; }
	@rm -rf $(PNR_DIR) && mkdir -p $(PNR_DIR)/synth
	cd $(ROOT) && { $(call SYNTH,$(default_FILES),$(PNR_UNIT),,$(PNR_DIR)/synth,,$(PNR_DIR)/synth/stages); } \
	    2>&1 | tee $(PNR_DIR)/synth/synth.log
	cd $(ROOT) && { $(call PNR,$(ROOT)/$(PNR_CONFIG),$(PNR_UNIT),$(PNR_DIR)/synth/$(PNR_UNIT).v,$(PNR_DIR)); } \
	    2>&1 | tee $(PNR_DIR)/pnr.log
	cd $(ROOT) && $(call PNR_CHECK,$(PNR_DIR)) | tee $(PNR_DIR)/summary.txt

# The routed netlist of the last make pnr against the RTL of the unit
lec:
	@test -f $(PNR_NETLIST) || { echo "lec: no routed netlist of $(PNR_UNIT), run make pnr first"; exit 1; }
	cd $(ROOT) && { $(call LEC,$(default_FILES),$(PNR_UNIT),$(PNR_NETLIST),$(PNR_DIR)/synth/stages,$(LEC_DIR)); } \
	    2>&1 | tee $(PNR_DIR)/lec.log

# ----------------------------------------------------------------------------
# Housekeeping
# ----------------------------------------------------------------------------

versions:
	@for command in $(TOOL_VERSIONS); do \
	    printf '%-34s ' "$$command"; { $$command 2>&1 || echo "not found"; } | awk 'NF && !seen { print; seen = 1 }'; \
	done

clean:
	rm -rf $(ROOT)/build
