# Cayuga-ACL timing constraints

set clock_period 2222
set io_delay_max 444
set input_delay_min 50
set output_delay_min 0
set reset_delay_max 444
set reset_delay_min 50

create_clock -name clk_i -period $clock_period [get_ports clk_i]

# Data ports
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk_i -max $io_delay_max $data_inputs
set_input_delay -clock clk_i -min $input_delay_min $data_inputs
set_output_delay -clock clk_i -max $io_delay_max [all_outputs]
set_output_delay -clock clk_i -min $output_delay_min [all_outputs]

# Reset release
# rst_ni is asserted asynchronously and released by the integrator's reset
# synchronizer on a rising edge of clk_i, so its release is timed like a data
# input. Recovery and removal are checked once the reset tree is built.
# These delays replace the data delays set above.
set reset_ports [get_ports -quiet rst_ni]
if {[llength $reset_ports] > 0} {
  set_input_delay -clock clk_i -max $reset_delay_max $reset_ports
  set_input_delay -clock clk_i -min $reset_delay_min $reset_ports
}
