# the clock enters at the middle of the left edge, nearest the root of its tree
set_io_pin_constraint -pin_names {clk_i} -region left:45-52

# the S0 tag lookup passes through the block unregistered, so each output
# sits beside the input that drives it
set_io_pin_constraint -group -order -pin_names {snp_valid_i snp_tag_req_o \
  snp_i[0] snp_tag_set_o[0] snp_i[1] snp_tag_set_o[1] snp_i[2] snp_tag_set_o[2] \
  snp_i[3] snp_tag_set_o[3] snp_i[4] snp_tag_set_o[4] snp_i[5] snp_tag_set_o[5]}
