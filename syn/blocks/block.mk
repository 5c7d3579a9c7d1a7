# settings every hardened block shares; the block's own config.mk sets
# ADL_BLOCK, ADL_BLOCK_SHARED and the floorplan before including this file
ADL_BUILD ?= base
ADL_BLOCK_DIR := $(ADL_SYN_DIR)/blocks/$(ADL_BLOCK)
ADL_ROOT ?= $(abspath $(ADL_SYN_DIR)/..)

export PLATFORM = asap7
export DESIGN_NAME = $(ADL_BLOCK)
export DESIGN_NICKNAME = $(ADL_BLOCK)

ADL_LIST := $(shell sed -e 's|//.*||' $(ADL_ROOT)/rtl/adl_$(ADL_BUILD).f)
export VERILOG_FILES = $(addprefix $(ADL_ROOT)/,$(patsubst rtl/adl_clock_gate.sv,rtl/syn/adl_clock_gate.sv,$(filter-out rtl/sim/% +%,$(ADL_LIST))))

# a block whose logic depends on the configuration is built once per build,
# with the build's configuration in place of the module's default
ifeq ($(ADL_BLOCK_SHARED),0)
ifeq ($(ADL_BUILD),sig)
export VERILOG_TOP_PARAMS = Cfg adl_pkg::AdlSigCfg
endif
endif

# port budgets come from the whole design's synthesis (make synth)
export SDC_FILE = $(ADL_BLOCK_DIR)/constraints.sdc
export ADL_BLOCK_COMMON_SDC = $(ADL_SYN_DIR)/blocks/block.sdc
export ADL_BUDGET_SDC ?= $(ADL_ROOT)/build/syn/$(ADL_BUILD)/budget/$(ADL_BLOCK).sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# timing corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# SRAM macros from the platform
ADL_MACROS = fakeram_256x128 fakeram7_64x256
export ADDITIONAL_LEFS = $(foreach macro,$(ADL_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(ADL_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# M6 and up belong to the top, which routes across the blocks and connects
# their M5 power stripes
export PDN_TCL = $(ADL_SYN_DIR)/blocks/pdn.tcl
export MIN_ROUTING_LAYER = M2
export MAX_ROUTING_LAYER = M5
export IO_PLACER_H = M4
export IO_PLACER_V = M5

# placement is spread out, because a block routes on four layers and its
# ports are crowded along the edges
export PLACE_DENSITY ?= 0.50
export HOLD_SLACK_MARGIN ?= 20

# syn/timing.tcl reports the final figures, so the flow's own reports after
# each stage, which take minutes on every block, are left out
export SKIP_REPORT_METRICS = 1
