set clk_period 2500
source $::env(ADL_BLOCK_COMMON_SDC)
