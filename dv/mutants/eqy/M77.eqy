# M77 runs the loop of each check bit's XOR tree one pass past the last data bit

# The extra pass selects data bit DataWidth and column DataWidth of the check
# matrix, neither of which exists, and its write to the covered vector is
# dropped. Slang rejects these selects unless the out-of-bounds error is
# lowered to a warning.
[gold]
read_slang -Wno-error=index-oob -DSYNTHESIS -I ../rtl --top asu_ecc_enc ../rtl/asu_pkg.sv ../rtl/asu_ecc_pkg.sv gold.sv
prep -top asu_ecc_enc

[gate]
read_slang -Wno-error=index-oob -DSYNTHESIS -I ../rtl --top asu_ecc_enc ../rtl/asu_pkg.sv ../rtl/asu_ecc_pkg.sv gate.sv
prep -top asu_ecc_enc

[strategy sat]
use sat
depth 1
