# M68 runs the room loop one pass past the last domain

# The extra pass selects element NumDomains of the caps, the use counts and
# the room output, which slang rejects unless the out-of-bounds error is
# lowered to a warning. Its write to the room output is dropped.
[gold]
read_slang -Wno-error=index-oob -DSYNTHESIS -I ../rtl --top asu_wait ../rtl/asu_pkg.sv ../rtl/asu_fifo.sv gold.sv
prep -top asu_wait

[gate]
read_slang -Wno-error=index-oob -DSYNTHESIS -I ../rtl --top asu_wait ../rtl/asu_pkg.sv ../rtl/asu_fifo.sv gate.sv
prep -top asu_wait

[strategy sat]
use sat
depth 1
