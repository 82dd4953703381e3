cay_engine_tb.sv
