# History unit testbench build and run

HIST_TB_DIR := $(ROOT)/dv/unit/hist
HIST_BUILD_DIR ?= $(BUILD)/hist
HIST_BIN := $(HIST_BUILD_DIR)/obj/Vtb_hist
HIST_RTL := $(ROOT)/rtl/chj_bpu_pkg.sv $(sort $(wildcard $(ROOT)/rtl/common/*.sv)) \
  $(ROOT)/rtl/core/chj_hist.sv
HIST_TB := $(HIST_TB_DIR)/tb_hist.sv $(HIST_TB_DIR)/tb_hist.cpp $(HIST_TB_DIR)/hist_model.h \
  $(HIST_TB_DIR)/tb_types.h $(HIST_TB_DIR)/tb_bits.h
HIST_VFLAGS := --cc --exe --build -j $(VERILATOR_JOBS) --assert --x-assign unique --x-initial unique \
  -Wno-fatal --top-module tb_hist -CFLAGS "-std=c++17 -O2 -Wall" -CFLAGS -I$(HIST_TB_DIR)
HIST_TB += $(ROOT)/dv/unit/common/tb_main.h
HIST_VFLAGS += -CFLAGS -I$(ROOT)/dv/unit/common

.PHONY: test-hist build-hist

build-hist: $(HIST_BIN)

$(HIST_BIN): $(HIST_RTL) $(HIST_TB)
	@mkdir -p $(HIST_BUILD_DIR)
	@echo "hist: building the testbench"
	@$(VERILATOR) $(HIST_VFLAGS) --Mdir $(HIST_BUILD_DIR)/obj $(HIST_RTL) \
	  $(HIST_TB_DIR)/tb_hist.sv $(HIST_TB_DIR)/tb_hist.cpp > $(HIST_BUILD_DIR)/build.log 2>&1 \
	  || { cat $(HIST_BUILD_DIR)/build.log; echo "hist: build FAIL"; exit 1; }

test-hist: $(HIST_BIN)
	@$(ROOT)/dv/unit/hist/run_tests.sh hist $(HIST_BIN) $(HIST_BUILD_DIR) \
	  $(ROOT)/dv/unit/hist/tests.txt
