rtl/common/hfps_fifo.sv
formal/hfps_fifo_fv.sv
dv/formal_sim/formal_sim_pkg.sv
dv/formal_sim/hfps_fifo_sva.sv
dv/formal_sim/tb_fifo_sva.sv
