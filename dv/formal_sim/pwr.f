rtl/hfps_pkg.sv
rtl/common/hfps_sync.sv
rtl/hfps_pwr.sv
formal/hfps_pwr_fv.sv
dv/formal_sim/formal_sim_pkg.sv
dv/formal_sim/hfps_pwr_sva.sv
dv/formal_sim/tb_pwr_sva.sv
