rtl/asu_pkg.sv
rtl/asu_onehot_index.sv
rtl/asu_own_age.sv
rtl/asu_own_release.sv
rtl/asu_own.sv
dv/unit/own/tb_own_driver.sv
dv/unit/own/tb_own_home.sv
dv/unit/own/tb_own.sv
