ADL_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
ADL_BLOCK = adl_tag
ADL_BLOCK_SHARED = 1

# The state array and its read ports need more wiring than M2 to M5 give at
# the density of the other blocks, so this block is spread wider.
export CORE_UTILIZATION = 26
export PLACE_DENSITY = 0.32

# tag macros at the left edge, with no ports behind them
export MACRO_PLACEMENT_TCL = $(ADL_SYN_DIR)/blocks/adl_tag/macros.tcl
export PLACE_PINS_ARGS = -exclude left:*

# Port buffers are left out, because most port paths cross the block within
# the cycle and the two buffers cost about 100 ps on each.
export DONT_BUFFER_PORTS = 1

include $(ADL_SYN_DIR)/blocks/block.mk
