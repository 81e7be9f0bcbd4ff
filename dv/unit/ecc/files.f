rtl/asu_pkg.sv
rtl/asu_ecc_pkg.sv
rtl/asu_ecc_enc.sv
rtl/asu_ecc_dec.sv
dv/unit/ecc/tb_ecc.sv
