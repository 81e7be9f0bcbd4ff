[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -DFORMAL --top fifo_formal asu_pkg.sv asu_fifo.sv fifo_formal.sv
prep -top fifo_formal

[files]
../../rtl/asu_pkg.sv
../../rtl/asu_assert.svh
../../rtl/asu_fifo.sv
fifo_formal.sv
