[options]
mode prove

[engines]
abc pdr

[script]
# Fail when any AXI input reaches an output of the window without passing a flop
read_slang -D SYNTHESIS -I . --top cay_route_window cay_route_pkg.sv cay_fifo.sv cay_axi_buffer.sv cay_route_window.sv
hierarchy -top cay_route_window
proc
flatten
select -assert-none i:s_axi_* %co*:-$dff,$adff,$aldff,$dffsr o:* %i
# Fail when an AXI output is not driven straight from a flop
select -assert-none o:s_axi_* %ci*:-$dff,$adff,$aldff,$dffsr t:* %i t:$buf %d
design -reset

read_slang -D FORMAL -D SYNTHESIS -I . --top cay_route_window_props cay_route_pkg.sv cay_fifo.sv cay_axi_buffer.sv cay_route_window.sv cay_route_window_props.sv
prep -top cay_route_window_props

[files]
../../rtl/cay_assert.svh
../../rtl/cay_route_pkg.sv
../../rtl/cay_fifo.sv
../../rtl/cay_axi_buffer.sv
../../rtl/cay_route_window.sv
cay_queue_step.svh
cay_formal_reset.svh
cay_route_window_props.sv
