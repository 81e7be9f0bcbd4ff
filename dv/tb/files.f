-f rtl/asu_top.f
dv/models/fakeram_256x128.sv
+incdir+dv/tb
dv/tb/tb_pkg.sv
dv/tb/tb_core.sv
dv/tb/tb_req_arbiter.sv
dv/tb/tb_home.sv
dv/tb/tb_apb_master.sv
dv/tb/tb_axi_master.sv
dv/tb/tb_link.sv
dv/tb/tb_top.sv
