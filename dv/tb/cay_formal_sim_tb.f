+incdir+../formal
../formal/cay_formal_count.sv
../formal/cay_formal_streak.sv
../formal/cay_fifo_props.sv
../formal/cay_frontend_props.sv
../formal/cay_engine_props.sv
../formal/cay_window_props.sv
../formal/cay_axi_buffer_props.sv
../formal/cay_formal_sim_tb.sv
