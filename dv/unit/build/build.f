rtl/hfps_pkg.sv
rtl/common/hfps_ram_sp.sv
rtl/common/hfps_ram_1r1w.sv
rtl/common/hfps_fifo.sv
-f dv/macros.f
rtl/hfps_build_morton.sv
rtl/hfps_build_write.sv
rtl/hfps_build_tables.sv
rtl/hfps_build.sv
dv/unit/build/build_model.sv
dv/unit/build/tb_build.sv
