source $::env(ADL_BLOCK_COMMON_SDC)
