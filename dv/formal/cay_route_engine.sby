[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS -I . --top cay_route_engine_props cay_route_pkg.sv cay_clock_gate.sv cay_route_form_check.sv cay_route_engine.sv cay_formal_streak.sv cay_route_engine_props.sv
prep -top cay_route_engine_props
# Leave the form check results free, because their cone is the whole staged image. The
# cut names the result wires, because read_slang flattens the design into one module.
cutpoint w:u_engine.u_upper_check.ok_o w:u_engine.u_route_check.ok_o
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
