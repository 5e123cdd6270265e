rtl/hfps_pkg.sv
dv/unit/regs/tb_hfps_regs_header.sv
dv/unit/regs/hfps_regs_header.c
