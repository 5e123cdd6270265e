[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL --top hfps_pwr_fv hfps_pkg.sv hfps_sync.sv hfps_pwr.sv hfps_pwr_fv.sv
prep -top hfps_pwr_fv

[files]
rtl/hfps_pkg.sv
rtl/common/hfps_sync.sv
rtl/hfps_pwr.sv
formal/hfps_pwr_fv.sv
