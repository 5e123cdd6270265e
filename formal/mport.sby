[tasks]
rd_route rd_route bmc
rd_count rd_count bmc
rd_underflow rd_underflow bmc
rd_tracker rd_tracker bmc
rd_fair rd_fair bmc
rd_progress rd_progress bmc
rd_prio rd_prio bmc
rd_cap rd_cap bmc
wr_route wr_route bmc
wr_count wr_count bmc
wr_underflow wr_underflow bmc
wr_tracker wr_tracker bmc
wr_order wr_order bmc
wr_seq wr_seq bmc
wr_fair wr_fair bmc
wr_prio wr_prio bmc
error error bmc
error_bus error_bus bmc
slice slice bmc
read_cover read_cover cover
write_cover write_cover cover
error_cover error_cover cover
slice_cover slice_cover cover

[options]
bmc: mode bmc
bmc: depth 12
cover: mode cover
cover: depth 16

[engines]
bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
rd_route: read_slang -DSYNTHESIS -DFORMAL -DFV_READ -DFV_RD_ROUTE --top hfps_mport_fv hfps_pkg.sv hfps_fifo.sv hfps_mport_arb.sv hfps_mport_skid.sv hfps_mport_track.sv hfps_mport_data.sv hfps_mport_error.sv hfps_mport_slot.sv hfps_mport.sv hfps_fv_pkg.sv hfps_mport_fv.sv
rd_count: read_slang -DSYNTHESIS -DFORMAL -DFV_READ -DFV_RD_COUNT --top hfps_mport_fv hfps_pkg.sv hfps_fifo.sv hfps_mport_arb.sv hfps_mport_skid.sv hfps_mport_track.sv hfps_mport_data.sv hfps_mport_error.sv hfps_mport_slot.sv hfps_mport.sv hfps_fv_pkg.sv hfps_mport_fv.sv
rd_underflow: read_slang -DSYNTHESIS -DFORMAL -DFV_READ -DFV_RD_UNDERFLOW --top hfps_mport_fv hfps_pkg.sv hfps_fifo.sv hfps_mport_arb.sv hfps_mport_skid.sv hfps_mport_track.sv hfps_mport_data.sv hfps_mport_error.sv hfps_mport_slot.sv hfps_mport.sv hfps_fv_pkg.sv hfps_mport_fv.sv
rd_tracker: read_slang -DSYNTHESIS -DFORMAL -DFV_READ -DFV_RD_TRACKER --top hfps_mport_fv hfps_pkg.sv hfps_fifo.sv hfps_mport_arb.sv hfps_mport_skid.sv hfps_mport_track.sv hfps_mport_data.sv hfps_mport_error.sv hfps_mport_slot.sv hfps_mport.sv hfps_fv_pkg.sv hfps_mport_fv.sv
rd_fair: read_slang -DSYNTHESIS -DFORMAL -DFV_READ -DFV_RD_FAIR --top hfps_mport_fv hfps_pkg.sv hfps_fifo.sv hfps_mport_arb.sv hfps_mport_skid.sv hfps_mport_track.sv hfps_mport_data.sv hfps_mport_error.sv hfps_mport_slot.sv hfps_mport.sv hfps_fv_pkg.sv hfps_mport_fv.sv
rd_progress: read_slang -DSYNTHESIS -DFORMAL -DFV_READ -DFV_RD_PROGRESS --top hfps_mport_fv hfps_pkg.sv hfps_fifo.sv hfps_mport_arb.sv hfps_mport_skid.sv hfps_mport_track.sv hfps_mport_data.sv hfps_mport_error.sv hfps_mport_slot.sv hfps_mport.sv hfps_fv_pkg.sv hfps_mport_fv.sv
rd_prio: read_slang -DSYNTHESIS -DFORMAL -DFV_READ -DFV_RD_PRIO --top hfps_mport_fv hfps_pkg.sv hfps_fifo.sv hfps_mport_arb.sv hfps_mport_skid.sv hfps_mport_track.sv hfps_mport_data.sv hfps_mport_error.sv hfps_mport_slot.sv hfps_mport.sv hfps_fv_pkg.sv hfps_mport_fv.sv
rd_cap: read_slang -DSYNTHESIS -DFORMAL -DFV_READ -DFV_RD_CAP --top hfps_mport_fv hfps_pkg.sv hfps_fifo.sv hfps_mport_arb.sv hfps_mport_skid.sv hfps_mport_track.sv hfps_mport_data.sv hfps_mport_error.sv hfps_mport_slot.sv hfps_mport.sv hfps_fv_pkg.sv hfps_mport_fv.sv
wr_route: read_slang -DSYNTHESIS -DFORMAL -DFV_WRITE -DFV_WR_ROUTE --top hfps_mport_fv hfps_pkg.sv hfps_fifo.sv hfps_mport_arb.sv hfps_mport_skid.sv hfps_mport_track.sv hfps_mport_data.sv hfps_mport_error.sv hfps_mport_slot.sv hfps_mport.sv hfps_fv_pkg.sv hfps_mport_fv.sv
wr_count: read_slang -DSYNTHESIS -DFORMAL -DFV_WRITE -DFV_WR_COUNT --top hfps_mport_fv hfps_pkg.sv hfps_fifo.sv hfps_mport_arb.sv hfps_mport_skid.sv hfps_mport_track.sv hfps_mport_data.sv hfps_mport_error.sv hfps_mport_slot.sv hfps_mport.sv hfps_fv_pkg.sv hfps_mport_fv.sv
wr_underflow: read_slang -DSYNTHESIS -DFORMAL -DFV_WRITE -DFV_WR_UNDERFLOW --top hfps_mport_fv hfps_pkg.sv hfps_fifo.sv hfps_mport_arb.sv hfps_mport_skid.sv hfps_mport_track.sv hfps_mport_data.sv hfps_mport_error.sv hfps_mport_slot.sv hfps_mport.sv hfps_fv_pkg.sv hfps_mport_fv.sv
wr_tracker: read_slang -DSYNTHESIS -DFORMAL -DFV_WRITE -DFV_WR_TRACKER --top hfps_mport_fv hfps_pkg.sv hfps_fifo.sv hfps_mport_arb.sv hfps_mport_skid.sv hfps_mport_track.sv hfps_mport_data.sv hfps_mport_error.sv hfps_mport_slot.sv hfps_mport.sv hfps_fv_pkg.sv hfps_mport_fv.sv
wr_order: read_slang -DSYNTHESIS -DFORMAL -DFV_WRITE -DFV_WR_ORDER --top hfps_mport_fv hfps_pkg.sv hfps_fifo.sv hfps_mport_arb.sv hfps_mport_skid.sv hfps_mport_track.sv hfps_mport_data.sv hfps_mport_error.sv hfps_mport_slot.sv hfps_mport.sv hfps_fv_pkg.sv hfps_mport_fv.sv
wr_seq: read_slang -DSYNTHESIS -DFORMAL -DFV_WRITE -DFV_WR_SEQ --top hfps_mport_fv hfps_pkg.sv hfps_fifo.sv hfps_mport_arb.sv hfps_mport_skid.sv hfps_mport_track.sv hfps_mport_data.sv hfps_mport_error.sv hfps_mport_slot.sv hfps_mport.sv hfps_fv_pkg.sv hfps_mport_fv.sv
wr_fair: read_slang -DSYNTHESIS -DFORMAL -DFV_WRITE -DFV_WR_FAIR --top hfps_mport_fv hfps_pkg.sv hfps_fifo.sv hfps_mport_arb.sv hfps_mport_skid.sv hfps_mport_track.sv hfps_mport_data.sv hfps_mport_error.sv hfps_mport_slot.sv hfps_mport.sv hfps_fv_pkg.sv hfps_mport_fv.sv
wr_prio: read_slang -DSYNTHESIS -DFORMAL -DFV_WRITE -DFV_WR_PRIO --top hfps_mport_fv hfps_pkg.sv hfps_fifo.sv hfps_mport_arb.sv hfps_mport_skid.sv hfps_mport_track.sv hfps_mport_data.sv hfps_mport_error.sv hfps_mport_slot.sv hfps_mport.sv hfps_fv_pkg.sv hfps_mport_fv.sv
error: read_slang -DSYNTHESIS -DFORMAL -DFV_ERROR --top hfps_mport_fv hfps_pkg.sv hfps_fifo.sv hfps_mport_arb.sv hfps_mport_skid.sv hfps_mport_track.sv hfps_mport_data.sv hfps_mport_error.sv hfps_mport_slot.sv hfps_mport.sv hfps_fv_pkg.sv hfps_mport_fv.sv
error_bus: read_slang -DSYNTHESIS -DFORMAL -DFV_ERROR_BUS --top hfps_mport_fv hfps_pkg.sv hfps_fifo.sv hfps_mport_arb.sv hfps_mport_skid.sv hfps_mport_track.sv hfps_mport_data.sv hfps_mport_error.sv hfps_mport_slot.sv hfps_mport.sv hfps_fv_pkg.sv hfps_mport_fv.sv
slice: read_slang -DSYNTHESIS -DFORMAL -DFV_SLICE --top hfps_mport_fv hfps_pkg.sv hfps_fifo.sv hfps_mport_arb.sv hfps_mport_skid.sv hfps_mport_track.sv hfps_mport_data.sv hfps_mport_error.sv hfps_mport_slot.sv hfps_mport.sv hfps_fv_pkg.sv hfps_mport_fv.sv
read_cover: read_slang -DSYNTHESIS -DFORMAL -DFV_READ -DFV_RD_ROUTE -DFV_RD_COUNT -DFV_RD_UNDERFLOW -DFV_RD_TRACKER -DFV_RD_FAIR -DFV_RD_PROGRESS -DFV_RD_PRIO -DFV_RD_CAP --top hfps_mport_fv hfps_pkg.sv hfps_fifo.sv hfps_mport_arb.sv hfps_mport_skid.sv hfps_mport_track.sv hfps_mport_data.sv hfps_mport_error.sv hfps_mport_slot.sv hfps_mport.sv hfps_fv_pkg.sv hfps_mport_fv.sv
write_cover: read_slang -DSYNTHESIS -DFORMAL -DFV_WRITE -DFV_WR_ROUTE -DFV_WR_COUNT -DFV_WR_UNDERFLOW -DFV_WR_TRACKER -DFV_WR_ORDER -DFV_WR_SEQ -DFV_WR_FAIR -DFV_WR_PRIO --top hfps_mport_fv hfps_pkg.sv hfps_fifo.sv hfps_mport_arb.sv hfps_mport_skid.sv hfps_mport_track.sv hfps_mport_data.sv hfps_mport_error.sv hfps_mport_slot.sv hfps_mport.sv hfps_fv_pkg.sv hfps_mport_fv.sv
error_cover: read_slang -DSYNTHESIS -DFORMAL -DFV_ERROR -DFV_ERROR_BUS --top hfps_mport_fv hfps_pkg.sv hfps_fifo.sv hfps_mport_arb.sv hfps_mport_skid.sv hfps_mport_track.sv hfps_mport_data.sv hfps_mport_error.sv hfps_mport_slot.sv hfps_mport.sv hfps_fv_pkg.sv hfps_mport_fv.sv
slice_cover: read_slang -DSYNTHESIS -DFORMAL -DFV_SLICE --top hfps_mport_fv hfps_pkg.sv hfps_fifo.sv hfps_mport_arb.sv hfps_mport_skid.sv hfps_mport_track.sv hfps_mport_data.sv hfps_mport_error.sv hfps_mport_slot.sv hfps_mport.sv hfps_fv_pkg.sv hfps_mport_fv.sv
prep -top hfps_mport_fv

[files]
rtl/hfps_pkg.sv
rtl/common/hfps_fifo.sv
rtl/hfps_mport_arb.sv
rtl/hfps_mport_skid.sv
rtl/hfps_mport_track.sv
rtl/hfps_mport_data.sv
rtl/hfps_mport_error.sv
rtl/hfps_mport_slot.sv
rtl/hfps_mport.sv
formal/hfps_fv_pkg.sv
formal/hfps_mport_fv.sv
