rtl/hfps_pkg.sv
rtl/common/hfps_rst_sync.sv
rtl/hfps_regs_axil.sv
rtl/hfps_regs_fetch.sv
rtl/hfps_regs_region.sv
rtl/hfps_regs_dbg.sv
rtl/hfps_regs.sv
dv/unit/regs/tb_hfps_regs_rst_sync.sv
