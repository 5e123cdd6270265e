[tasks]
prove_c4 prove c4
prove_c6 prove c6
cover_c4 cover c4

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
c4: read_slang -DSYNTHESIS -DFORMAL -G CELLS=4 -G KEY_BITS=3 -G CHUNK_BITS=1 --top hfps_topk_chain_fv hfps_topk_chain.sv hfps_topk_chain_fv.sv
c6: read_slang -DSYNTHESIS -DFORMAL -G CELLS=6 -G KEY_BITS=4 -G CHUNK_BITS=2 --top hfps_topk_chain_fv hfps_topk_chain.sv hfps_topk_chain_fv.sv
prep -top hfps_topk_chain_fv

[files]
rtl/hfps_topk_chain.sv
formal/hfps_topk_chain_fv.sv
