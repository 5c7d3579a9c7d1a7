ADL_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
ADL_BLOCK = adl_data
ADL_BLOCK_SHARED = 1

# the eight macros are placed by hand, in two rows with the logic between
# them and a channel for the pins of each facing pair
export DIE_AREA = 0 0 125.064 219.24
export CORE_AREA = 1.08 1.08 123.984 218.16
export MACRO_PLACEMENT_TCL = $(ADL_SYN_DIR)/blocks/adl_data/macros.tcl

# ports on the left and right edges only beside the band, because the macros
# close the edges above and below it
export PLACE_PINS_ARGS = -exclude left:0-87 -exclude left:132-220 \
  -exclude right:0-87 -exclude right:132-220

include $(ADL_SYN_DIR)/blocks/block.mk
