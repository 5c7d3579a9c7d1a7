ADL_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
ADL_BLOCK = adl_miss_fill
ADL_BLOCK_SHARED = 0

# The 2,964 port pins, two tracks apart on M4 and M5, need a die edge of about
# 71 um, which 25% utilization gives. A larger die spreads the cells after the
# pins and lengthens the clock tree, whose delay the output budgets pay for.
export CORE_UTILIZATION = 25

# Ports are not buffered. A path from an input to an output has the logic
# delay that the whole-design synthesis gave it and no more, and two port
# buffers would take a third of it.
export DONT_BUFFER_PORTS = 1

# one clock buffer size gives a shallower tree than the flow's x24 choice
export CTS_BUF_LIST = BUFx12f_ASAP7_75t_R

include $(ADL_SYN_DIR)/blocks/block.mk
