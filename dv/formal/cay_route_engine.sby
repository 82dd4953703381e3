[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS -I . --top cay_route_engine_props cay_route_pkg.sv cay_clock_gate.sv cay_route_form_check.sv cay_route_engine.sv cay_formal_streak.sv cay_route_engine_props.sv
prep -top cay_route_engine_props
# Leave the form check result free, because its cone is the whole staged image
cutpoint cay_route_form_check*
flatten

[files]
../../rtl/cay_assert.svh
../../rtl/cay_route_pkg.sv
../../rtl/cay_clock_gate.sv
../../rtl/cay_route_form_check.sv
../../rtl/cay_route_engine.sv
cay_formal_reset.svh
cay_formal_streak.sv
cay_route_engine_props.sv
