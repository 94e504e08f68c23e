# Main BTB unit testbench build and run

BTB_TB_DIR := $(ROOT)/dv/unit/btb
BTB_BUILD_DIR ?= $(BUILD)/btb
BTB_BIN := $(BTB_BUILD_DIR)/obj/Vtb_btb
BTB_RTL := $(ROOT)/rtl/chj_bpu_pkg.sv $(ROOT)/rtl/mem/chj_ram_pkg.sv $(ROOT)/rtl/mem/chj_ram_1p.sv \
  $(sort $(wildcard $(ROOT)/rtl/common/*.sv)) $(ROOT)/rtl/core/chj_walk_step.sv $(ROOT)/rtl/core/chj_btb.sv
BTB_MODEL := $(ROOT)/dv/model/chj_tables.cpp
BTB_TB := $(BTB_TB_DIR)/tb_btb.sv $(BTB_TB_DIR)/tb_btb.cpp $(ROOT)/dv/unit/hist/tb_bits.h \
  $(ROOT)/dv/unit/common/tb_main.h $(BTB_MODEL) $(wildcard $(ROOT)/dv/model/*.h)
BTB_VFLAGS := --cc --exe --build -j $(VERILATOR_JOBS) --assert --x-assign unique --x-initial unique \
  -Wno-fatal --top-module tb_btb -CFLAGS "-std=c++17 -O2 -Wall" -CFLAGS -I$(ROOT)/dv/model \
  -CFLAGS -I$(ROOT)/dv/unit/hist -CFLAGS -I$(ROOT)/dv/unit/common

.PHONY: test-btb build-btb

build-btb: $(BTB_BIN)

$(BTB_BIN): $(BTB_RTL) $(BTB_TB)
	@mkdir -p $(BTB_BUILD_DIR)
	@echo "btb: building the testbench"
	@$(VERILATOR) $(BTB_VFLAGS) --Mdir $(BTB_BUILD_DIR)/obj $(BTB_RTL) \
	  $(BTB_TB_DIR)/tb_btb.sv $(BTB_TB_DIR)/tb_btb.cpp $(BTB_MODEL) > $(BTB_BUILD_DIR)/build.log 2>&1 \
	  || { cat $(BTB_BUILD_DIR)/build.log; echo "btb: build FAIL"; exit 1; }

test-btb: $(BTB_BIN)
	@$(ROOT)/dv/unit/hist/run_tests.sh btb $(BTB_BIN) $(BTB_BUILD_DIR) $(ROOT)/dv/unit/btb/tests.txt
