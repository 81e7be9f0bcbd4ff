rtl/asu_pkg.sv
rtl/asu_fifo.sv
rtl/asu_resp.sv
dv/unit/resp/tb_resp.sv
