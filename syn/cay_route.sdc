# Route lookup timing constraints

set clock_period 2222
set io_delay_max 444
set input_delay_min 50
set output_delay_min 0
set reset_delay_max 444
set reset_delay_min 50

create_clock -name clk_i -period $clock_period [get_ports clk_i]

# Reference clock pin of the port delays
# Every port of a unit, and of the block in its host, faces a register on the
# same balanced clock tree. The port delays are therefore counted from the
# clock as it arrives at one of this design's own flops, so that after clock
# tree synthesis the insertion delay is on both sides of every port path.
# Before clock tree synthesis that pin's latency is zero.
set reference_args {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {[string match */CLK [get_full_name $pin]]} {
    set reference_args [list -reference_pin $pin]
    break
  }
}

# Data ports
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk_i -max $io_delay_max {*}$reference_args $data_inputs
set_input_delay -clock clk_i -min $input_delay_min {*}$reference_args $data_inputs
set_output_delay -clock clk_i -max $io_delay_max {*}$reference_args [all_outputs]
set_output_delay -clock clk_i -min $output_delay_min {*}$reference_args [all_outputs]

# Reset release
# rst_ni is asserted asynchronously and released by the integrator's reset
# synchronizer on a rising edge of clk_i, so its release is timed like a data
# input. Recovery and removal are checked once the reset tree is built.
# These delays replace the data delays set above.
set reset_ports [get_ports -quiet rst_ni]
if {[llength $reset_ports] > 0} {
  set_input_delay -clock clk_i -max $reset_delay_max {*}$reference_args $reset_ports
  set_input_delay -clock clk_i -min $reset_delay_min {*}$reference_args $reset_ports
}
