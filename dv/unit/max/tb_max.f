rtl/hfps_pkg.sv
rtl/common/hfps_ram_sp.sv
rtl/common/hfps_ram_1r1w.sv
rtl/common/hfps_fifo.sv
rtl/common/hfps_clkgate.sv
-f dv/macros.f
rtl/hfps_max_fifo.sv
rtl/hfps_max_level.sv
rtl/hfps_max.sv
dv/unit/max/tb_max.sv
