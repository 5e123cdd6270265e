[tasks]
prove_d3 prove d3
prove_d4 prove d4
cover_d3 cover d3
cover_d4 cover d4

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
d3: read_slang -DSYNTHESIS -DFORMAL -G DEPTH=3 --top hfps_fifo_fv hfps_fifo.sv hfps_fifo_fv.sv
d4: read_slang -DSYNTHESIS -DFORMAL -G DEPTH=4 --top hfps_fifo_fv hfps_fifo.sv hfps_fifo_fv.sv
prep -top hfps_fifo_fv

[files]
rtl/common/hfps_fifo.sv
formal/hfps_fifo_fv.sv
