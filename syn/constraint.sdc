# Timing constraints of bvr_top, ASAP7 units (ps)

set clk_name clk
set clk_port_name clk_i
set clk_period 2604

create_clock -name $clk_name -period $clk_period [get_ports $clk_port_name]

# Board budgets around the block
set input_delay_max 520
set input_delay_min 100
set output_delay_max 520
set output_delay_min -50

set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_delay_max -clock $clk_name $data_inputs
set_input_delay -min $input_delay_min -clock $clk_name $data_inputs
set_output_delay -max $output_delay_max -clock $clk_name [all_outputs]
set_output_delay -min $output_delay_min -clock $clk_name [all_outputs]

# The rst_ni pin asserts asynchronously and its release is re-timed by the reset
# synchronizer, so no path from it is timed. The synchronizer's output keeps its
# recovery and removal checks.
set_false_path -from [get_ports rst_ni]
