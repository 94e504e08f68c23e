# Chojnice-BPU build, lint and test targets

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
BUILD ?= $(ROOT)/build
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
export TMPDIR ?= /tmp

RTL_F := $(ROOT)/rtl/chj_bpu.f
TOP := chj_bpu_top
MACRO_STUBS := $(ROOT)/syn/asap7_macros_bb.sv
SYNTH_DEFINES := -DSYNTHESIS -DCHJ_ASAP7_MACROS

.PHONY: all lint lint-sim lint-synth elab test test-prims test-trace test-model test-ftq \
  test-hist test-ras test-corr test-top test-programs perf isolation isolation-model synth clean

all: lint test elab

# Lint the simulation build and the synthesis build with both tools
lint: lint-sim lint-synth

lint-sim:
	@echo "lint: verilator, simulation build"
	@cd $(ROOT) && $(VERILATOR) --lint-only -Wall --top-module $(TOP) \
	  rtl/lint_waivers.vlt -f $(RTL_F)
	@echo "lint: slang, simulation build"
	@cd $(ROOT) && $(SLANG) --quiet --top $(TOP) -f $(RTL_F)

lint-synth:
	@echo "lint: verilator, synthesis build"
	@cd $(ROOT) && $(VERILATOR) --lint-only -Wall $(SYNTH_DEFINES) --top-module $(TOP) \
	  rtl/lint_waivers.vlt -f $(RTL_F) $(MACRO_STUBS)
	@echo "lint: slang, synthesis build"
	@cd $(ROOT) && $(SLANG) --quiet $(SYNTH_DEFINES) --top $(TOP) -f $(RTL_F) $(MACRO_STUBS)

# Elaborate in Yosys and reject latches, loops, undriven and multiply driven nets
elab:
	@mkdir -p $(BUILD)/elab
	@echo "elab: yosys read_slang of $(TOP)"
	@cd $(ROOT) && $(YOSYS) -q -l $(BUILD)/elab/yosys.log -p "\
	  read_slang --ignore-assertions $(SYNTH_DEFINES) --top $(TOP) -f $(RTL_F) $(MACRO_STUBS); \
	  hierarchy -check -top $(TOP); \
	  proc; \
	  flatten; \
	  opt_clean; \
	  check -assert; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr" \
	  || { echo "elab: FAIL, see $(BUILD)/elab/yosys.log"; exit 1; }
	@echo "elab: PASS"

# Self-checking tests
test: test-prims test-trace test-model test-ftq test-hist test-ras test-corr test-top test-programs

test-prims:
	@$(MAKE) --no-print-directory -C $(ROOT)/dv/unit/prims BUILD_DIR=$(BUILD)/prims test

test-trace:
	@$(ROOT)/dv/unit/trace/run_tests.sh $(BUILD)/trace

include $(ROOT)/dv/model/model.mk
include $(ROOT)/dv/unit/ftq/ftq.mk
include $(ROOT)/dv/unit/hist/hist.mk
include $(ROOT)/dv/unit/ras/ras.mk
include $(ROOT)/dv/unit/corr/corr.mk
HARNESS_ROOT := $(ROOT)
HARNESS_BUILD := $(BUILD)/harness
include $(ROOT)/dv/harness/harness.mk

test-top: harness-test

test-programs: $(HARNESS_BIN)
	@$(ROOT)/dv/scripts/run_program_tests.sh $(BUILD)/programs $(HARNESS_BIN)

# Measured targets: blocks per cycle, prediction-slot share, the pre-computation cut and the
# partitioned isolation of thread 0
perf: $(HARNESS_BIN)
	@status=0; PROGRAM_TESTS=$(ROOT)/dv/tests/perf_tests.txt \
	  $(ROOT)/dv/scripts/run_program_tests.sh $(BUILD)/perf $(HARNESS_BIN) || status=1; \
	  $(ROOT)/dv/scripts/run_pce_perf.sh $(BUILD)/perf $(HARNESS_BIN) || status=1; \
	  $(ROOT)/dv/scripts/run_isolation.sh $(BUILD) $(HARNESS_BIN) || status=1; exit $$status

# Partitioned-mode isolation: thread 0's stream with thread 1 idle against runs with thread 1 active
isolation: $(HARNESS_BIN)
	@$(ROOT)/dv/scripts/run_isolation.sh $(BUILD) $(HARNESS_BIN)

isolation-model: $(HARNESS_MODEL_BIN)
	@HARNESS_ARGS=--model-only $(ROOT)/dv/scripts/run_isolation.sh $(BUILD)/model-only $(HARNESS_MODEL_BIN)

# Synthesis and setup timing of the whole design in the OpenROAD flow (outside CI)
ORFS_MAKE = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(ROOT)/syn/config.mk WORK_HOME=$(BUILD)/orfs

