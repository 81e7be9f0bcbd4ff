[tasks]
count proof
order proof
atomic proof
ports proof
kept proof
ring proof
domain proof
cover reach
kept_cover reach
ring_cover reach
domain_cover reach

[options]
proof: mode bmc
reach: mode cover
count: depth 15
order: depth 18
atomic: depth 15
ports: depth 16
kept: depth 20
ring: depth 17
domain: depth 20
cover: depth 18
kept_cover: depth 16
ring_cover: depth 17
domain_cover: depth 16

[engines]
proof: smtbmc bitwuzla
reach: smtbmc yices

[script]
count: read_slang -DSYNTHESIS -DFORMAL -DASU_FORMAL_POOL -DASU_FORMAL_SOBJ -DSTREAK -DCOUNT --top sobj_formal -f files.f
order: read_slang -DSYNTHESIS -DFORMAL -DASU_FORMAL_POOL -DASU_FORMAL_SOBJ -DSTREAK -DORDER --top sobj_formal -f files.f
atomic: read_slang -DSYNTHESIS -DFORMAL -DASU_FORMAL_POOL -DASU_FORMAL_SOBJ -DSTREAK -DATOMIC --top sobj_formal -f files.f
ports: read_slang -DSYNTHESIS -DFORMAL -DASU_FORMAL_POOL -DASU_FORMAL_SOBJ -DPORTS --top sobj_formal -f files.f
kept: read_slang -DSYNTHESIS -DFORMAL -DASU_FORMAL_POOL -DASU_FORMAL_SOBJ -DSTREAK -DKEPT --top sobj_formal -f files.f
ring: read_slang -DSYNTHESIS -DFORMAL -DASU_FORMAL_POOL -DASU_FORMAL_SOBJ -DSTREAK -DRING --top sobj_formal -f files.f
cover: read_slang -DSYNTHESIS -DFORMAL -DASU_FORMAL_POOL -DASU_FORMAL_SOBJ -DSTREAK --top sobj_formal -f files.f
kept_cover: read_slang -DSYNTHESIS -DFORMAL -DASU_FORMAL_POOL -DASU_FORMAL_SOBJ -DSTREAK -DKEPT --top sobj_formal -f files.f
ring_cover: read_slang -DSYNTHESIS -DFORMAL -DASU_FORMAL_POOL -DASU_FORMAL_SOBJ -DSTREAK -DRING_COVER --top sobj_formal -f files.f
domain: read_slang -DSYNTHESIS -DFORMAL -DASU_FORMAL_POOL -DASU_FORMAL_SOBJ -DSTREAK -DDOMAIN --top sobj_formal -f files.f
domain_cover: read_slang -DSYNTHESIS -DFORMAL -DASU_FORMAL_POOL -DASU_FORMAL_SOBJ -DSTREAK -DDOMAIN --top sobj_formal -f files.f
prep -top sobj_formal
memory_map
opt_clean

[files]
../../rtl/asu_pkg.sv
../../rtl/asu_ecc_pkg.sv
../../rtl/asu_assert.svh
../../rtl/asu_fifo.sv
../../rtl/asu_onehot_index.sv
../../rtl/asu_ram_sp.sv
fakeram_256x128.sv
../../rtl/asu_wait.sv
../../rtl/asu_ecc_enc.sv
../../rtl/asu_ecc_dec.sv
../../rtl/asu_sobj_arb.sv
../../rtl/asu_sobj_exec.sv
../../rtl/asu_sobj_decode.sv
../../rtl/asu_sobj_cont.sv
../../rtl/asu_sobj_completer.sv
../../rtl/asu_sobj_check.sv
../../rtl/asu_sobj_ram.sv
../../rtl/asu_sobj_read.sv
../../rtl/asu_sobj.sv
sobj_formal.sv

[file files.f]
asu_pkg.sv
asu_ecc_pkg.sv
asu_fifo.sv
asu_onehot_index.sv
asu_ram_sp.sv
fakeram_256x128.sv
asu_wait.sv
asu_ecc_enc.sv
asu_ecc_dec.sv
asu_sobj_arb.sv
asu_sobj_exec.sv
asu_sobj_decode.sv
asu_sobj_cont.sv
asu_sobj_completer.sv
asu_sobj_check.sv
asu_sobj_ram.sv
asu_sobj_read.sv
asu_sobj.sv
sobj_formal.sv
