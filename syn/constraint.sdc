# 327.68 MHz, times in ps as ASAP7 expects
set clock_period 3052
create_clock -name clk -period $clock_period [get_ports clk]

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set data_inputs [lsearch -inline -all -not -exact $data_inputs [get_ports rst_n]]

# Port budgets: 30 % of the cycle outside the block at most, 50 ps hold
set_input_delay  -clock clk -max 900 $data_inputs
set_input_delay  -clock clk -min 50  $data_inputs
set_output_delay -clock clk -max 900 [all_outputs]
set_output_delay -clock clk -min 50  [all_outputs]

# The reset tree is built after placement, so before it the reset is not timed
set_false_path -from [get_ports rst_n]
