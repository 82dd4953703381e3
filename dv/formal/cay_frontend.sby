[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS -I . --top cay_frontend_props cay_acl_pkg.sv cay_clock_gate.sv cay_slot_reg.sv cay_delay_line.sv cay_key_frontend.sv cay_formal_count.sv cay_formal_streak.sv cay_frontend_props.sv
prep -top cay_frontend_props
flatten
formalff -declockgate

[files]
../../rtl/cay_assert.svh
../../rtl/cay_acl_pkg.sv
../../rtl/cay_clock_gate.sv
../../rtl/cay_slot_reg.sv
../../rtl/cay_delay_line.sv
../../rtl/cay_key_frontend.sv
cay_formal_reset.svh
cay_formal_count.sv
cay_formal_streak.sv
cay_frontend_props.sv
