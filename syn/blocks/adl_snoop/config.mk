ADL_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
ADL_BLOCK = adl_snoop
ADL_BLOCK_SHARED = 0

# about 3,700 port bits set the die size
export CORE_UTILIZATION = 22

# Ports are left unbuffered, because several outputs follow an input through
# a few gates in the same cycle, and a port buffer on each side costs about
# 55 ps, more than some of these paths have in their budgets.
export DONT_BUFFER_PORTS = 1
export IO_CONSTRAINTS = $(ADL_SYN_DIR)/blocks/adl_snoop/io.tcl

# early clock for the flops of the outputs read at the start of the cycle
export POST_CTS_TCL = $(ADL_SYN_DIR)/blocks/adl_snoop/cts.tcl

include $(ADL_SYN_DIR)/blocks/block.mk
