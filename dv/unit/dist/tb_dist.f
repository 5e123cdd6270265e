rtl/hfps_pkg.sv
rtl/common/hfps_fifo.sv
rtl/common/hfps_clkgate.sv
rtl/hfps_dist_out.sv
rtl/hfps_dist.sv
dv/unit/dist/tb_dist.sv
