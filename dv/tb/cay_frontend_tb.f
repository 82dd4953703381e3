dv/tb/cay_frontend_tb.sv
