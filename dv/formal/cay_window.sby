[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS -I . --top cay_window_props cay_acl_pkg.sv cay_fifo.sv cay_reg_window.sv cay_window_props.sv
prep -top cay_window_props

[files]
../../rtl/cay_assert.svh
../../rtl/cay_acl_pkg.sv
../../rtl/cay_fifo.sv
../../rtl/cay_reg_window.sv
cay_window_props.sv
