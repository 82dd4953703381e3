+incdir+.
cay_route_tb.vlt
cay_route_tb_pkg.sv
cay_route_tb.sv
