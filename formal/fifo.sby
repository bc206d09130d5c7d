[tasks]
d4
d3
d2

[options]
mode prove

[engines]
abc pdr

[script]
d4: read_slang -D SYNTHESIS -D FORMAL -G WIDTH=8 -G DEPTH=4 --top dgn_fifo_formal dgn_fifo.sv dgn_fifo_formal.sv
d3: read_slang -D SYNTHESIS -D FORMAL -G WIDTH=8 -G DEPTH=3 --top dgn_fifo_formal dgn_fifo.sv dgn_fifo_formal.sv
d2: read_slang -D SYNTHESIS -D FORMAL -G WIDTH=8 -G DEPTH=2 --top dgn_fifo_formal dgn_fifo.sv dgn_fifo_formal.sv
prep -top dgn_fifo_formal

[files]
rtl/dgn_assert.svh
rtl/dgn_fifo.sv
formal/dgn_fifo_formal.sv
