+incdir+.
+define+SGI_GATE
+define+SGI_SMALL
+incdir+../../rtl
+incdir+../tb
../../rtl/sgi_pkg.sv
../tb/sgi_tb_if.sv
../tb/sgi_tb_pkg.sv
../tb/tb_sgi_top.sv
tb_sgi_gate.sv
