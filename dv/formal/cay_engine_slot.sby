[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -I . --top cay_engine_props -G TrieWords=4 -G TrieResults=8 -G EpochChecks=0 cay_acl_pkg.sv cay_clock_gate.sv cay_slot_reg.sv cay_update_engine.sv cay_delay_line.sv cay_formal_count.sv cay_formal_streak.sv cay_engine_props.sv
prep -top cay_engine_props
flatten
formalff -declockgate

[files]
../../rtl/cay_assert.svh
../../rtl/cay_acl_pkg.sv
../../rtl/cay_clock_gate.sv
../../rtl/cay_slot_reg.sv
../../rtl/cay_update_engine.sv
../../rtl/cay_delay_line.sv
cay_formal_reset.svh
cay_formal_count.sv
cay_formal_streak.sv
cay_engine_props.sv
