-F ../../rtl/sgi.f
+incdir+.
sgi_tb_if.sv
sgi_tb_pkg.sv
tb_sgi_top.sv
