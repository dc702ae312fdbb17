+incdir+../../../rtl
../../../rtl/sgi_pkg.sv
../../../rtl/sgi_lbist.sv
tb_sgi_lbist.sv
