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
TEST_JOBS  ?= 2
TESTS      ?=

MUTANT_TABLE  := dv/mutants/mutants.tsv
MUTANT_JOINED := dv/mutants/joined.txt
MUTANTS       ?=

include $(ROOT)/tools/tools.mk

.PHONY: all lint elab test test-sim test-verilator model mutants mutants-draw versions clean \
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
test: test-verilator
else
test: test-sim
endif

RUN_TESTS = cd $(ROOT) && $(PYTHON) scripts/run_tests.py --list $(TEST_LIST) --known $(TEST_KNOWN) \
                --build-dir $(BUILD_DIR)/$@ --seeds "$(TEST_SEEDS)" --jobs $(TEST_JOBS) --only "$(TESTS)" \
                --results $(BUILD_DIR)/$@/results.json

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

test-sim test-verilator:
	@mkdir -p $(BUILD_DIR)/$@
	$(RUN_TESTS)

# ----------------------------------------------------------------------------
# Protocol models, outside CI
# ----------------------------------------------------------------------------

model:
	cd $(ROOT) && bash dv/murphi/run.sh $(BUILD_DIR)/murphi

# ----------------------------------------------------------------------------
# Mutants
# ----------------------------------------------------------------------------

mutants:
	@mkdir -p $(BUILD_DIR)/mutants
	cd $(ROOT) && $(PYTHON) scripts/mutant_run.py --table $(MUTANT_TABLE) --joined $(MUTANT_JOINED) \
	    --list $(TEST_LIST) --build-dir $(BUILD_DIR)/mutants --ids "$(MUTANTS)"

mutants-draw:
	@test -n "$(UNIT)" -a -n "$(N)" || { echo "usage: make mutants-draw UNIT=name N=count [KIND=control|datapath]"; exit 1; }
	cd $(ROOT) && bash dv/mutants/draw.sh $(UNIT) $(N) $(KIND)

# ----------------------------------------------------------------------------
# Housekeeping
# ----------------------------------------------------------------------------

versions:
	@for command in $(TOOL_VERSIONS); do \
	    printf '%-34s ' "$$command"; { $$command 2>&1 || echo "not found"; } | awk 'NF && !seen { print; seen = 1 }'; \
	done

clean:
	rm -rf $(ROOT)/build
