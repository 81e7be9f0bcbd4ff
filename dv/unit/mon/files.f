+incdir+dv/unit/mon
rtl/asu_pkg.sv
rtl/asu_onehot_index.sv
rtl/asu_tracker_pick.sv
rtl/asu_tracker_mux.sv
rtl/asu_tracker_select.sv
rtl/asu_mon_filter.sv
rtl/asu_mon.sv
dv/unit/mon/tb_mon.sv
