rtl/asu_pkg.sv
rtl/asu_alu.sv
dv/unit/alu/tb_alu.sv
