+incdir+.
cay_tb_pkg.sv
cay_host_tb.sv
