# one configuration for both builds, chosen by ADL_BUILD (base or sig)
ADL_BUILD ?= base
ADL_SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
ADL_ROOT ?= $(abspath $(ADL_SYN_DIR)/..)

export PLATFORM = asap7
export DESIGN_NAME = adl_l1
export DESIGN_NICKNAME = adl_l1_$(ADL_BUILD)
ADL_LAYOUT ?= 0

# synthesis takes the file list without the simulation models, and the
# clock gate from the cell-based wrapper
ADL_LIST := $(shell sed -e 's|//.*||' $(ADL_ROOT)/rtl/adl_$(ADL_BUILD).f)
export VERILOG_FILES = $(addprefix $(ADL_ROOT)/,$(patsubst rtl/adl_clock_gate.sv,rtl/syn/adl_clock_gate.sv,$(filter-out rtl/sim/% +%,$(ADL_LIST))))
export VERILOG_DEFINES = $(patsubst +define+%,-D %,$(filter +define+%,$(ADL_LIST)))
export SDC_FILE = $(ADL_SYN_DIR)/constraints.sdc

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

# floorplan and placement
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2

# hold is repaired with margin, because routing adds skew after the repair
export HOLD_SLACK_MARGIN ?= 20

# Layout of the top (ADL_LAYOUT=1) takes the hardened blocks as macros. The
# flow's BLOCKS setting would put every block under the top's own variant,
# so a block both builds share is hardened once by its own configuration
# (syn/blocks), and its abstract is read from there.
ifeq ($(ADL_LAYOUT),1)
include $(ADL_SYN_DIR)/blocks/partition.mk
export DESIGN_NICKNAME = adl_l1
ADL_BLOCK_RESULTS = $(ADL_ROOT)/build/pnr/results/$(PLATFORM)
ADL_BLOCK_VIEWS = $(foreach block,$(ADL_SHARED_BLOCKS),$(ADL_BLOCK_RESULTS)/$(block)/shared/$(block)) \
  $(foreach block,$(ADL_BUILD_BLOCKS) $(if $(filter sig,$(ADL_BUILD)),$(ADL_SIG_BLOCKS)),$(ADL_BLOCK_RESULTS)/$(block)/$(ADL_BUILD)/$(block))
export ADDITIONAL_LEFS += $(addsuffix .lef,$(ADL_BLOCK_VIEWS))
export WC_LIB_FILES += $(addsuffix _WC.lib,$(ADL_BLOCK_VIEWS))
export BC_LIB_FILES += $(addsuffix _BC.lib,$(ADL_BLOCK_VIEWS))
export ADDITIONAL_GDS = $(foreach view,$(ADL_BLOCK_VIEWS),$(dir $(view))6_final.gds)

# the blocks' modules are emptied before synthesis of the top
export ADL_HARD_MODULES = $(notdir $(ADL_BLOCK_VIEWS))
export SYNTH_CANONICALIZE_TCL = $(ADL_SYN_DIR)/blackbox.tcl

export PDN_TCL = $(PLATFORM_DIR)/openRoad/pdn/BLOCKS_grid_strategy.tcl
export CORE_UTILIZATION = 50
export MACRO_PLACE_HALO = 10 10
export SKIP_REPORT_METRICS = 1
endif
