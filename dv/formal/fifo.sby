[tasks]
d4 prove
d3 prove
d4c cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
d4:  read_slang -DFORMAL -G DEPTH=4 --top fj_fifo_fv fj_fifo.sv fj_fifo_fv.sv
d4c: read_slang -DFORMAL -G DEPTH=4 --top fj_fifo_fv fj_fifo.sv fj_fifo_fv.sv
d3:  read_slang -DFORMAL -G DEPTH=3 --top fj_fifo_fv fj_fifo.sv fj_fifo_fv.sv
prep -top fj_fifo_fv

[files]
../../rtl/common/fj_fifo.sv
fj_fifo_fv.sv
