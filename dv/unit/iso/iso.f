+incdir+../../../rtl
../../../rtl/sgi_pkg.sv
../../../rtl/sgi_iso.sv
tb_sgi_iso.sv
