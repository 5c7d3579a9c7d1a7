ADL_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
ADL_BLOCK = adl_data
ADL_BLOCK_SHARED = 1

export CORE_UTILIZATION = 45

include $(ADL_SYN_DIR)/blocks/block.mk
