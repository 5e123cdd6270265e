rtl/hfps_pkg.sv
rtl/hfps_topk_chain.sv
rtl/hfps_topk.sv
dv/unit/topk/tb_topk.sv
