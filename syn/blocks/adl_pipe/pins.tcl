# the clock enters mid-edge, near the root of its tree
set_io_pin_constraint -pin_names {clk_i} -region bottom:46-60
