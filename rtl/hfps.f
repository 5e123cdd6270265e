rtl/hfps_pkg.sv
rtl/hfps_seq_pkg.sv
rtl/common/hfps_clkgate.sv
rtl/common/hfps_fifo.sv
rtl/common/hfps_ram_1r1w.sv
rtl/common/hfps_ram_sp.sv
rtl/common/hfps_rst_sync.sv
rtl/common/hfps_sync.sv
rtl/hfps_clocks.sv
rtl/hfps_build.sv
rtl/hfps_build_morton.sv
rtl/hfps_build_tables.sv
rtl/hfps_build_write.sv
rtl/hfps_cube.sv
rtl/hfps_cube_bits.sv
rtl/hfps_cube_block.sv
rtl/hfps_cube_mindist.sv
rtl/hfps_cube_morton.sv
rtl/hfps_cube_reach.sv
rtl/hfps_cube_ring.sv
rtl/hfps_cube_walk.sv
rtl/hfps_dist.sv
rtl/hfps_dist_out.sv
rtl/hfps_ingest.sv
rtl/hfps_ingest_axis.sv
rtl/hfps_ingest_fetch.sv
rtl/hfps_ingest_rbk.sv
rtl/hfps_max.sv
rtl/hfps_max_fifo.sv
rtl/hfps_max_level.sv
rtl/hfps_mport.sv
rtl/hfps_mport_arb.sv
rtl/hfps_mport_skid.sv
rtl/hfps_mport_track.sv
rtl/hfps_mport_data.sv
rtl/hfps_mport_error.sv
rtl/hfps_mport_slot.sv
rtl/hfps_out.sv
rtl/hfps_pcache.sv
rtl/hfps_pcache_add.sv
rtl/hfps_pcache_first.sv
rtl/hfps_pcache_victim.sv
rtl/hfps_pcache_banks.sv
rtl/hfps_pcache_lookup.sv
rtl/hfps_pcache_flush.sv
rtl/hfps_pcache_lines.sv
rtl/hfps_pcache_waiters.sv
rtl/hfps_pcache_deliver.sv
rtl/hfps_pcache_mshr.sv
rtl/hfps_pcache_wb.sv
rtl/hfps_pwr.sv
rtl/hfps_regs.sv
rtl/hfps_regs_axil.sv
rtl/hfps_regs_dbg.sv
rtl/hfps_regs_fetch.sv
rtl/hfps_regs_region.sv
rtl/hfps_seq.sv
rtl/hfps_seq_bound.sv
rtl/hfps_seq_bslot.sv
rtl/hfps_seq_fatal.sv
rtl/hfps_seq_record.sv
rtl/hfps_seq_rows.sv
rtl/hfps_seq_state.sv
rtl/hfps_seq_status.sv
rtl/hfps_seq_tags.sv
rtl/hfps_topk.sv
rtl/hfps_topk_chain.sv
rtl/hfps_top.sv
