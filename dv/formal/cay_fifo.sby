[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS -I . --top cay_fifo_props -G Depth=4 -G Width=3 cay_fifo.sv cay_delay_line.sv cay_formal_count.sv cay_fifo_props.sv
prep -top cay_fifo_props

[files]
../../rtl/cay_assert.svh
../../rtl/cay_fifo.sv
../../rtl/cay_delay_line.sv
cay_formal_reset.svh
cay_formal_count.sv
cay_fifo_props.sv
