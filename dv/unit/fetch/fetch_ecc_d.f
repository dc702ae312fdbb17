+incdir+../../../rtl
../../../rtl/sgi_pkg.sv
../../../rtl/sgi_fifo.sv
../../../rtl/sgi_rr_arb.sv
../../../rtl/sgi_ram_1rw.sv
../../../rtl/sgi_ecc_enc.sv
../../../rtl/sgi_ecc_dec.sv
../../../rtl/sgi_axi_rd.sv
../../../rtl/sgi_prefetch_bank.sv
../../../rtl/sgi_prefetch_chan.sv
../../../rtl/sgi_prefetch.sv
../../../rtl/sgi_fetch.sv
tb_fetch_ecc_d.sv
