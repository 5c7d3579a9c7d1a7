ADL_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
ADL_BLOCK = adl_snoop
ADL_BLOCK_SHARED = 0

# about 3,700 port bits set the die size
export CORE_UTILIZATION = 22

include $(ADL_SYN_DIR)/blocks/block.mk
