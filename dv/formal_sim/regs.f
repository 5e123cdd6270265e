rtl/hfps_pkg.sv
rtl/common/hfps_sync.sv
rtl/hfps_pwr.sv
rtl/hfps_regs_axil.sv
rtl/hfps_regs_fetch.sv
rtl/hfps_regs_region.sv
rtl/hfps_regs_dbg.sv
rtl/hfps_regs.sv
formal/hfps_regs_fv.sv
dv/formal_sim/formal_sim_pkg.sv
dv/formal_sim/hfps_regs_sva.sv
dv/formal_sim/tb_regs_sva.sv
