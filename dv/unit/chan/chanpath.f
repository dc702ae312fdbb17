+incdir+../../../rtl
+incdir+.
+incdir+../../tb
+incdir+../prpg
../../../rtl/sgi_pkg.sv
../../../rtl/sgi_fifo.sv
../../../rtl/sgi_crc.sv
../../../rtl/sgi_interp_extract.sv
../../../rtl/sgi_interp_out.sv
../../../rtl/sgi_lbist.sv
../../../rtl/sgi_interp_intake.sv
../../../rtl/sgi_interp_lead.sv
../../../rtl/sgi_interp_issue.sv
../../../rtl/sgi_interp.sv
../../../rtl/sgi_prpg.sv
../../../rtl/sgi_wport_poll.sv
../../../rtl/sgi_wport_intake.sv
../../../rtl/sgi_wport_seq.sv
../../../rtl/sgi_wport.sv
../../../rtl/sgi_capseq.sv
../../sva/sgi_order_check.sv
tb_sgi_chanpath.sv
