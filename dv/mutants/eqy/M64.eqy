# M64 runs the loop over the unused cap fields one pass past the last domain

# The extra pass selects element NumDomains of the caps and of the lint sink,
# which slang rejects unless the out-of-bounds error is lowered to a warning.
# The submodules are the same files on both sides, so we keep them as black
# boxes and their inputs are still compared. Their own submodules are read
# as well, because slang needs every definition below a black box.
[gold]
read_slang -Wno-error=index-oob -DSYNTHESIS -I ../rtl --top asu_sobj --blackboxed-module asu_sobj_arb --blackboxed-module asu_sobj_ram --blackboxed-module asu_sobj_read --blackboxed-module asu_sobj_exec --blackboxed-module asu_wait --blackboxed-module asu_sobj_completer --blackboxed-module asu_sobj_cont ../rtl/asu_pkg.sv ../rtl/asu_ecc_pkg.sv ../rtl/asu_sobj_arb.sv ../rtl/asu_sobj_ram.sv ../rtl/asu_sobj_read.sv ../rtl/asu_sobj_exec.sv ../rtl/asu_wait.sv ../rtl/asu_sobj_completer.sv ../rtl/asu_sobj_cont.sv ../rtl/asu_sobj_decode.sv ../rtl/asu_ecc_enc.sv ../rtl/asu_ecc_dec.sv ../rtl/asu_ram_sp.sv ../dv/models/fakeram_256x128.sv ../rtl/asu_fifo.sv ../rtl/asu_onehot_index.sv gold.sv
prep -top asu_sobj

[gate]
read_slang -Wno-error=index-oob -DSYNTHESIS -I ../rtl --top asu_sobj --blackboxed-module asu_sobj_arb --blackboxed-module asu_sobj_ram --blackboxed-module asu_sobj_read --blackboxed-module asu_sobj_exec --blackboxed-module asu_wait --blackboxed-module asu_sobj_completer --blackboxed-module asu_sobj_cont ../rtl/asu_pkg.sv ../rtl/asu_ecc_pkg.sv ../rtl/asu_sobj_arb.sv ../rtl/asu_sobj_ram.sv ../rtl/asu_sobj_read.sv ../rtl/asu_sobj_exec.sv ../rtl/asu_wait.sv ../rtl/asu_sobj_completer.sv ../rtl/asu_sobj_cont.sv ../rtl/asu_sobj_decode.sv ../rtl/asu_ecc_enc.sv ../rtl/asu_ecc_dec.sv ../rtl/asu_ram_sp.sv ../dv/models/fakeram_256x128.sv ../rtl/asu_fifo.sv ../rtl/asu_onehot_index.sv gate.sv
prep -top asu_sobj

[strategy sat]
use sat
depth 1
