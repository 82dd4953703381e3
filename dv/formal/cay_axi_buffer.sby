[options]
mode prove

[engines]
abc pdr

[script]
# Fail when an output of the buffer is not driven straight from a flop
read_slang -D SYNTHESIS -I . --top cay_axi_buffer cay_axi_buffer.sv
hierarchy -top cay_axi_buffer
proc
select -assert-none o:* %ci*:-$dff,$adff,$aldff,$dffsr t:* %i t:$buf %d
design -reset

read_slang -D FORMAL -D SYNTHESIS -I . --top cay_axi_buffer_props -G Width=34 cay_axi_buffer.sv cay_axi_buffer_props.sv
prep -top cay_axi_buffer_props

[files]
../../rtl/cay_assert.svh
../../rtl/cay_axi_buffer.sv
cay_queue_step.svh
cay_formal_reset.svh
cay_axi_buffer_props.sv
