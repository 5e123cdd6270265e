rtl/hfps_pkg.sv
rtl/common/hfps_ram_1r1w.sv
rtl/common/hfps_fifo.sv
rtl/hfps_max_fifo.sv
rtl/hfps_max_level.sv
formal/hfps_max_fifo_fv.sv
formal/hfps_max_level_fv.sv
dv/formal_sim/formal_sim_pkg.sv
dv/formal_sim/hfps_max_fifo_sva.sv
dv/formal_sim/hfps_max_level_sva.sv
dv/formal_sim/tb_max_sva.sv
