ADL_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
ADL_BLOCK = adl_miss_wb
ADL_BLOCK_SHARED = 1

export CORE_UTILIZATION = 35

include $(ADL_SYN_DIR)/blocks/block.mk
