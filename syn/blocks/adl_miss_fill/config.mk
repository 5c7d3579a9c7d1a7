ADL_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
ADL_BLOCK = adl_miss_fill
ADL_BLOCK_SHARED = 0

export CORE_UTILIZATION = 25

include $(ADL_SYN_DIR)/blocks/block.mk
