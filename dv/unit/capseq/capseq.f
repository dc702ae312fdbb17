+incdir+../../../rtl
../../../rtl/sgi_pkg.sv
../../../rtl/sgi_capseq.sv
tb_sgi_capseq.sv
