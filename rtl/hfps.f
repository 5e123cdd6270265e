rtl/hfps_pkg.sv
rtl/common/hfps_ram_sp.sv
rtl/common/hfps_ram_1r1w.sv
rtl/common/hfps_clkgate.sv
rtl/common/hfps_sync.sv
rtl/common/hfps_rst_sync.sv
rtl/common/hfps_fifo.sv
rtl/hfps_regs.sv
rtl/hfps_pwr.sv
rtl/hfps_mport.sv
rtl/hfps_ingest.sv
rtl/hfps_build.sv
rtl/hfps_cube.sv
rtl/hfps_pcache.sv
rtl/hfps_dist.sv
rtl/hfps_max.sv
rtl/hfps_topk.sv
rtl/hfps_seq.sv
rtl/hfps_out.sv
rtl/hfps_top.sv
