+incdir+rtl
rtl/asu_pkg.sv
rtl/asu_ecc_pkg.sv
rtl/asu_fifo.sv
rtl/asu_onehot_index.sv
rtl/asu_rst_sync.sv
rtl/asu_ram_sp.sv
rtl/asu_ingress.sv
rtl/asu_priority_pick.sv
rtl/asu_onehot_mux.sv
rtl/asu_rr_pick.sv
rtl/asu_tracker_operand.sv
rtl/asu_tracker_lookup.sv
rtl/asu_tracker_check.sv
rtl/asu_tracker.sv
rtl/asu_own_age.sv
rtl/asu_own_release.sv
rtl/asu_own.sv
rtl/asu_alu.sv
rtl/asu_resp.sv
rtl/asu_csr_link.sv
rtl/asu_csr_domain.sv
rtl/asu_csr_obj.sv
rtl/asu_csr_ecc.sv
rtl/asu_csr.sv
rtl/asu_mon_filter.sv
rtl/asu_mon.sv
rtl/asu_dma_burst.sv
rtl/asu_dma_write.sv
rtl/asu_dma_read.sv
rtl/asu_dma.sv
rtl/asu_wait.sv
rtl/asu_ecc_enc.sv
rtl/asu_ecc_dec.sv
rtl/asu_sobj_arb.sv
rtl/asu_sobj_exec.sv
rtl/asu_sobj_decode.sv
rtl/asu_sobj_cont.sv
rtl/asu_sobj_check.sv
rtl/asu_sobj_completer.sv
rtl/asu_sobj_ram.sv
rtl/asu_sobj_read.sv
rtl/asu_sobj.sv
rtl/asu_link_entry.sv
rtl/asu_link_check.sv
rtl/asu_link.sv
rtl/asu_top.sv
