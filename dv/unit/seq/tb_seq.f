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
dv/unit/seq/tb_seq.sv
