rtl/asu_pkg.sv
rtl/asu_onehot_index.sv
rtl/asu_priority_pick.sv
rtl/asu_onehot_mux.sv
rtl/asu_rr_pick.sv
rtl/asu_tracker_operand.sv
rtl/asu_tracker_lookup.sv
rtl/asu_tracker_check.sv
rtl/asu_tracker.sv
dv/unit/tracker/tb_tracker_own.sv
dv/unit/tracker/tb_tracker_alu.sv
dv/unit/tracker/tb_tracker_scoreboard.sv
dv/unit/tracker/tb_tracker.sv
