rtl/hfps_pkg.sv
rtl/common/hfps_ram_1r1w.sv
rtl/common/hfps_fifo.sv
dv/macros/fakeregfile_128x64.sv
dv/macros/fakeregfile_64x64.sv
rtl/hfps_max_fifo.sv
dv/unit/max/tb_max_fifo.sv
