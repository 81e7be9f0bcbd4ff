[tasks]
order
flow
shipped
cover

[options]
order: mode bmc
order: depth 10
flow: mode prove
flow: depth 1
shipped: mode bmc
shipped: depth 9
cover: mode cover
cover: depth 10

[engines]
order: abc bmc3
flow: smtbmc bitwuzla
shipped: abc bmc3
cover: smtbmc yices

[script]
order: read_slang -DSYNTHESIS -DFORMAL -DCHECK_ORDER --top resp_formal -f files.f
flow: read_slang -DSYNTHESIS -DFORMAL -DCHECK_FLOW -DINVARIANTS --top resp_formal -f files.f
shipped: read_slang -DSYNTHESIS -DFORMAL -DCHECK_ORDER -DCHECK_FLOW -G AluDepth=12 --top resp_formal -f files.f
cover: read_slang -DSYNTHESIS -DFORMAL --top resp_formal -f files.f
prep -top resp_formal

[files]
../../rtl/asu_pkg.sv
../../rtl/asu_assert.svh
../../rtl/asu_fifo.sv
../../rtl/asu_resp.sv
resp_formal.sv

[file files.f]
asu_pkg.sv
asu_fifo.sv
asu_resp.sv
resp_formal.sv
