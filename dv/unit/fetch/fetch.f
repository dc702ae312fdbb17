+incdir+../../../rtl
+incdir+.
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
../ecc/ecc_model_pkg.sv
fetch_if.sv
fetch_tb_pkg.sv
tb_sgi_fetch.sv
