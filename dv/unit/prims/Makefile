# RAM wrapper and primitive unit tests

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD_DIR ?= $(ROOT)/build/prims
SEED ?= 1
VERILATOR ?= verilator
VERILATOR_JOBS ?= $(shell nproc 2>/dev/null || echo 2)
VFLAGS := --binary --timing --assert -j $(VERILATOR_JOBS) -Wall -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL \
  -Wno-fatal --x-assign unique --x-initial unique

PRIMS := $(ROOT)/rtl/common/chj_prio_enc.sv
PRIMS += $(addprefix $(ROOT)/dv/formal/,chj_prio_enc_check.sv chj_binds_common.sv)
RAMS := $(ROOT)/rtl/mem/chj_ram_pkg.sv $(ROOT)/rtl/mem/chj_ram_1p.sv $(ROOT)/rtl/mem/chj_ram_1r1w.sv
MODELS := $(CURDIR)/asap7_macro_models.sv

# Name, testbench, parameters, extra sources and defines
CASES := prio_enc_8 prio_enc_5 \
  ram_1r1w_64x90 ram_1r1w_mac_64x90 ram_1r1w_mac_32x260 ram_1r1w_mac_16x400 ram_1r1w_mac_200x100 \
  ram_1p_1024x69 ram_1p_mac_1024x69 ram_1p_mac_2048x11 ram_1p_mac_1000x20 ram_1p_mac_256x300

prio_enc_8 := tb_prio_enc -GWIDTH=8
prio_enc_5 := tb_prio_enc -GWIDTH=5
ram_1r1w_64x90 := tb_ram -GDUAL_PORT=1 -GDEPTH=64 -GWIDTH=90
ram_1r1w_mac_64x90 := tb_ram -GDUAL_PORT=1 -GDEPTH=64 -GWIDTH=90 -DCHJ_ASAP7_MACROS $(MODELS)
ram_1r1w_mac_32x260 := tb_ram -GDUAL_PORT=1 -GDEPTH=32 -GWIDTH=260 -DCHJ_ASAP7_MACROS $(MODELS)
ram_1r1w_mac_16x400 := tb_ram -GDUAL_PORT=1 -GDEPTH=16 -GWIDTH=400 -DCHJ_ASAP7_MACROS $(MODELS)
ram_1r1w_mac_200x100 := tb_ram -GDUAL_PORT=1 -GDEPTH=200 -GWIDTH=100 -DCHJ_ASAP7_MACROS $(MODELS)
ram_1p_1024x69 := tb_ram -GDUAL_PORT=0 -GDEPTH=1024 -GWIDTH=69
ram_1p_mac_1024x69 := tb_ram -GDUAL_PORT=0 -GDEPTH=1024 -GWIDTH=69 -DCHJ_ASAP7_MACROS $(MODELS)
ram_1p_mac_2048x11 := tb_ram -GDUAL_PORT=0 -GDEPTH=2048 -GWIDTH=11 -DCHJ_ASAP7_MACROS $(MODELS)
ram_1p_mac_1000x20 := tb_ram -GDUAL_PORT=0 -GDEPTH=1000 -GWIDTH=20 -DCHJ_ASAP7_MACROS $(MODELS)
ram_1p_mac_256x300 := tb_ram -GDUAL_PORT=0 -GDEPTH=256 -GWIDTH=300 -DCHJ_ASAP7_MACROS $(MODELS)

.PHONY: test $(CASES)

test: $(CASES)

$(CASES):
	@echo "prims: building $@"
	@mkdir -p $(BUILD_DIR)
	@$(VERILATOR) $(VFLAGS) --Mdir $(BUILD_DIR)/$@ --top-module $(firstword $($@)) \
	  -o $@ $(filter-out $(firstword $($@)),$($@)) $(PRIMS) $(RAMS) \
	  $(CURDIR)/$(firstword $($@)).sv > $(BUILD_DIR)/$@.build.log 2>&1 \
	  || { cat $(BUILD_DIR)/$@.build.log; exit 1; }
	@echo "prims: running $@"
	@$(BUILD_DIR)/$@/$@ +verilator+seed+$(SEED) +verilator+rand+reset+2 \
	  $(if $(COVERAGE_DIR),+verilator+coverage+file+$(COVERAGE_DIR)/prims_$@.dat)
