ADL_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
ADL_BLOCK = adl_miss_wb
ADL_BLOCK_SHARED = 1

# about 3,100 port bits set the die size
export CORE_UTILIZATION = 28

include $(ADL_SYN_DIR)/blocks/block.mk
