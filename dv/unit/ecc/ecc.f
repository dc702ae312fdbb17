+incdir+../../../rtl
../../../rtl/sgi_pkg.sv
../../../rtl/sgi_ecc_enc.sv
../../../rtl/sgi_ecc_dec.sv
ecc_model_pkg.sv
tb_sgi_ecc.sv
