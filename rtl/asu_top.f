+incdir+rtl
rtl/asu_pkg.sv
rtl/asu_fifo.sv
rtl/asu_rst_sync.sv
rtl/asu_ram_sp.sv
rtl/asu_ingress.sv
rtl/asu_tracker_pick.sv
rtl/asu_tracker_mux.sv
rtl/asu_tracker_select.sv
rtl/asu_tracker.sv
rtl/asu_own_age.sv
rtl/asu_own_release.sv
rtl/asu_own.sv
rtl/asu_alu.sv
rtl/asu_resp.sv
rtl/asu_csr.sv
rtl/asu_top.sv
