rtl/hfps_pkg.sv
rtl/common/hfps_ram_sp.sv
rtl/common/hfps_ram_1r1w.sv
rtl/common/hfps_clkgate.sv
rtl/common/hfps_sync.sv
rtl/common/hfps_rst_sync.sv
rtl/common/hfps_fifo.sv
