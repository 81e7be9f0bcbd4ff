[tasks]
safety
evict
answer
recall
cover
cover_full

[options]
safety: mode bmc
safety: depth 13
evict: mode bmc
evict: depth 11
answer: mode bmc
answer: depth 13
recall: mode bmc
recall: depth 19
cover: mode cover
cover: depth 14
cover_full: mode cover
cover_full: depth 11
cover: vcd off
cover_full: vcd off

[engines]
smtbmc bitwuzla

[script]
safety: read_slang -DSYNTHESIS -DFORMAL --top own_formal -f files.f
evict: read_slang -DSYNTHESIS -DFORMAL -DMANY_LINES --top own_formal -f files.f
answer: read_slang -DSYNTHESIS -DFORMAL -DANSWER --top own_formal -f files.f
recall: read_slang -DSYNTHESIS -DFORMAL -DFAIR --top own_formal -f files.f
cover: read_slang -DSYNTHESIS -DFORMAL --top own_formal -f files.f
cover_full: read_slang -DSYNTHESIS -DFORMAL -DMANY_LINES --top own_formal -f files.f
prep -top own_formal

[files]
../../rtl/asu_pkg.sv
../../rtl/asu_assert.svh
../../rtl/asu_onehot_index.sv
../../rtl/asu_own_age.sv
../../rtl/asu_own_release.sv
../../rtl/asu_own.sv
own_formal.sv

[file files.f]
asu_pkg.sv
asu_onehot_index.sv
asu_own_age.sv
asu_own_release.sv
asu_own.sv
own_formal.sv
