+incdir+dv/unit/mon
rtl/asu_pkg.sv
rtl/asu_onehot_index.sv
rtl/asu_priority_pick.sv
rtl/asu_onehot_mux.sv
rtl/asu_rr_pick.sv
rtl/asu_mon_filter.sv
rtl/asu_mon.sv
dv/unit/mon/tb_mon.sv
