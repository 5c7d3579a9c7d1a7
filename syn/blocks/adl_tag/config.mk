ADL_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
ADL_BLOCK = adl_tag
ADL_BLOCK_SHARED = 1

export CORE_UTILIZATION = 40

include $(ADL_SYN_DIR)/blocks/block.mk
