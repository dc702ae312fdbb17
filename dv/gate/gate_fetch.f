+incdir+.
+incdir+../../rtl
../../rtl/sgi_pkg.sv
tb_sgi_fetch_gate.sv
