[tasks]
fifo_prove fifo prove default
fifo_cover fifo cover default
level_bmc level bmc default
level_cover level cover default
level_prove level prove

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 15
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
bmc: abc bmc3
cover: smtbmc yices

[script]
fifo: read_slang -DSYNTHESIS -DFORMAL --top hfps_max_fifo_fv hfps_pkg.sv hfps_ram_1r1w.sv hfps_fifo.sv hfps_max_fifo.sv hfps_max_fifo_fv.sv
fifo: prep -top hfps_max_fifo_fv
level: read_slang -DSYNTHESIS -DFORMAL --top hfps_max_level_fv hfps_pkg.sv hfps_ram_1r1w.sv hfps_fifo.sv hfps_max_fifo.sv hfps_max_level.sv hfps_max_level_fv.sv
level: prep -top hfps_max_level_fv

[files]
rtl/hfps_pkg.sv
rtl/common/hfps_ram_1r1w.sv
rtl/common/hfps_fifo.sv
rtl/hfps_max_fifo.sv
formal/hfps_max_fifo_fv.sv
rtl/hfps_max_level.sv
formal/hfps_max_level_fv.sv
