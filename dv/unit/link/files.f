+incdir+dv/unit/link
rtl/asu_pkg.sv
rtl/asu_priority_pick.sv
rtl/asu_rr_pick.sv
rtl/asu_link_entry.sv
rtl/asu_link_check.sv
rtl/asu_link.sv
dv/unit/link/tb_link.sv
