rtl/asu_pkg.sv
rtl/asu_csr_link.sv
rtl/asu_csr_domain.sv
rtl/asu_csr_obj.sv
rtl/asu_csr_ecc.sv
rtl/asu_csr.sv
dv/unit/csr/tb_csr.sv
dv/unit/csr/tb_csr_header.cpp
