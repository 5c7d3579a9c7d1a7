ADL_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
ADL_BLOCK = adl_pipe
ADL_BLOCK_SHARED = 1

export CORE_UTILIZATION = 30

include $(ADL_SYN_DIR)/blocks/block.mk
