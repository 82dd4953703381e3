[options]
mode prove

[engines]
abc pdr

[script]
# Fail when any AXI input reaches an output of the window without passing a flop
read_slang -D SYNTHESIS -I . --top cay_reg_window cay_acl_pkg.sv cay_fifo.sv cay_axi_buffer.sv cay_reg_window.sv
hierarchy -top cay_reg_window
proc
flatten
select -assert-none i:s_axi_* %co*:-$dff,$adff,$aldff,$dffsr o:* %i
design -reset

read_slang -D FORMAL -D SYNTHESIS -I . --top cay_window_props cay_acl_pkg.sv cay_fifo.sv cay_axi_buffer.sv cay_reg_window.sv cay_window_props.sv
prep -top cay_window_props

[files]
../../rtl/cay_assert.svh
../../rtl/cay_acl_pkg.sv
../../rtl/cay_fifo.sv
../../rtl/cay_axi_buffer.sv
../../rtl/cay_reg_window.sv
cay_window_props.sv
