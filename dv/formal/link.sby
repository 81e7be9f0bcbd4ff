[tasks]
ready
once
release
epoch
shipped
cover

[options]
ready: mode prove
once: mode prove
release: mode prove
epoch: mode prove
shipped: mode prove
shipped: depth 2
cover: mode cover
cover: depth 12

[engines]
ready: abc pdr
once: abc pdr
release: abc pdr
epoch: abc pdr
shipped: smtbmc bitwuzla
cover: smtbmc yices

[script]
ready: read_slang -DSYNTHESIS -DFORMAL -DCHECK_READY --top link_formal -f files.f
once: read_slang -DSYNTHESIS -DFORMAL -DCHECK_ONCE --top link_formal -f files.f
release: read_slang -DSYNTHESIS -DFORMAL -DCHECK_RELEASE --top link_formal -f files.f
epoch: read_slang -DSYNTHESIS -DFORMAL -DCHECK_EPOCH --top link_formal -f files.f
shipped: read_slang -DSYNTHESIS -DFORMAL -DCHECK_READY -DCHECK_RELEASE -DCHECK_EPOCH -DCHECK_ONCE -G NumEntries=16 --top link_formal -f files.f
cover: read_slang -DSYNTHESIS -DFORMAL -DCOVER --top link_formal -f files.f
prep -top link_formal

[files]
../../rtl/asu_pkg.sv
../../rtl/asu_assert.svh
../../rtl/asu_priority_pick.sv
../../rtl/asu_rr_pick.sv
../../rtl/asu_link_entry.sv
../../rtl/asu_link.sv
link_formal.sv

[file files.f]
asu_pkg.sv
asu_priority_pick.sv
asu_rr_pick.sv
asu_link_entry.sv
asu_link.sv
link_formal.sv
