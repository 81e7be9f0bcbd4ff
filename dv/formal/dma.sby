[tasks]
write
read
doorbell
both
cover

[options]
~cover: mode bmc
cover: mode cover
write: depth 14
read: depth 14
doorbell: depth 14
both: depth 12
cover: depth 14

[engines]
~cover: abc bmc3
cover: smtbmc yices

[script]
write: read_slang -DSYNTHESIS -DFORMAL -DWRITE_ONLY --top dma_formal -f files.f
read: read_slang -DSYNTHESIS -DFORMAL -DREAD_ONLY --top dma_formal -f files.f
doorbell: read_slang -DSYNTHESIS -DFORMAL -DDOORBELL --top dma_formal -f files.f
both: read_slang -DSYNTHESIS -DFORMAL --top dma_formal -f files.f
cover: read_slang -DSYNTHESIS -DFORMAL --top dma_formal -f files.f
prep -top dma_formal

[files]
../../rtl/asu_pkg.sv
../../rtl/asu_assert.svh
../../rtl/asu_fifo.sv
../../rtl/asu_dma_burst.sv
../../rtl/asu_dma_write.sv
../../rtl/asu_dma_read.sv
../../rtl/asu_dma.sv
dma_formal.sv

[file files.f]
asu_pkg.sv
asu_fifo.sv
asu_dma_burst.sv
asu_dma_write.sv
asu_dma_read.sv
asu_dma.sv
dma_formal.sv
