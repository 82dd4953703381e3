cay_match_tb.sv
