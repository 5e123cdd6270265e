rtl/hfps_pkg.sv
rtl/hfps_seq.sv
dv/unit/seq/tb_seq.sv
