ADL_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
ADL_BLOCK = adl_data
ADL_BLOCK_SHARED = 1

# the eight macros are placed by hand, in two rows with the logic between
# them and a channel for the pins of each facing pair
export DIE_AREA = 0 0 125.064 238.41
export CORE_AREA = 1.08 1.08 123.984 237.33
export MACRO_PLACEMENT_TCL = $(ADL_SYN_DIR)/blocks/adl_data/macros.tcl
export IO_CONSTRAINTS = $(ADL_SYN_DIR)/blocks/adl_data/io.tcl

# Ports go on the left and right edges only beside the band, because the
# macros close these edges above and below it. On the top and bottom edges
# they stay clear of the channels, which are full of macro pin wiring, and
# reach the band over the macros on M5.
export PLACE_PINS_ARGS = -exclude left:0-87 -exclude left:151-239 \
  -exclude right:0-87 -exclude right:151-239 \
  -exclude top:17-46 -exclude top:79-108 \
  -exclude bottom:17-46 -exclude bottom:79-108

# Ports are not buffered, as in the other blocks whose port paths pass a
# few gates. The resizer still buffers a port whose wire needs it.
export DONT_BUFFER_PORTS = 1

include $(ADL_SYN_DIR)/blocks/block.mk
