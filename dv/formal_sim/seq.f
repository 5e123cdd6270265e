+define+FV_COUNT
+define+FV_BANK
+define+FV_ORDER
+define+FV_REGION
rtl/hfps_pkg.sv
rtl/hfps_seq_pkg.sv
rtl/hfps_seq.sv
rtl/hfps_seq_bound.sv
rtl/hfps_seq_bslot.sv
rtl/hfps_seq_fatal.sv
rtl/hfps_seq_record.sv
rtl/hfps_seq_rows.sv
rtl/hfps_seq_state.sv
rtl/hfps_seq_status.sv
rtl/hfps_seq_tags.sv
formal/hfps_seq_fv.sv
dv/formal_sim/formal_sim_pkg.sv
dv/formal_sim/hfps_seq_sva.sv
dv/formal_sim/tb_seq_sva.sv
