cay_route_level_bench.sv
cay_route_level_tb.sv
