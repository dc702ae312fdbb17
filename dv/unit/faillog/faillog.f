+incdir+../../../rtl
+incdir+.
../../../rtl/sgi_pkg.sv
../../../rtl/sgi_fifo.sv
../../../rtl/sgi_rr_arb.sv
../../../rtl/sgi_faillog.sv
faillog_if.sv
faillog_tb_pkg.sv
tb_sgi_faillog.sv