synth:
	@test -d "$(FLOW_HOME)" || { echo "synth: FAIL, set FLOW_HOME to the OpenROAD flow directory"; exit 1; }
	@echo "synth: OpenROAD flow, asap7"
	@$(ORFS_MAKE) synth
	@echo "synth: setup timing of the netlist"
	@$(ORFS_MAKE) run RUN_SCRIPT=$(ROOT)/syn/timing.tcl RUN_LOG_NAME_STEM=synth_timing

clean:
	rm -rf $(BUILD)

# Mutant rows (deliberate test bugs, dv/mutants/mutants.tsv), each applied to a copy. CI runs the
# rows of every unit whose own tests pass. A row caught at the top level builds its own harness,
# reusing the harness objects of $(BUILD)/harness where make test-top has left them.
MUTANT_UNITS ?= chj_fifo chj_rr_arb chj_prio_enc chj_popcount chj_ram_1p chj_ram_1r1w chj_ftq \
  chj_iso_ctrl chj_btb chj_l0_btb chj_train chj_pred_pipe chj_smt_arb chj_tage chj_hist chj_ras \
  chj_ittage chj_dep_pred chj_pce chj_corr
MUTANT_FLAGS ?=

# Build a mutant harness on a share of the cores and without C++ optimization, because its one
# short test runs in a fraction of a second and the compile is nearly all of its time
ifdef HARNESS_JOBS
HARNESS_VFLAGS := $(subst -j 0,-j $(HARNESS_JOBS),$(HARNESS_VFLAGS))
HARNESS_VCFLAGS := $(subst -O2,-O0,$(HARNESS_VCFLAGS))
endif

.PHONY: mutants mutants-all

mutants:
	@$(ROOT)/dv/mutants/run_mutants.sh -o $(BUILD)/mutants -s $(BUILD)/harness $(MUTANT_FLAGS) \
	  $(MUTANT_UNITS)

mutants-all:
	@$(ROOT)/dv/mutants/run_mutants.sh -o $(BUILD)/mutants-all -s $(BUILD)/harness $(MUTANT_FLAGS)

# Line, branch and toggle coverage of the RTL over the unit, top-level and program tests, with
# every coverage build in $(BUILD)/coverage (outside CI). dv/scripts/coverage_report.py gives the
# figures per RTL file and leaves out the points of assertion code, and dv/scripts/func_coverage.py
# merges the functional bins that the harness prints.
VERILATOR_COVERAGE ?= verilator_coverage
COVERAGE_BUILD := $(BUILD)/coverage
COVERAGE_DATA := $(COVERAGE_BUILD)/data
COVERAGE_TESTS ?= test-prims test-ftq test-hist test-ras test-corr test-top test-programs

.PHONY: coverage

coverage:
	@rm -rf $(COVERAGE_DATA) && mkdir -p $(COVERAGE_DATA)
	@echo "coverage: $(COVERAGE_TESTS) with coverage builds in $(COVERAGE_BUILD)"
	@status=0; \
	  CHJ_COVERAGE_DIR=$(COVERAGE_DATA) $(MAKE) --no-print-directory -k BUILD=$(COVERAGE_BUILD) \
	    VERILATOR="$(VERILATOR) --coverage-line --coverage-toggle" COVERAGE_DIR=$(COVERAGE_DATA) \
	    $(COVERAGE_TESTS) || { status=1; echo "coverage: FAIL, a test failed"; }; \
	  ls $(COVERAGE_DATA)/*.dat > /dev/null 2>&1 || { echo "coverage: FAIL, no coverage data"; exit 1; }; \
	  echo "coverage: merging $$(ls $(COVERAGE_DATA)/*.dat | wc -l) runs"; \
	  $(VERILATOR_COVERAGE) --write $(COVERAGE_BUILD)/merged.dat $(COVERAGE_DATA)/*.dat || exit 1; \
	  python3 $(ROOT)/dv/scripts/coverage_report.py --root $(ROOT) $(COVERAGE_BUILD)/merged.dat \
	    > $(COVERAGE_BUILD)/report.txt || status=1; \
	  sed -n '1,/^all /p' $(COVERAGE_BUILD)/report.txt; tail -n 1 $(COVERAGE_BUILD)/report.txt; \
	  python3 $(ROOT)/dv/scripts/func_coverage.py $(COVERAGE_BUILD)/harness/*.log \
	    $(COVERAGE_BUILD)/programs/program_tests/*.log > $(COVERAGE_BUILD)/functional.txt || status=1; \
	  tail -n 2 $(COVERAGE_BUILD)/functional.txt | cut -c1-300; \
	  echo "coverage: reports in $(COVERAGE_BUILD)/report.txt and functional.txt"; exit $$status
