+define+FV_RD_ROUTE
+define+FV_RD_COUNT
+define+FV_RD_UNDERFLOW
+define+FV_RD_TRACKER
+define+FV_RD_FAIR
+define+FV_RD_PROGRESS
+define+FV_RD_PRIO
+define+FV_RD_CAP
+define+FV_WR_ROUTE
+define+FV_WR_COUNT
+define+FV_WR_UNDERFLOW
+define+FV_WR_TRACKER
+define+FV_WR_ORDER
+define+FV_WR_SEQ
+define+FV_WR_FAIR
+define+FV_WR_PRIO
+define+FV_ERROR
+define+FV_ERROR_BUS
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
dv/formal_sim/formal_sim_pkg.sv
dv/formal_sim/hfps_mport_sva.sv
dv/formal_sim/tb_mport_sva.sv
