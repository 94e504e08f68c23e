# Chojnice-BPU settings for the OpenROAD flow

# Pick the design: the whole block, or one unit alone with CHJ_UNIT set to its module name
CHJ_UNIT ?= chj_bpu_top

export PLATFORM = asap7
export DESIGN_NAME = $(CHJ_UNIT)
export DESIGN_NICKNAME = $(CHJ_UNIT)

CHJ_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
export WORK_HOME ?= $(CHJ_ROOT)/build/orfs

# Read the file list, whose relative paths start at the repository root
CHJ_FILE_LIST = $(CHJ_ROOT)/rtl/chj_bpu.f
CHJ_FILE_ENTRIES := $(if $(wildcard $(CHJ_FILE_LIST)),$(shell sed -e 's://.*$$::' -e 's:\#.*$$::' $(CHJ_FILE_LIST)))
ifneq ($(filter -f -F,$(CHJ_FILE_ENTRIES)),)
  $(error $(CHJ_FILE_LIST) includes another file list, which this config does not read)
endif
chj_path = $(foreach entry,$(1),$(if $(filter /%,$(entry)),$(entry),$(CHJ_ROOT)/$(entry)))

# The flow's slang reader defines SYNTHESIS and treats every macro of ADDITIONAL_LIBS as a black box
export VERILOG_FILES = $(call chj_path,$(filter-out +% -%,$(CHJ_FILE_ENTRIES)))
export VERILOG_INCLUDE_DIRS = $(call chj_path,$(patsubst +incdir+%,%,$(filter +incdir+%,$(CHJ_FILE_ENTRIES))))
export VERILOG_DEFINES = -D CHJ_ASAP7_MACROS
export SDC_FILE = $(CHJ_ROOT)/syn/constraint.sdc

# Clock-tree insertion delay assumed at the far side of every port until the tree is built (ps)
# The chj_tage clock tree reached its macros about 650 ps after the clock port. Both clocks carry
# the figure as ideal latency, and syn/cts_hook.tcl moves the port delays onto the built tree.
export CHJ_CLOCK_LATENCY ?= 650
export PRE_CTS_TCL = $(CHJ_ROOT)/syn/cts_hook.tcl

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# Map with the area script, because the speed script took over twice its CPU time on chj_corr
export ABC_AREA ?= 1

# Units that the top instantiates
export CHJ_TOP_UNITS = chj_iso_ctrl chj_smt_arb chj_pred_pipe chj_l0_btb chj_btb chj_hist chj_tage \
  chj_ittage chj_ras chj_ftq chj_train chj_dep_pred chj_pce chj_corr chj_apb_regs

# Synthesize only the glue of the top, with the units as black boxes, for make sta-top
CHJ_TOP_GLUE ?= 0
ifeq ($(CHJ_TOP_GLUE),1)
  export SYNTH_BLACKBOXES = $(CHJ_TOP_UNITS)

# Map the units of the whole block apart and keep them as modules for per-unit figures
# The keep size is set past any unit, so that only the listed units stay as modules and
# their RAM wrappers and helper modules are flattened into them. The reader names each
# module after its definition and its instance.
else ifeq ($(CHJ_UNIT),chj_bpu_top)
  export SYNTH_HIERARCHICAL = 1
  export SYNTH_KEEP_MODULES = $(foreach unit,$(CHJ_TOP_UNITS),$(unit)$$chj_bpu_top.$(patsubst chj_%,u_%,$(unit)))
  export SYNTH_MINIMUM_KEEP_SIZE = 100000000
endif

# Every macro shape that the RAM wrappers can pick
CHJ_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeram7_256x34 \
  fakeram7_128x64 fakeram7_64x256 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 \
  fakeram_256x64 fakeram_256x128 fakeram_32x46 fakeram_512x8 \
  fakeregfile_64x64 fakeregfile_128x64 fakeregfile_32x46

export ADDITIONAL_LEFS = $(foreach macro,$(CHJ_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(CHJ_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Hold repair overfixes by this margin (ps) after clock-tree synthesis and after global routing,
# because detailed routing adds wire after the last repair. The repair reads both corners of
# CORNERS; the routed chj_hist without a margin kept -25.4 ps of hold at BC.
export HOLD_SLACK_MARGIN ?= 30

# Floorplan and placement
# The FTQ's 54 register-file macros crowd its die, and its first layout at 40% left 301 global
# routing overflows around them, so it gets more room.
ifeq ($(CHJ_UNIT),chj_ftq)
  export CORE_UTILIZATION = 30
else
  export CORE_UTILIZATION = 40
endif
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 2 2

# Let detailed placement move a cell out of a macro array
# The macro placer packs macros two halos apart, which leaves no rows between them, and the
# buffers that placement repair puts on nets across an array must move past its edge.
export DETAIL_PLACEMENT_ARGS = -max_displacement {3000 800}

# Leave metal fill off, because the ASAP7 platform of the flow has no fill rule file
export USE_FILL = 0

# Leave the other cores of the machine to the rest of the work
export NUM_CORES = 3
