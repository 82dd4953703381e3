[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS -I . --top cay_route_frontend_props cay_route_pkg.sv cay_clock_gate.sv cay_sram_array.sv cay_sram_sp.sv cay_delay_line.sv cay_route_slot_reg.sv cay_route_frontend.sv cay_formal_count.sv cay_route_frontend_props.sv
# Leave the VRF table read data free, because no property reads the stored entries. The
# cut names the read data wire, because read_slang flattens the design into one module.
cutpoint w:u_frontend.u_vrf_table.u_array.rdata_o
prep -top cay_route_frontend_props
flatten
formalff -declockgate

[files]
../../rtl/cay_assert.svh
../../rtl/cay_route_pkg.sv
../../rtl/cay_clock_gate.sv
../../rtl/cay_sram_array.sv
../../rtl/cay_sram_sp.sv
../../rtl/cay_delay_line.sv
../../rtl/cay_route_slot_reg.sv
../../rtl/cay_route_frontend.sv
cay_formal_reset.svh
cay_formal_count.sv
cay_route_frontend_props.sv
