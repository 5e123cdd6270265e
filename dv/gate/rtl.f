-f dv/tb/top.f
dv/gate/tb_gate_reset.sv
dv/gate/tb_gate_overlap.sv
