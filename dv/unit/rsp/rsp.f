+incdir+../../../rtl
../../../rtl/sgi_pkg.sv
../../../rtl/sgi_misr.sv
../../../rtl/sgi_cmp.sv
tb_sgi_rsp.sv
