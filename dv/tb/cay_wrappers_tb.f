cay_sram_check_pkg.sv
cay_wrappers_sp_check.sv
cay_wrappers_1r1w_check.sv
cay_wrappers_fifo_check.sv
cay_wrappers_delay_check.sv
cay_wrappers_gate_check.sv
cay_wrappers_tb.sv
