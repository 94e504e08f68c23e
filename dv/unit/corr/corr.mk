# Correspondence unit testbench build and run

CORR_TB_DIR := $(ROOT)/dv/unit/corr
CORR_BUILD_DIR ?= $(BUILD)/corr
CORR_BIN := $(CORR_BUILD_DIR)/obj/Vtb_corr
CORR_RTL := $(ROOT)/rtl/chj_bpu_pkg.sv $(sort $(wildcard $(ROOT)/rtl/common/*.sv)) \
  $(ROOT)/rtl/mem/chj_ram_pkg.sv $(ROOT)/rtl/mem/chj_ram_1r1w.sv \
  $(ROOT)/rtl/core/chj_corr_pkg.sv $(ROOT)/rtl/core/chj_corr_pot.sv $(ROOT)/rtl/core/chj_corr_pbt.sv \
  $(ROOT)/rtl/core/chj_corr_check.sv $(ROOT)/rtl/core/chj_corr.sv
CORR_TB := $(CORR_TB_DIR)/tb_corr.sv $(CORR_TB_DIR)/tb_corr.cpp $(CORR_TB_DIR)/corr_model.h \
  $(ROOT)/dv/unit/hist/tb_bits.h
CORR_VFLAGS := --cc --exe --build -j $(VERILATOR_JOBS) --assert --x-assign unique --x-initial unique \
  -Wno-fatal --top-module tb_corr -CFLAGS "-std=c++17 -O2 -Wall" -CFLAGS -I$(CORR_TB_DIR) \
  -CFLAGS -I$(ROOT)/dv/unit/hist
CORR_TB += $(ROOT)/dv/unit/common/tb_main.h
CORR_VFLAGS += -CFLAGS -I$(ROOT)/dv/unit/common

.PHONY: test-corr build-corr

build-corr: $(CORR_BIN)

$(CORR_BIN): $(CORR_RTL) $(CORR_TB)
	@mkdir -p $(CORR_BUILD_DIR)
	@echo "corr: building the testbench"
	@$(VERILATOR) $(CORR_VFLAGS) --Mdir $(CORR_BUILD_DIR)/obj $(CORR_RTL) \
	  $(CORR_TB_DIR)/tb_corr.sv $(CORR_TB_DIR)/tb_corr.cpp > $(CORR_BUILD_DIR)/build.log 2>&1 \
	  || { cat $(CORR_BUILD_DIR)/build.log; echo "corr: build FAIL"; exit 1; }

test-corr: $(CORR_BIN)
	@$(ROOT)/dv/unit/hist/run_tests.sh corr $(CORR_BIN) $(CORR_BUILD_DIR) $(ROOT)/dv/unit/corr/tests.txt
