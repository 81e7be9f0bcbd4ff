# M38 runs the destination loop one pass past the last cluster

[gold]
read_slang -DSYNTHESIS -I ../rtl --top asu_link_entry ../rtl/asu_pkg.sv gold.sv
prep -top asu_link_entry

[gate]
read_slang -DSYNTHESIS -I ../rtl --top asu_link_entry ../rtl/asu_pkg.sv gate.sv
prep -top asu_link_entry

[strategy sat]
use sat
depth 1
