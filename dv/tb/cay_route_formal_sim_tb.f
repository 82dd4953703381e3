+incdir+../formal
../formal/cay_formal_count.sv
../formal/cay_formal_streak.sv
../formal/cay_route_window_props.sv
../formal/cay_route_engine_props.sv
../formal/cay_route_frontend_props.sv
../formal/cay_route_formal_sim_tb.sv
