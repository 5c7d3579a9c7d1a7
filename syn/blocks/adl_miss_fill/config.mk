ADL_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
ADL_BLOCK = adl_miss_fill
ADL_BLOCK_SHARED = 0

# about 5,600 port bits set the die size, not the cells
export CORE_UTILIZATION = 10

include $(ADL_SYN_DIR)/blocks/block.mk
