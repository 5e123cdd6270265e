rtl/hfps_pkg.sv
rtl/common/hfps_sync.sv
rtl/hfps_pwr.sv
dv/unit/pwr/tb_hfps_pwr.sv
