[tasks]
count
retry
cover
domain
domain_cover

[options]
count: mode prove
count: depth 6
retry: mode bmc
retry: depth 9
cover: mode cover
cover: depth 10
domain: mode prove
domain: depth 6
domain_cover: mode cover
domain_cover: depth 6

[engines]
count: smtbmc bitwuzla
retry: abc bmc3
cover: smtbmc bitwuzla
domain: smtbmc bitwuzla
domain_cover: smtbmc bitwuzla

[script]
count: read_slang -DSYNTHESIS -DFORMAL -DCOUNT --top ingress_formal -f files.f
retry: read_slang -DSYNTHESIS -DFORMAL --top ingress_formal -f files.f
cover: read_slang -DSYNTHESIS -DFORMAL --top ingress_formal -f files.f
domain: read_slang -DSYNTHESIS -DFORMAL -DDOMAIN --top ingress_formal -f files.f
domain_cover: read_slang -DSYNTHESIS -DFORMAL -DDOMAIN --top ingress_formal -f files.f
prep -top ingress_formal

[files]
../../rtl/asu_pkg.sv
../../rtl/asu_assert.svh
../../rtl/asu_ingress.sv
ingress_formal.sv

[file files.f]
asu_pkg.sv
asu_ingress.sv
ingress_formal.sv
