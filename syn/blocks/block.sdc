# times in ps, loads in fF (ASAP7 library units); clk_period is set by the
# block's own SDC, where the flow reads it
create_clock -name clk -period $clk_period [get_ports clk_i]
if { [llength [get_ports -quiet clk_rw_i]] > 0 } {
  create_clock -name clk_rw -period $clk_period [get_ports clk_rw_i]
}

# Port budgets are taken against a virtual clock whose source latency is the
# expected insertion delay of a block's clock tree. The flop at the far end
# of a port path sits in another block and is clocked that late too, and a
# network latency on a virtual clock would be dropped once the clocks are
# propagated after CTS.
create_clock -name clk_io -period $clk_period
set_clock_latency -source 80 [get_clocks clk_io]

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

# every port first gets the chip's budget, then the budget derived from the
# whole design overrides it port by port
set_input_delay -clock clk_io -max 500 $data_inputs
set_output_delay -clock clk_io -max 500 $data_outputs
source $::env(ADL_BUDGET_SDC)

# bare clock-to-output of the far flop, and its 20 ps hold time
set_input_delay -clock clk_io -min 50 $data_inputs
set_output_delay -clock clk_io -min -20 $data_outputs

# The synchronized reset fans out from one flop at the top to every block,
# so the top keeps 1,000 ps to buffer it and the block the rest.
if { [llength [get_ports -quiet rst_ni]] > 0 } {
  set_input_delay -clock clk_io -max 1000 [get_ports rst_ni]
}

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 $data_outputs
