rtl/hfps_pkg.sv
rtl/common/hfps_fifo.sv
rtl/common/hfps_ram_1r1w.sv
dv/macros/fakeregfile_64x64.sv
dv/macros/fakeregfile_128x64.sv
rtl/hfps_out.sv
dv/unit/out/tb_out.sv
