rtl/hfps_pkg.sv
rtl/common/hfps_ram_1r1w.sv
rtl/common/hfps_fifo.sv
dv/macros/fakeregfile_128x64.sv
dv/macros/fakeregfile_64x64.sv
rtl/hfps_ingest_axis.sv
rtl/hfps_ingest_fetch.sv
rtl/hfps_ingest_rbk.sv
rtl/hfps_ingest.sv
dv/unit/ingest/tb_ingest.sv
dv/unit/ingest/ingest_ref.c
