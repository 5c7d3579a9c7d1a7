ADL_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
ADL_BLOCK = adl_pipe
ADL_BLOCK_SHARED = 1

export CORE_UTILIZATION = 30

# Several port pairs are joined by a single gate (room to load ready, load
# address to tag set) with under 100 ps between their budgets, which a buffer
# at each port would use up. The resizer still buffers ports that need it.
export DONT_BUFFER_PORTS ?= 1

# A clock pin placed at a corner left a long unbuffered wire to the root
# buffer, which added insertion delay and hold buffers on every input path.
export PRE_IO_PLACEMENT_TCL = $(ADL_SYN_DIR)/blocks/adl_pipe/pins.tcl

include $(ADL_SYN_DIR)/blocks/block.mk
