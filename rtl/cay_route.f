+incdir+.
-y .
+libext+.sv
cay_route_pkg.sv
cay_route.sv
