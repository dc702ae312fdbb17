+incdir+.
+incdir+../../rtl
../../rtl/sgi_pkg.sv
tb_sgi_chan_gate.sv
