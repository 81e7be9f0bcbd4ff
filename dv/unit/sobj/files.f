+incdir+dv/unit/sobj
rtl/asu_pkg.sv
rtl/asu_ecc_pkg.sv
rtl/asu_fifo.sv
rtl/asu_onehot_index.sv
rtl/asu_ram_sp.sv
dv/models/fakeram_256x128.sv
rtl/asu_wait.sv
rtl/asu_ecc_enc.sv
rtl/asu_ecc_dec.sv
rtl/asu_sobj_arb.sv
rtl/asu_sobj_exec.sv
rtl/asu_sobj_decode.sv
rtl/asu_sobj_cont.sv
rtl/asu_sobj_completer.sv
rtl/asu_sobj_check.sv
rtl/asu_sobj_ram.sv
rtl/asu_sobj_read.sv
rtl/asu_sobj.sv
dv/unit/sobj/tb_sobj.sv
