# Chojnice-BPU build, lint and test targets

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
BUILD ?= $(ROOT)/build
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
export TMPDIR ?= /tmp

# Jobs of each Verilator build, lower on a shared machine
VERILATOR_JOBS ?= $(shell nproc 2>/dev/null || echo 2)

RTL_F := $(ROOT)/rtl/chj_bpu.f
TOP := chj_bpu_top
MACRO_STUBS := $(ROOT)/syn/asap7_macros_bb.sv
SYNTH_DEFINES := -DSYNTHESIS -DCHJ_ASAP7_MACROS

.PHONY: all lint lint-sim lint-synth elab test test-prims test-trace test-model test-ftq \
  test-hist test-ras test-corr test-btb test-top test-programs perf isolation isolation-model clean \
  formal formal-long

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

# SymbiYosys proofs of dv/formal, the short ones in CI and the long ones outside it
FTQ_STEPS := $(addprefix ftq.sby:step_,fetch order retire self pointers stages life entries shown \
  issue marks)
FORMAL_PROOFS := prims.sby:prio_enc_8 prims.sby:prio_enc_5 hist.sby:prove ras.sby:prove \
  smt_arb.sby:prove_small ftq_ptrs.sby:prove_small $(FTQ_STEPS) \
  ftq.sby:cover corr.sby:prove_tables corr.sby:prove_stage corr.sby:prove_shadow \
  corr.sby:prove_use corr.sby:prove_recent corr.sby:cover_small
FORMAL_LONG_PROOFS := smt_arb.sby:bmc ftq_ptrs.sby:bmc ftq.sby:bmc corr.sby:bmc

formal:
	@$(ROOT)/dv/formal/run_formal.sh $(BUILD)/formal $(FORMAL_PROOFS)

# The full-size FTQ payload run needs about 36 minutes, past the script's default cut-off of 30
formal-long:
	@FORMAL_TIMEOUT=$${FORMAL_TIMEOUT:-3600} $(ROOT)/dv/formal/run_formal.sh $(BUILD)/formal-long \
	  $(FORMAL_LONG_PROOFS)

# Self-checking tests
test: test-prims test-trace test-model test-ftq test-hist test-ras test-corr test-btb test-top \
  test-programs

# Build the primitive cases side by side, each with its output kept together
PRIMS_JOBS ?= $(shell nproc 2>/dev/null || echo 2)

test-prims:
	@$(MAKE) --no-print-directory -j $(PRIMS_JOBS) -Otarget -C $(ROOT)/dv/unit/prims \
	  BUILD_DIR=$(BUILD)/prims VERILATOR_JOBS=$(VERILATOR_JOBS) test

test-trace:
	@$(ROOT)/dv/unit/trace/run_tests.sh $(BUILD)/trace

include $(ROOT)/dv/model/model.mk
include $(ROOT)/dv/unit/ftq/ftq.mk
include $(ROOT)/dv/unit/hist/hist.mk
include $(ROOT)/dv/unit/ras/ras.mk
include $(ROOT)/dv/unit/corr/corr.mk
include $(ROOT)/dv/unit/btb/btb.mk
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

