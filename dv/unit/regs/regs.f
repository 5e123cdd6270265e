rtl/hfps_pkg.sv
rtl/hfps_regs_axil.sv
rtl/hfps_regs_fetch.sv
rtl/hfps_regs_region.sv
rtl/hfps_regs_dbg.sv
rtl/hfps_regs.sv
+incdir+dv/unit/regs
dv/unit/regs/tb_hfps_regs.sv
