rtl/hfps_topk_chain.sv
formal/hfps_topk_chain_fv.sv
dv/formal_sim/formal_sim_pkg.sv
dv/formal_sim/hfps_topk_chain_sva.sv
dv/formal_sim/tb_topk_sva.sv
