+incdir+../../../rtl
../../../rtl/sgi_pkg.sv
../../../rtl/sgi_crc.sv
tb_sgi_crc.sv
