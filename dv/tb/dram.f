dv/tb/tb_pkg.sv
dv/tb/axi_dram.sv
dv/tb/tb_dram.sv
dv/tb/tb_dpi.c
dv/model/hfps_ref.c
dv/model/scene.c
