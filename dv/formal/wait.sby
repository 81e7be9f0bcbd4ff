[tasks]
pool
wake
bound
parked
idle
domain
shipped
cover

[options]
~cover: mode bmc
cover: mode cover
pool: depth 15
wake: depth 14
bound: depth 16
parked: depth 12
idle: depth 13
domain: depth 14
shipped: depth 9
cover: depth 16

[engines]
~cover: abc bmc3
cover: smtbmc yices

[script]
pool: read_slang -DSYNTHESIS -DFORMAL -DASU_FORMAL_POOL -DPOOL --top wait_formal -f files.f
wake: read_slang -DSYNTHESIS -DFORMAL -DASU_FORMAL_POOL -DWAKE --top wait_formal -f files.f
bound: read_slang -DSYNTHESIS -DFORMAL -DASU_FORMAL_POOL -DBOUND --top wait_formal -f files.f
parked: read_slang -DSYNTHESIS -DFORMAL -DASU_FORMAL_POOL -DPARKED --top wait_formal -f files.f
idle: read_slang -DSYNTHESIS -DFORMAL -DASU_FORMAL_POOL -DIDLE --top wait_formal -f files.f
domain: read_slang -DSYNTHESIS -DFORMAL -DASU_FORMAL_POOL -DDOMAIN --top wait_formal -f files.f
shipped: read_slang -DSYNTHESIS -DFORMAL -DPOOL -DWAKE -DBOUND -DPARKED -DIDLE -DDOMAIN --top wait_formal -f files.f
cover: read_slang -DSYNTHESIS -DFORMAL -DASU_FORMAL_POOL -DDOMAIN --top wait_formal -f files.f
prep -top wait_formal
memory_map
opt_clean

[files]
../../rtl/asu_pkg.sv
../../rtl/asu_assert.svh
../../rtl/asu_fifo.sv
../../rtl/asu_wait.sv
wait_formal.sv

[file files.f]
asu_pkg.sv
asu_fifo.sv
asu_wait.sv
wait_formal.sv
