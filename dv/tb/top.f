+incdir+dv/tb
-f rtl/hfps.f
-f dv/macros.f
dv/tb/tb_pkg.sv
dv/tb/axi_dram.sv
dv/tb/axil_host.sv
dv/tb/qchan_ctrl.sv
dv/tb/tb_top.sv
dv/tb/tb_dpi.c
dv/model/hfps_ref.c
dv/model/scene.c