# Synthesis, layout and gate-level simulation in the OpenROAD flow (outside CI)
# Each run has its own flow work folder under $(BUILD). Yosys's abc hangs without a terminal type
# or with a long temporary path, so both are set for every flow step.
UNIT ?= chj_tage
UNITS := $(filter-out %_pkg,$(sort $(basename $(notdir $(wildcard $(ROOT)/rtl/core/*.sv)))))
ORFS_MAKE = TERM=xterm TMPDIR=/tmp $(MAKE) --no-print-directory -C $(FLOW_HOME) \
  DESIGN_CONFIG=$(ROOT)/syn/config.mk
SYNTH_UNITS_JOBS ?= 3

.PHONY: flow-check synth synth-units sta-top pnr pnr-report gls

flow-check:
	@test -d "$(FLOW_HOME)" || { echo "flow: FAIL, set FLOW_HOME to the OpenROAD flow directory"; exit 1; }

synth: flow-check
	@echo "synth: OpenROAD flow, asap7, $(TOP) with its units kept apart"
	@$(ORFS_MAKE) WORK_HOME=$(BUILD)/synth/$(TOP) CHJ_UNIT=$(TOP) synth
	@echo "synth: setup timing of the netlist"
	@$(ORFS_MAKE) WORK_HOME=$(BUILD)/synth/$(TOP) CHJ_UNIT=$(TOP) run \
	  RUN_SCRIPT=$(ROOT)/syn/timing.tcl RUN_LOG_NAME_STEM=synth_timing

# Synthesize and time every unit of rtl/core alone as its own top
synth-units: flow-check
	@echo "synth-units: $(words $(UNITS)) units, $(SYNTH_UNITS_JOBS) at a time"
	@printf '%s\n' $(UNITS) | xargs -P $(SYNTH_UNITS_JOBS) -I{} sh -c '\
	  mkdir -p $(BUILD)/synth-units/{}; \
	  if $(ORFS_MAKE) WORK_HOME=$(BUILD)/synth-units/{} CHJ_UNIT={} synth \
	       > $(BUILD)/synth-units/{}/synth.log 2>&1 && \
	     $(ORFS_MAKE) WORK_HOME=$(BUILD)/synth-units/{} CHJ_UNIT={} run \
	       RUN_SCRIPT=$(ROOT)/syn/timing.tcl RUN_LOG_NAME_STEM=synth_timing \
	       >> $(BUILD)/synth-units/{}/synth.log 2>&1; \
	  then echo "synth-units: {} done"; \
	  else echo "synth-units: {} FAIL, see $(BUILD)/synth-units/{}/synth.log"; exit 1; fi'

# Time the block from the netlists of make synth-units, linked under a netlist of the top glue
# The glue stops at the Yosys netlist, because OpenROAD cannot read its black-box parameters, and
# OpenSTA runs in place of OpenROAD in the flow's run step, which exports the corner Liberty lists.
STA_TOP_HOME := $(BUILD)/sta-top
sta-top: flow-check
	@echo "sta-top: synthesizing the glue of $(TOP) with its units as black boxes"
	@mkdir -p $(STA_TOP_HOME)
	@$(ORFS_MAKE) WORK_HOME=$(STA_TOP_HOME) CHJ_UNIT=$(TOP) CHJ_TOP_GLUE=1 \
	  $(STA_TOP_HOME)/results/asap7/$(TOP)/base/1_2_yosys.v \
	  > $(STA_TOP_HOME)/synth.log 2>&1 || { echo "sta-top: FAIL, see $(STA_TOP_HOME)/synth.log"; exit 1; }
	@echo "sta-top: linking the units of $(BUILD)/synth-units, RTL of commit $$(git -C $(ROOT) rev-parse --short HEAD)"
	@CHJ_UNITS_HOME=$(BUILD)/synth-units $(ORFS_MAKE) WORK_HOME=$(STA_TOP_HOME) CHJ_UNIT=$(TOP) \
	  CHJ_TOP_GLUE=1 OPENROAD_EXE=$$(command -v sta) run RUN_SCRIPT=$(ROOT)/syn/sta_top.tcl \
	  RUN_LOG_NAME_STEM=sta_top > $(STA_TOP_HOME)/sta_top.log 2>&1 \
	  || { tail -n 5 $(STA_TOP_HOME)/sta_top.log; echo "sta-top: FAIL, see $(STA_TOP_HOME)/sta_top.log"; exit 1; }
	@python3 $(ROOT)/syn/flow_report.py --sta-top $(BUILD)

# Place and route one unit alone, or the whole block with UNIT=$(TOP)
pnr: flow-check
	@echo "pnr: OpenROAD flow, asap7, $(UNIT)"
	@$(ORFS_MAKE) WORK_HOME=$(BUILD)/pnr/$(UNIT) CHJ_UNIT=$(UNIT) finish
	@echo "pnr: timing of the routed design at both corners"
	@CHJ_TIMING_STAGE=final $(ORFS_MAKE) WORK_HOME=$(BUILD)/pnr/$(UNIT) CHJ_UNIT=$(UNIT) run \
	  RUN_SCRIPT=$(ROOT)/syn/timing.tcl RUN_LOG_NAME_STEM=final_timing

# Gather the figures of every run into one table
pnr-report:
	@python3 $(ROOT)/syn/flow_report.py $(BUILD)

# Record the ports of one unit of rtl/core in a top-level test on the RTL, then replay them on the
# unit's synthesized netlist in Icarus from unknown flops, comparing every output in every cycle
# after reset. Only the fields of the don't-care table of doc/interface.rst are masked, and only
# while their qualifier is known low or itself masked. One harness build records any unit, because
# every clocked unit carries a recorder that stays idle unless +gls_unit names it. GLS_NETLIST
# replays another netlist of the unit, such as a routed one, in place of synthesis. The RAM macros
# run on the models of dv/gls.
GLS_UNIT ?= chj_iso_ctrl
GLS_TEST ?= straddle_mode_change
GLS_SEED ?= 111
GLS_CYCLES ?= $(or $(shell awk '$$1 == "$(GLS_TEST)" && $$2 == "$(GLS_SEED)" {print $$3}' \
  $(HARNESS_TESTS)),20000)
GLS_ARGS ?=
GLS_REPLAY_CYCLES ?= 0
GLS_BUILD := $(BUILD)/gls
GLS_UNIT_BUILD := $(GLS_BUILD)/$(GLS_UNIT)
GLS_HARNESS := $(GLS_BUILD)/chj_harness_record
GLS_GEN := $(ROOT)/dv/gls/gen_gls.py
GLS_CORE := $(filter-out %_pkg.sv,$(wildcard $(ROOT)/rtl/core/*.sv))
GLS_BIND := $(GLS_BUILD)/chj_gls_bind.sv
GLS_TRACE := $(GLS_UNIT_BUILD)/$(GLS_TEST).$(GLS_SEED).trace
GLS_WRAPPER := $(GLS_UNIT_BUILD)/chj_gls_unit.v
GLS_MASKS := $(GLS_UNIT_BUILD)/chj_gls_masks.v
GLS_SYNTH_NETLIST := $(BUILD)/synth-units/$(GLS_UNIT)/results/asap7/$(GLS_UNIT)/base/1_2_yosys.v
GLS_NETLIST ?= $(GLS_SYNTH_NETLIST)
GLS_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GLS_MACROS := $(ROOT)/dv/gls/chj_gls_macros.v
GLS_RECORD := $(ROOT)/dv/gls/chj_gls_pkg.sv $(ROOT)/dv/gls/chj_gls_record.sv $(GLS_BIND)

# Keep the old bind file when its text is unchanged, so that a change of the replay scripts does
# not rebuild the harness
$(GLS_BIND): $(GLS_GEN) $(GLS_CORE)
	@mkdir -p $(GLS_BUILD)
	@python3 $(GLS_GEN) bind $@.$$$$ $(GLS_CORE) && { cmp -s $@.$$$$ $@ && rm $@.$$$$ || mv $@.$$$$ $@; }

$(GLS_HARNESS): $(HARNESS_RTL_F) $(HARNESS_RTL) $(GLS_RECORD) $(HARNESS_SRCS) \
    $(HARNESS_DIR)/chj_dut.cpp $(HARNESS_MODEL_SRCS) $(HARNESS_HDRS)
	@echo "gls: verilating the harness with a port recorder in every unit"
	@cd $(ROOT) && $(VERILATOR) $(subst -j $(VERILATOR_JOBS),-j 2,$(HARNESS_VFLAGS)) \
	  --Mdir $(GLS_BUILD)/obj -f rtl/chj_bpu.f $(GLS_RECORD) -CFLAGS "$(HARNESS_VCFLAGS)" -o $(GLS_HARNESS) \
	  $(HARNESS_SRCS) $(HARNESS_DIR)/chj_dut.cpp $(HARNESS_MODEL_SRCS) \
	  > $(GLS_BUILD)/verilate.log 2>&1 || { tail -n 40 $(GLS_BUILD)/verilate.log; exit 1; }
	@touch $@

gls: flow-check $(GLS_HARNESS)
	@test -f $(ROOT)/rtl/core/$(GLS_UNIT).sv || { echo "gls: FAIL, no rtl/core/$(GLS_UNIT).sv"; exit 1; }
	@mkdir -p $(GLS_UNIT_BUILD)
	@rm -f $(GLS_TRACE)
	@echo "gls: recording $(GLS_UNIT) in $(GLS_TEST) seed $(GLS_SEED) on the RTL"
	@$(GLS_HARNESS) --test $(GLS_TEST) --seed $(GLS_SEED) --cycles $(GLS_CYCLES) $(GLS_ARGS) \
	  +gls_unit=$(GLS_UNIT) +gls_trace=$(GLS_TRACE) > $(GLS_UNIT_BUILD)/record.log 2>&1 \
	  || { tail -n 5 $(GLS_UNIT_BUILD)/record.log; echo "gls: FAIL, the RTL test failed"; exit 1; }
	@tail -n 1 $(GLS_UNIT_BUILD)/record.log
	@test -s $(GLS_TRACE) || { echo "gls: FAIL, $(GLS_UNIT) wrote no trace"; exit 1; }
ifeq ($(GLS_NETLIST),$(GLS_SYNTH_NETLIST))
	@echo "gls: synthesizing $(GLS_UNIT)"
	@$(ORFS_MAKE) WORK_HOME=$(BUILD)/synth-units/$(GLS_UNIT) CHJ_UNIT=$(GLS_UNIT) synth \
	  > $(GLS_UNIT_BUILD)/synth.log 2>&1 || { echo "gls: FAIL, see $(GLS_UNIT_BUILD)/synth.log"; exit 1; }
else
	@test -s $(GLS_NETLIST) || { echo "gls: FAIL, no netlist $(GLS_NETLIST)"; exit 1; }
	@echo "gls: replaying on $(GLS_NETLIST)"
endif
	@python3 $(GLS_GEN) replay $(GLS_WRAPPER) $(ROOT)/rtl/core/$(GLS_UNIT).sv $(GLS_NETLIST)
	@python3 $(GLS_GEN) masks $(GLS_MASKS) $(GLS_UNIT) $(ROOT) $(GLS_UNIT_BUILD)/fields
	@echo "gls: compiling the netlist with the ASAP7 cell models"
	@iverilog -g2012 -o $(GLS_UNIT_BUILD)/tb_gls.vvp -s tb_gls \
	  $(GLS_WRAPPER) $(GLS_MASKS) $(ROOT)/dv/gls/tb_gls.v $(GLS_NETLIST) $(GLS_MACROS) $(GLS_CELLS)
	@rm -f $(GLS_UNIT_BUILD)/replay.log
	@vvp -n $(GLS_UNIT_BUILD)/tb_gls.vvp +trace=$(GLS_TRACE) +max_cycles=$(GLS_REPLAY_CYCLES) \
	  | tee $(GLS_UNIT_BUILD)/replay.log
	@grep -q '^gls: PASS' $(GLS_UNIT_BUILD)/replay.log \
	  || { echo "gls: FAIL, the replay log has no PASS line"; exit 1; }

clean:
	rm -rf $(BUILD)

# Mutant rows (deliberate test bugs, dv/mutants/mutants.tsv), each applied to a copy. CI runs the
# rows of every unit whose own tests pass. A row caught at the top level builds its own harness,
# reusing the harness objects of $(BUILD)/harness where make test-top has left them, also those of
# the generated files that its fault leaves unchanged.
MUTANT_UNITS ?= chj_prio_enc chj_ram_1p chj_ram_1r1w chj_ftq chj_iso_ctrl chj_btb chj_l0_btb \
  chj_train chj_pred_pipe chj_smt_arb chj_tage chj_hist chj_ras chj_ittage chj_dep_pred chj_pce \
  chj_corr
MUTANT_FLAGS ?=

# Build a mutant harness on a share of the cores and compile the generated files that differ from
# those of HARNESS_SEED (the object folder of the unmutated harness) without C++ optimization. The
# Verilator flags stay those of the seed, because a different -j splits the output differently.
HARNESS_SEED ?= -
ifdef HARNESS_JOBS
HARNESS_VCFLAGS := $(subst -O2,-O0,$(HARNESS_VCFLAGS))
VERILATOR := $(ROOT)/dv/mutants/verilate_reuse.sh $(HARNESS_JOBS) $(HARNESS_SEED) $(VERILATOR)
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
COVERAGE_TESTS ?= test-prims test-ftq test-hist test-ras test-corr test-btb test-top test-programs

.PHONY: coverage

coverage:
	@rm -rf $(COVERAGE_DATA) $(COVERAGE_BUILD)/harness/*.*.log $(COVERAGE_BUILD)/programs/program_tests/*.log
	@mkdir -p $(COVERAGE_DATA)
	@echo "coverage: $(COVERAGE_TESTS) with coverage builds in $(COVERAGE_BUILD)"
	@status=0; \
	  CHJ_COVERAGE_DIR=$(COVERAGE_DATA) $(MAKE) --no-print-directory -k BUILD=$(COVERAGE_BUILD) \
	    VERILATOR="$(VERILATOR) --coverage-line --coverage-toggle" COVERAGE_DIR=$(COVERAGE_DATA) \
	    $(COVERAGE_TESTS) || { status=1; echo "coverage: FAIL, a test failed"; }; \
	  ls $(COVERAGE_DATA)/*.dat > /dev/null 2>&1 || { echo "coverage: FAIL, no coverage data"; exit 1; }; \
	  for group in prims ftq hist ras corr btb harness; do \
	    ls $(COVERAGE_DATA)/$${group}_*.dat > /dev/null 2>&1 \
	      || { echo "coverage: FAIL, no coverage data of the $$group runs"; status=1; }; \
	  done; \
	  runs=$$(ls $(COVERAGE_BUILD)/harness/*.*.log $(COVERAGE_BUILD)/programs/program_tests/*.log | wc -l); \
	  written=$$(ls $(COVERAGE_DATA)/harness_*.dat | wc -l); \
	  [ "$$runs" -eq "$$written" ] \
	    || { echo "coverage: FAIL, $$written harness coverage files for $$runs runs"; status=1; }; \
	  echo "coverage: merging $$(ls $(COVERAGE_DATA)/*.dat | wc -l) runs"; \
	  $(VERILATOR_COVERAGE) --write $(COVERAGE_BUILD)/merged.dat $(COVERAGE_DATA)/*.dat || exit 1; \
	  python3 $(ROOT)/dv/scripts/coverage_report.py --root $(ROOT) --plan $(ROOT)/doc/verification.rst \
	    --files $(RTL_F) $(COVERAGE_BUILD)/merged.dat > $(COVERAGE_BUILD)/report.txt || status=1; \
	  sed -n -e '1,/^all /p' -e '/^Missed line and branch points that/,/^$$/p' -e '/FAIL/p' \
	    $(COVERAGE_BUILD)/report.txt; tail -n 1 $(COVERAGE_BUILD)/report.txt; \
	  python3 $(ROOT)/dv/scripts/func_coverage.py --plan $(ROOT)/doc/verification.rst \
	    $(COVERAGE_BUILD)/harness/*.*.log $(COVERAGE_BUILD)/programs/program_tests/*.log \
	    > $(COVERAGE_BUILD)/functional.txt || status=1; \
	  grep '^func_coverage:' $(COVERAGE_BUILD)/functional.txt | cut -c1-300; \
	  echo "coverage: reports in $(COVERAGE_BUILD)/report.txt and functional.txt"; exit $$status
