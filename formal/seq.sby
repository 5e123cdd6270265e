[tasks]
count count prove default
bank bank prove default
order order bmc default
order_prove order prove
region region prove default
cover cover default

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 25
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
bmc: abc bmc3
cover: smtbmc yices

[script]
count: read_slang -DSYNTHESIS -DFORMAL -DFV_COUNT --top hfps_seq_fv hfps_pkg.sv hfps_seq_pkg.sv hfps_seq_bound.sv hfps_seq_bslot.sv hfps_seq_fatal.sv hfps_seq_record.sv hfps_seq_rows.sv hfps_seq_state.sv hfps_seq_status.sv hfps_seq_tags.sv hfps_seq.sv hfps_seq_fv.sv
bank: read_slang -DSYNTHESIS -DFORMAL -DFV_BANK --top hfps_seq_fv hfps_pkg.sv hfps_seq_pkg.sv hfps_seq_bound.sv hfps_seq_bslot.sv hfps_seq_fatal.sv hfps_seq_record.sv hfps_seq_rows.sv hfps_seq_state.sv hfps_seq_status.sv hfps_seq_tags.sv hfps_seq.sv hfps_seq_fv.sv
order: read_slang -DSYNTHESIS -DFORMAL -DFV_ORDER --top hfps_seq_fv hfps_pkg.sv hfps_seq_pkg.sv hfps_seq_bound.sv hfps_seq_bslot.sv hfps_seq_fatal.sv hfps_seq_record.sv hfps_seq_rows.sv hfps_seq_state.sv hfps_seq_status.sv hfps_seq_tags.sv hfps_seq.sv hfps_seq_fv.sv
region: read_slang -DSYNTHESIS -DFORMAL -DFV_REGION --top hfps_seq_fv hfps_pkg.sv hfps_seq_pkg.sv hfps_seq_bound.sv hfps_seq_bslot.sv hfps_seq_fatal.sv hfps_seq_record.sv hfps_seq_rows.sv hfps_seq_state.sv hfps_seq_status.sv hfps_seq_tags.sv hfps_seq.sv hfps_seq_fv.sv
cover: read_slang -DSYNTHESIS -DFORMAL -DFV_COUNT -DFV_BANK -DFV_ORDER -DFV_REGION --top hfps_seq_fv hfps_pkg.sv hfps_seq_pkg.sv hfps_seq_bound.sv hfps_seq_bslot.sv hfps_seq_fatal.sv hfps_seq_record.sv hfps_seq_rows.sv hfps_seq_state.sv hfps_seq_status.sv hfps_seq_tags.sv hfps_seq.sv hfps_seq_fv.sv
prep -top hfps_seq_fv

[files]
rtl/hfps_pkg.sv
rtl/hfps_seq_pkg.sv
rtl/hfps_seq_bound.sv
rtl/hfps_seq_bslot.sv
rtl/hfps_seq_fatal.sv
rtl/hfps_seq_record.sv
rtl/hfps_seq_rows.sv
rtl/hfps_seq_state.sv
rtl/hfps_seq_status.sv
rtl/hfps_seq_tags.sv
rtl/hfps_seq.sv
formal/hfps_seq_fv.sv
