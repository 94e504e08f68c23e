# Top-level Verilator harness
HARNESS_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
HARNESS_BUILD ?= $(HARNESS_ROOT)/build/harness
VERILATOR ?= verilator
VERILATOR_JOBS ?= $(shell nproc 2>/dev/null || echo 2)
HARNESS_CXX ?= g++
HARNESS_CXXFLAGS ?= -std=c++17 -O2 -Wall -Wextra

HARNESS_DIR := $(HARNESS_ROOT)/dv/harness
HARNESS_MODEL_DIR := $(HARNESS_ROOT)/dv/model
HARNESS_SW_DIR := $(HARNESS_ROOT)/sw
HARNESS_TESTS := $(HARNESS_ROOT)/dv/tests/top_tests.txt
HARNESS_SRCS := $(HARNESS_DIR)/chj_harness.cpp $(HARNESS_DIR)/chj_random_stim.cpp \
  $(HARNESS_DIR)/chj_directed_stim.cpp $(HARNESS_DIR)/chj_directed_cov.cpp $(HARNESS_DIR)/chj_core_model.cpp $(HARNESS_DIR)/chj_func_cov.cpp \
  $(HARNESS_DIR)/chj_pce_watch.cpp \
  $(wildcard $(HARNESS_DIR)/trace/*.cpp)
HARNESS_MODEL_SRCS := $(filter-out %/test_model.cpp %/test_precompute.cpp,$(wildcard $(HARNESS_MODEL_DIR)/*.cpp))
HARNESS_HDRS := $(wildcard $(HARNESS_DIR)/*.h $(HARNESS_DIR)/trace/*.h $(HARNESS_MODEL_DIR)/*.h) \
  $(HARNESS_SW_DIR)/chj_bpu_regs.h
HARNESS_RTL_F := $(HARNESS_ROOT)/rtl/chj_bpu.f
HARNESS_RTL := $(addprefix $(HARNESS_ROOT)/,$(shell cat $(HARNESS_RTL_F)))

HARNESS_BIN := $(HARNESS_BUILD)/chj_harness
HARNESS_MODEL_BIN := $(HARNESS_BUILD)/chj_harness_model
HARNESS_VFLAGS := --cc --exe --build -j $(VERILATOR_JOBS) --assert --x-assign unique --x-initial unique \
  --trace-fst -Wno-fatal --top-module chj_bpu_top
HARNESS_VFLAGS += -f dv/formal/binds.f
HARNESS_VCFLAGS := -std=c++17 -O2 -I$(HARNESS_DIR) -I$(HARNESS_DIR)/trace -I$(HARNESS_MODEL_DIR) -I$(HARNESS_SW_DIR)

.PHONY: harness harness-model harness-test harness-model-test

harness: $(HARNESS_BIN)
harness-model: $(HARNESS_MODEL_BIN)

# Verilate the top level and link it with the harness and the model
$(HARNESS_BIN): $(HARNESS_RTL_F) $(HARNESS_RTL) $(HARNESS_SRCS) $(HARNESS_DIR)/chj_dut.cpp \
    $(HARNESS_MODEL_SRCS) $(HARNESS_HDRS) $(wildcard $(HARNESS_ROOT)/dv/formal/*.sv) \
    $(wildcard $(HARNESS_ROOT)/dv/formal/*.f)
	@mkdir -p $(HARNESS_BUILD)
	@echo "harness: verilating rtl/chj_bpu.f into $(HARNESS_BUILD)"
	cd $(HARNESS_ROOT) && $(VERILATOR) $(HARNESS_VFLAGS) --Mdir $(HARNESS_BUILD)/obj \
	  -f rtl/chj_bpu.f -CFLAGS "$(HARNESS_VCFLAGS)" -o $(HARNESS_BIN) \
	  $(HARNESS_SRCS) $(HARNESS_DIR)/chj_dut.cpp $(HARNESS_MODEL_SRCS) \
	  > $(HARNESS_BUILD)/verilate.log 2>&1 || { tail -n 40 $(HARNESS_BUILD)/verilate.log; exit 1; }

# Stimulus, invariant checks and model without the design
$(HARNESS_MODEL_BIN): $(HARNESS_SRCS) $(HARNESS_MODEL_SRCS) $(HARNESS_HDRS)
	@mkdir -p $(HARNESS_BUILD)
	$(HARNESS_CXX) $(HARNESS_CXXFLAGS) -DCHJ_MODEL_ONLY -I$(HARNESS_DIR) -I$(HARNESS_DIR)/trace \
	  -I$(HARNESS_MODEL_DIR) -I$(HARNESS_SW_DIR) \
	  $(HARNESS_SRCS) $(HARNESS_MODEL_SRCS) -o $@

# Run every line of the test list (name, seed, cycle watchdog), HARNESS_TEST_JOBS at a time
define harness_run_list
	@$(HARNESS_ROOT)/dv/scripts/run_top_tests.sh $(1) $(HARNESS_TESTS) $(HARNESS_BUILD) "$(2)" $(3)
endef

harness-test: $(HARNESS_BIN)
	$(call harness_run_list,$(HARNESS_BIN),,)

harness-model-test: $(HARNESS_MODEL_BIN)
	$(call harness_run_list,$(HARNESS_MODEL_BIN),.model,--model-only)
