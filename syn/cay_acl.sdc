# Cayuga-ACL timing constraints

set clock_period 2222
set io_delay_max 444
set input_delay_min 50
set output_delay_min 0

create_clock -name clk_i -period $clock_period [get_ports clk_i]

set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk_i -max $io_delay_max $data_inputs
set_input_delay -clock clk_i -min $input_delay_min $data_inputs
set_output_delay -clock clk_i -max $io_delay_max [all_outputs]
set_output_delay -clock clk_i -min $output_delay_min [all_outputs]

# The integrator asserts rst_ni asynchronously and releases it from its own
# reset synchronizer. The release is timed at the integration level once the
# reset tree is built, so the port is left out here.
set_false_path -from [get_ports rst_ni]
