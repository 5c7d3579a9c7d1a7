# times in ps, loads in fF (ASAP7 library units)

# The flow takes the synthesis delay target from the first line of the form
# set clk_period <value>, so the period is set under exactly that name.
set clk_period 2500

create_clock -name clk -period $clk_period [get_ports clk_i]

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

# neighbours on the core and fabric side launch and capture on clk from
# flops, so each side gets a fifth of the period for clock-to-output and
# wire at the slow corner, and the minimum is a bare clock-to-output of
# about 50 ps with no wire
set_input_delay -clock clk -max 500 $data_inputs
set_input_delay -clock clk -min 50 $data_inputs

# the receiver's setup and wire take a fifth of the period; its hold time
# is taken as 20 ps, which the output must not race
set_output_delay -clock clk -max 500 $data_outputs
set_output_delay -clock clk -min -20 $data_outputs

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 $data_outputs

# rst_ni is asynchronous to clk and reaches only the clear pins of the
# reset synchronizer, which retimes its release before any other flop sees it
set_false_path -from [get_ports rst_ni]
