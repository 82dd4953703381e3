+incdir+.
cay_tb_pkg.sv
cay_acl_tb.sv
