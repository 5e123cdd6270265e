[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 40
cover: mode cover
cover: depth 48

[engines]
bmc: smtbmc --keep-going bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL --top hfps_regs_fv hfps_pkg.sv hfps_sync.sv hfps_pwr.sv hfps_regs_axil.sv hfps_regs_fetch.sv hfps_regs_region.sv hfps_regs_dbg.sv hfps_regs.sv hfps_regs_fv.sv
prep -top hfps_regs_fv

[files]
rtl/hfps_pkg.sv
rtl/common/hfps_sync.sv
rtl/hfps_pwr.sv
rtl/hfps_regs_axil.sv
rtl/hfps_regs_fetch.sv
rtl/hfps_regs_region.sv
rtl/hfps_regs_dbg.sv
rtl/hfps_regs.sv
formal/hfps_regs_fv.sv
