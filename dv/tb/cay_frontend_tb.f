cay_frontend_tb.sv
