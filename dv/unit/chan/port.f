+incdir+../../../rtl
+incdir+.
+incdir+../prpg
../../../rtl/sgi_pkg.sv
../../../rtl/sgi_prpg.sv
../../../rtl/sgi_wport_poll.sv
../../../rtl/sgi_wport_intake.sv
../../../rtl/sgi_wport_seq.sv
../../../rtl/sgi_wport.sv
../../../rtl/sgi_capseq.sv
../../sva/sgi_order_check.sv
tb_sgi_port.sv
