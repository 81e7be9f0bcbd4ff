[tasks]
clean
single
data_data
data_check
check_check

[options]
mode prove

[engines]
abc pdr

[script]
clean: read_slang -DSYNTHESIS -DFORMAL --top ecc_formal -f files.f
single: read_slang -DSYNTHESIS -DFORMAL -DSINGLE --top ecc_formal -f files.f
data_data: read_slang -DSYNTHESIS -DFORMAL -DDOUBLE -DDATA_DATA --top ecc_formal -f files.f
data_check: read_slang -DSYNTHESIS -DFORMAL -DDOUBLE -DDATA_CHECK --top ecc_formal -f files.f
check_check: read_slang -DSYNTHESIS -DFORMAL -DDOUBLE -DCHECK_CHECK --top ecc_formal -f files.f
prep -top ecc_formal

[files]
../../rtl/asu_pkg.sv
../../rtl/asu_ecc_pkg.sv
../../rtl/asu_ecc_enc.sv
../../rtl/asu_ecc_dec.sv
ecc_formal.sv

[file files.f]
asu_pkg.sv
asu_ecc_pkg.sv
asu_ecc_enc.sv
asu_ecc_dec.sv
ecc_formal.sv
