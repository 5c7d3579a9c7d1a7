ADL_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
ADL_BLOCK = adl_miss_wb
ADL_BLOCK_SHARED = 1

# The 3,100 port pins, two tracks apart on M4 and M5, need a die edge of about
# 75 um, which 31% utilization gives.
export CORE_UTILIZATION = 31

# Only inputs are buffered. The snoop's read id fans out to 512 output bits,
# and without a port buffer the resizer strings its buffers in a chain.
export BUFFER_PORTS_ARGS = -inputs

# one clock buffer size gives a shallower tree than the flow's x24 choice
export CTS_BUF_LIST = BUFx12f_ASAP7_75t_R

include $(ADL_SYN_DIR)/blocks/block.mk
