# one configuration for both builds, chosen by ADL_BUILD (base or sig)
ADL_BUILD ?= base
ADL_SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
ADL_ROOT ?= $(abspath $(ADL_SYN_DIR)/..)

export PLATFORM = asap7
export DESIGN_NAME = adl_l1
export DESIGN_NICKNAME = adl_l1_$(ADL_BUILD)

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
