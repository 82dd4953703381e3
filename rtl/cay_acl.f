+incdir+.
-y .
+libext+.sv
cay_acl_pkg.sv
cay_acl.sv
