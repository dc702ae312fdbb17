+incdir+../../../rtl
../../../rtl/sgi_fifo.sv
../../../rtl/sgi_rr_arb.sv
tb_sgi_fifo.sv
tb_sgi_rr_arb.sv
