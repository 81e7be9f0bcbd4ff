# M26 runs the hash write loop one pass past the last overflow slot

# The submodules are the same files on both sides, so we keep them as black
# boxes and their inputs are still compared. Elaborated, they add some 5,000
# partitions, most of them filter bits, and fifteen minutes of proof.
[gold]
read_slang -DSYNTHESIS -I ../rtl --top asu_mon --blackboxed-module asu_priority_pick --blackboxed-module asu_onehot_mux --blackboxed-module asu_rr_pick --blackboxed-module asu_mon_filter --blackboxed-module asu_onehot_index ../rtl/asu_pkg.sv ../rtl/asu_priority_pick.sv ../rtl/asu_onehot_mux.sv ../rtl/asu_rr_pick.sv ../rtl/asu_mon_filter.sv ../rtl/asu_onehot_index.sv gold.sv
prep -top asu_mon

[gate]
read_slang -DSYNTHESIS -I ../rtl --top asu_mon --blackboxed-module asu_priority_pick --blackboxed-module asu_onehot_mux --blackboxed-module asu_rr_pick --blackboxed-module asu_mon_filter --blackboxed-module asu_onehot_index ../rtl/asu_pkg.sv ../rtl/asu_priority_pick.sv ../rtl/asu_onehot_mux.sv ../rtl/asu_rr_pick.sv ../rtl/asu_mon_filter.sv ../rtl/asu_onehot_index.sv gate.sv
prep -top asu_mon

[strategy sat]
use sat
depth 1
