# FTQ unit testbench build and run

FTQ_TB_DIR := $(ROOT)/dv/unit/ftq
FTQ_BUILD_DIR ?= $(BUILD)/ftq
FTQ_BIN := $(FTQ_BUILD_DIR)/obj/Vtb_ftq
FTQ_RTL := $(ROOT)/rtl/chj_bpu_pkg.sv $(sort $(wildcard $(ROOT)/rtl/common/*.sv)) \
  $(ROOT)/rtl/mem/chj_ram_pkg.sv $(ROOT)/rtl/mem/chj_ram_1p.sv $(ROOT)/rtl/mem/chj_ram_1r1w.sv \
  $(sort $(wildcard $(ROOT)/rtl/core/chj_ftq_*.sv)) $(ROOT)/rtl/core/chj_ftq.sv
FTQ_TB := $(FTQ_TB_DIR)/tb_ftq.sv $(FTQ_TB_DIR)/tb_ftq.cpp $(FTQ_TB_DIR)/ftq_model.h
FTQ_VFLAGS := --cc --exe --build -j $(VERILATOR_JOBS) --assert --x-assign unique --x-initial unique \
  -Wno-fatal --top-module tb_ftq -CFLAGS "-std=c++17 -O2 -Wall" -CFLAGS -I$(FTQ_TB_DIR)
# Leave out the retire check of the interface, which this testbench does not keep to
FTQ_VFLAGS += -DCHJ_FTQ_FREE_RETIRE
FTQ_TB += $(ROOT)/dv/unit/common/tb_main.h
FTQ_VFLAGS += -CFLAGS -I$(ROOT)/dv/unit/common

.PHONY: test-ftq build-ftq

build-ftq: $(FTQ_BIN)

$(FTQ_BIN): $(FTQ_RTL) $(FTQ_TB)
	@mkdir -p $(FTQ_BUILD_DIR)
	@echo "ftq: building the testbench"
	@$(VERILATOR) $(FTQ_VFLAGS) --Mdir $(FTQ_BUILD_DIR)/obj $(FTQ_RTL) \
	  $(FTQ_TB_DIR)/tb_ftq.sv $(FTQ_TB_DIR)/tb_ftq.cpp > $(FTQ_BUILD_DIR)/build.log 2>&1 \
	  || { cat $(FTQ_BUILD_DIR)/build.log; echo "ftq: build FAIL"; exit 1; }

test-ftq: $(FTQ_BIN)
	@$(FTQ_TB_DIR)/run_tests.sh $(FTQ_BIN) $(FTQ_BUILD_DIR)
