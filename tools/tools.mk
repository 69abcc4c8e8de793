# ============================================================================
# tools.mk  Tool names and options of the flow
# ============================================================================

PYTHON ?= python3

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
# $(1) file list, $(2) top, $(3) parameters as NAME=VALUE

# A slang waiver is a line "// slang: -Wno-NAME  reason" in the waiver file
SLANG_WAIVERS = $(shell sed -n 's|^// *slang: *\(-W[A-Za-z0-9-]*\).*|\1|p' $(LINT_WAIVERS))

LINT = verilator --lint-only -Wall --top-module $(2) $(addprefix -G,$(3)) \
           $(LINT_WAIVERS) -f $(1) $(MACRO_MODELS) && \
       slang --quiet -Werror $(SLANG_WAIVERS) --top $(2) $(addprefix -G,$(3)) \
           -f $(1) $(MACRO_MODELS)

# ----------------------------------------------------------------------------
# Elaboration check
# ----------------------------------------------------------------------------
# Macros stay black boxes. Their models only declare the ports and are not judged.

ELAB = gatesyn lint --top $(2) --rules chip --no-latches $(addprefix -G,$(3)) \
           $(addprefix --blackbox ,$(MACRO_CELLS)) $(addprefix --ours ,$(MACRO_MODELS)) \
           -f $(1)

# ----------------------------------------------------------------------------
# Simulators
# ----------------------------------------------------------------------------
# Templates for the test runner. {name} fields are filled in per test, and a
# word {params}, {defines}, {plusargs} or {random_init} becomes a list.

# Main simulator, assertions on; the build step only parses, to tell build errors from failures
SIM_BUILD       := poppy sim --lint-only -f {files} --top {top} {params} {defines}
SIM_RUN         := poppy sim --cache {build}/cache --stop-after-errors 20 -f {files} --top {top} --seed {seed} \
                       {params} {defines} {random_init} {plusargs}
SIM_PARAM       := -G{name}={value}
SIM_DEFINE      := +define+{define}
SIM_RANDOM_INIT := --two-state=random:{seed} --two-state-module {module}

# Coverage simulator. The model's code is compiled without optimization,
# for the reason given in README.rst.
COVSIM_BUILD       := verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                          --x-assign unique --x-initial unique -j 4 -MAKEFLAGS OPT_FAST=-O0 \
                          -f {files} --top-module {top} {params} {defines} -Mdir {build}/obj -o sim
COVSIM_RUN         := {build}/obj/sim +verilator+seed+{seed} {random_init} {plusargs}
COVSIM_PARAM       := -G{name}={value}
COVSIM_DEFINE      := +define+{define}
COVSIM_RANDOM_INIT := +verilator+rand+reset+2
COVSIM_TIDY        := find {build}/obj -type f ! -name sim -delete

# Coverage build and run of the coverage simulator. Each seed writes its own
# data file, because the default name would be shared by parallel runs.
COVERAGE_BUILD := $(COVSIM_BUILD) --coverage-line --coverage-user
COVERAGE_RUN   := {build}/obj/sim +verilator+seed+{seed} +verilator+coverage+file+{run}/coverage.dat \
                      {random_init} {plusargs}

# Merge of the data files into one data file and one lcov file
COVERAGE_MERGE := verilator_coverage --write {merged} --write-info {info} {inputs}

# ----------------------------------------------------------------------------
# Gate-level simulation
# ----------------------------------------------------------------------------
# Templates as for the tests. The netlist GLS_NETLIST runs in four states from
# unknown values with the kit's cell models. Their specify blocks are left
# out, so the run has no delays and no timing checks.

GLS_CELL_MODELS = $(addprefix $(FLOW_HOME)/platforms/asap7/verilog/stdcell/, \
                      asap7sc7p5t_AO_RVT_TT_201020.v asap7sc7p5t_INVBUF_RVT_TT_201020.v \
                      asap7sc7p5t_OA_RVT_TT_201020.v asap7sc7p5t_SEQ_RVT_TT_220101.v \
                      asap7sc7p5t_SIMPLE_RVT_TT_201020.v empty.v)

GLS_BUILD = poppy sim --lint-only -nospecify -f {files} $(GLS_NETLIST) $(GLS_CELL_MODELS) \
                --top {top} {params} {defines}
GLS_RUN   = poppy sim -nospecify --cache {build}/cache --stop-after-errors 20 -f {files} \
                $(GLS_NETLIST) $(GLS_CELL_MODELS) --top {top} --seed {seed} {params} {defines} {plusargs}

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
# $(1) file list, $(2) top, $(3) parameters as NAME=VALUE, $(4) output folder,
# $(5) modules kept apart, $(6) folder for the stage files of the equivalence
# check, or empty. Libraries, LEFs, constraints and cell lists come
# from the Makefile.

