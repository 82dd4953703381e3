+incdir+.
cay_acl_tb.vlt
cay_tb_pkg.sv
cay_acl_tb.sv
