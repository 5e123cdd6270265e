rtl/hfps_pkg.sv
rtl/common/hfps_ram_sp.sv
rtl/common/hfps_ram_1r1w.sv
rtl/common/hfps_clkgate.sv
rtl/common/hfps_sync.sv
rtl/common/hfps_rst_sync.sv
rtl/common/hfps_fifo.sv
-f dv/macros.f
rtl/hfps_pcache_mshr.sv
rtl/hfps_pcache_wb.sv
rtl/hfps_pcache_add.sv
rtl/hfps_pcache_first.sv
rtl/hfps_pcache_victim.sv
rtl/hfps_pcache_banks.sv
rtl/hfps_pcache_lookup.sv
rtl/hfps_pcache_flush.sv
rtl/hfps_pcache_lines.sv
rtl/hfps_pcache_waiters.sv
rtl/hfps_pcache_deliver.sv
rtl/hfps_pcache.sv
