# Proof of ers_fifo: a power-of-two and a non-power-of-two depth, and depth 1.
[tasks]
d3
d4
d1

[options]
mode prove

[engines]
abc pdr

[script]
d3: read_slang -DFORMAL -G W=3 -G DEPTH=3 --top ers_fv_fifo ers_fifo.sv ers_fv_fifo.sv
d4: read_slang -DFORMAL -G W=3 -G DEPTH=4 --top ers_fv_fifo ers_fifo.sv ers_fv_fifo.sv
d1: read_slang -DFORMAL -G W=2 -G DEPTH=1 --top ers_fv_fifo ers_fifo.sv ers_fv_fifo.sv
prep -top ers_fv_fifo

[files]
../../rtl/common/ers_fifo.sv
ers_fv_fifo.sv
