[tasks]
order
chain
bound
select
wait
cover
domain

[options]
order: mode bmc
order: depth 14
chain: mode bmc
chain: depth 16
bound: mode prove
select: mode prove
wait: mode cover
wait: depth 34
cover: mode cover
cover: depth 14
domain: mode prove
domain: depth 10

[engines]
order: smtbmc bitwuzla
chain: abc bmc3
bound: abc pdr
select: abc pdr
wait: smtbmc bitwuzla
cover: smtbmc bitwuzla
domain: smtbmc bitwuzla

[script]
order: read_slang -DSYNTHESIS -DFORMAL -DASU_FORMAL_TRACKER -DORDER --top tracker_formal -f files.f
chain: read_slang -DSYNTHESIS -DFORMAL -DASU_FORMAL_TRACKER -DCHAIN --top tracker_formal -f files.f
bound: read_slang -DSYNTHESIS -DFORMAL -DASU_FORMAL_TRACKER -DMANY_LINES -DBOUND --top tracker_formal -f files.f
select: read_slang -DSYNTHESIS -DFORMAL -DSELECT --top tracker_formal -f files.f
wait: read_slang -DSYNTHESIS -DFORMAL -DSELECT --top tracker_formal -f files.f
cover: read_slang -DSYNTHESIS -DFORMAL -DASU_FORMAL_TRACKER -DMANY_LINES --top tracker_formal -f files.f
domain: read_slang -DSYNTHESIS -DFORMAL -DASU_FORMAL_TRACKER -DDOMAIN --top tracker_formal -f files.f
prep -top tracker_formal

[files]
../../rtl/asu_pkg.sv
../../rtl/asu_assert.svh
../../rtl/asu_onehot_index.sv
../../rtl/asu_priority_pick.sv
../../rtl/asu_onehot_mux.sv
../../rtl/asu_rr_pick.sv
../../rtl/asu_tracker_operand.sv
../../rtl/asu_tracker_lookup.sv
../../rtl/asu_tracker_check.sv
../../rtl/asu_tracker.sv
tracker_formal.sv

[file files.f]
asu_pkg.sv
asu_onehot_index.sv
asu_priority_pick.sv
asu_onehot_mux.sv
asu_rr_pick.sv
asu_tracker_operand.sv
asu_tracker_lookup.sv
asu_tracker_check.sv
asu_tracker.sv
tracker_formal.sv
