rtl/asu_pkg.sv
rtl/asu_ingress.sv
dv/unit/ingress/tb_ingress.sv
