-F ../../rtl/sgi.f
+incdir+../unit/prpg
../sva/sgi_order_check.sv
+incdir+.
sgi_tb_if.sv
sgi_tb_pkg.sv
tb_sgi_top.sv
