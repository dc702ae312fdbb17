+incdir+../../../rtl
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
tb_sgi_interp_crc.sv