SYNTH_THREADS ?= 2

SYNTH = SYNTH_FILE_LIST='$(1)' SYNTH_TOP='$(2)' SYNTH_PARAMS='$(3)' SYNTH_OUT='$(4)' SYNTH_KEEP='$(5)' \
        SYNTH_STAGES='$(6)' \
        SYNTH_SDC='$(SYNTH_SDC)' SYNTH_LIBS='$(SYNTH_LIBS)' SYNTH_LEFS='$(SYNTH_LEFS)' \
        SYNTH_DONT_USE='$(SYNTH_DONT_USE)' SYNTH_TIE_CELLS='$(SYNTH_TIE_CELLS)' \
        SYNTH_THREADS='$(SYNTH_THREADS)' SYNTH_PATHS='$(SYNTH_PATHS)' \
        gatesyn $(ROOT)/tools/synth.tcl

# $(1) output folder, $(2) units as MODULE=INSTANCE
SYNTH_SUMMARY = $(PYTHON) $(ROOT)/tools/synth_summary.py --dir $(1) --units '$(2)' --paths $(SYNTH_PATHS)

# ----------------------------------------------------------------------------
# Layout
# ----------------------------------------------------------------------------
# The stock OpenROAD-flow-scripts run on laypnr and start from the synthesis
# netlist. $(1) config, $(2) design, $(3) netlist, $(4) work folder.

PNR_EXE   = $(shell command -v laypnr)
PNR_CORES ?= 2

# The hook before clock tree synthesis gives the port clock the latency of
# the built tree. The hook after detailed route repairs limits and setup on
# extracted parasitics.
PNR = test -n "$(PNR_EXE)" && \
      $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(1) DESIGN_NAME=$(2) \
          SYNTH_NETLIST_FILES=$(3) WORK_HOME=$(4) OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES) \
          PRE_CTS_TCL=$(ROOT)/tools/pnr_pre_cts.tcl \
          POST_DETAIL_ROUTE_TCL=$(ROOT)/tools/pnr_post_route.tcl \
          finish

# $(1) work folder
PNR_CHECK = $(PYTHON) $(ROOT)/tools/pnr_check.py --dir $(1)

# ----------------------------------------------------------------------------
# Equivalence check
# ----------------------------------------------------------------------------
# $(1) file list, $(2) top, $(3) routed netlist, $(4) stage files of its
# synthesis, $(5) work folder. The macros are read from their Liberty files,
# which give no function, so both designs keep them as boxes compared at
# their pins. The checker refuses inputs in its own folder and paths through
# links, so the inputs are copied into in/ below the real work folder.

LEC_THREADS ?= 2
LEC_WALL    ?= 3600
comma       := ,

LEC = rm -rf $(5) && mkdir -p $(5)/in $(5)/out && \
      gatesyn ref --top $(2) $(addprefix --lib ,$(MACRO_CELLS:%=$(ASAP7_DIR)/lib/NLDM/%.lib)) \
          -o $(5)/in/ref.v --findings $(5)/in/ref.findings -f $(1) && \
      cp $(3) $(5)/in/net.v && cp -r $(4) $(5)/in/stages && \
      sed -e 's|@TOP@|$(2)|' -e 's|@THREADS@|$(LEC_THREADS)|' -e 's|@WALL@|$(LEC_WALL)|' \
          -e "s|@LIBS@|$(subst ' ','$(comma) ',$(SYNTH_LIBS:%='%'))|" \
          $(ROOT)/tools/lec_job.yaml > $(5)/job.yaml && \
      cd "$$(realpath $(5))" && eqcheck --config job.yaml

# ----------------------------------------------------------------------------
# Formal proofs
# ----------------------------------------------------------------------------
# $(1) proof file, $(2) work folder prefix, $(3) task, run in a folder of its own

FORMAL = sby -f $(1) -d $(2)_$(3) $(3)

# ----------------------------------------------------------------------------
# Test programs
# ----------------------------------------------------------------------------

RISCV_PREFIX  := riscv64-unknown-elf-
PROGRAM_FLAGS := -march=rv32im_zicsr -mabi=ilp32 -O2 -nostdlib -nostartfiles -static

# ----------------------------------------------------------------------------
# Versions
# ----------------------------------------------------------------------------

TOOL_VERSIONS := \
    "gatesyn --version" \
    "laypnr -version" \
    "poppy --version" \
    "eqcheck --version" \
    "verilator --version" \
    "slang --version" \
    "yosys -V" \
    "sby --version" \
    "rumur --version" \
    "$(RISCV_PREFIX)gcc --version" \
    "spike --help"
