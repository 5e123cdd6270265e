rtl/hfps_pkg.sv
rtl/common/hfps_sync.sv
rtl/hfps_pwr.sv
rtl/hfps_regs_axil.sv
rtl/hfps_regs_fetch.sv
rtl/hfps_regs_region.sv
rtl/hfps_regs_dbg.sv
rtl/hfps_regs.sv
dv/unit/pwr/tb_hfps_pwr_regs.sv
