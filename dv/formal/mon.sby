[tasks]
alloc
domain
wake
once
timeout
cover
cover_deep

[options]
alloc: mode bmc
domain: mode bmc
wake: mode bmc
once: mode bmc
timeout: mode bmc
cover: mode cover
cover_deep: mode cover
alloc: depth 12
domain: depth 12
wake: depth 13
once: depth 12
timeout: depth 14
cover: depth 9
cover_deep: depth 10

[engines]
alloc: abc bmc3
domain: abc bmc3
wake: abc bmc3
once: abc bmc3
timeout: abc bmc3
cover: smtbmc bitwuzla
cover_deep: smtbmc bitwuzla

[script]
alloc: read_slang -DSYNTHESIS -DFORMAL -DASU_FORMAL_MON -DALLOC --top mon_formal -f files.f
domain: read_slang -DSYNTHESIS -DFORMAL -DASU_FORMAL_MON -DDOMAIN --top mon_formal -f files.f
wake: read_slang -DSYNTHESIS -DFORMAL -DASU_FORMAL_MON -DWAKE --top mon_formal -f files.f
once: read_slang -DSYNTHESIS -DFORMAL -DASU_FORMAL_MON -DONCE --top mon_formal -f files.f
timeout: read_slang -DSYNTHESIS -DFORMAL -DASU_FORMAL_MON -DTIMEOUT --top mon_formal -f files.f
cover: read_slang -DSYNTHESIS -DFORMAL -DASU_FORMAL_MON --top mon_formal -f files.f
cover_deep: read_slang -DSYNTHESIS -DFORMAL -DASU_FORMAL_MON -DDEEP_COVER --top mon_formal -f files.f
prep -top mon_formal

[files]
../../rtl/asu_pkg.sv
../../rtl/asu_assert.svh
../../rtl/asu_onehot_index.sv
../../rtl/asu_priority_pick.sv
../../rtl/asu_onehot_mux.sv
../../rtl/asu_rr_pick.sv
../../rtl/asu_mon_filter.sv
../../rtl/asu_mon.sv
mon_formal.sv

[file files.f]
asu_pkg.sv
asu_onehot_index.sv
asu_priority_pick.sv
asu_onehot_mux.sv
asu_rr_pick.sv
asu_mon_filter.sv
asu_mon.sv
mon_formal.sv
