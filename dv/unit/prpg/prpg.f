+incdir+../../../rtl
+incdir+.
../../../rtl/sgi_pkg.sv
../../../rtl/sgi_prpg.sv
tb_sgi_prpg.sv
