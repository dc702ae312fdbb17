+incdir+../../../rtl
+incdir+.
../../../rtl/sgi_pkg.sv
../../../rtl/sgi_regs_chan.sv
../../../rtl/sgi_regs.sv
tb_sgi_regs.sv
