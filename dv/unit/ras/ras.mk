# Return-stack unit testbench build and run

RAS_TB_DIR := $(ROOT)/dv/unit/ras
RAS_BUILD_DIR ?= $(BUILD)/ras
RAS_BIN := $(RAS_BUILD_DIR)/obj/Vtb_ras
RAS_RTL := $(ROOT)/rtl/chj_bpu_pkg.sv $(sort $(wildcard $(ROOT)/rtl/common/*.sv)) \
  $(ROOT)/rtl/core/chj_ras.sv
RAS_TB := $(RAS_TB_DIR)/tb_ras.sv $(RAS_TB_DIR)/tb_ras.cpp $(RAS_TB_DIR)/ras_model.h \
  $(ROOT)/dv/unit/hist/tb_types.h $(ROOT)/dv/unit/hist/tb_bits.h
RAS_VFLAGS := --cc --exe --build -j $(VERILATOR_JOBS) --assert --x-assign unique --x-initial unique \
  -Wno-fatal --top-module tb_ras -CFLAGS "-std=c++17 -O2 -Wall" -CFLAGS -I$(RAS_TB_DIR) \
  -CFLAGS -I$(ROOT)/dv/unit/hist
RAS_TB += $(ROOT)/dv/unit/common/tb_main.h
RAS_VFLAGS += -CFLAGS -I$(ROOT)/dv/unit/common

.PHONY: test-ras build-ras

build-ras: $(RAS_BIN)

$(RAS_BIN): $(RAS_RTL) $(RAS_TB)
	@mkdir -p $(RAS_BUILD_DIR)
	@echo "ras: building the testbench"
	@$(VERILATOR) $(RAS_VFLAGS) --Mdir $(RAS_BUILD_DIR)/obj $(RAS_RTL) \
	  $(RAS_TB_DIR)/tb_ras.sv $(RAS_TB_DIR)/tb_ras.cpp > $(RAS_BUILD_DIR)/build.log 2>&1 \
	  || { cat $(RAS_BUILD_DIR)/build.log; echo "ras: build FAIL"; exit 1; }

test-ras: $(RAS_BIN)
	@$(ROOT)/dv/unit/hist/run_tests.sh ras $(RAS_BIN) $(RAS_BUILD_DIR) $(ROOT)/dv/unit/ras/tests.txt
