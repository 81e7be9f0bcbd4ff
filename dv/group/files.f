-f rtl/asu_top.f
dv/models/fakeram_256x128.sv
+incdir+dv/tb
+incdir+dv/group
dv/tb/tb_pkg.sv
dv/tb/tb_req_arbiter.sv
dv/tb/tb_home.sv
dv/tb/tb_apb_master.sv
dv/group/tb_group_pkg.sv
dv/group/tb_group_core.sv
dv/group/tb_group_dma.sv
dv/group/tb_group_fabric.sv
dv/group/tb_group_cluster.sv
dv/group/tb_group.sv
