rtl/hfps_pkg.sv
rtl/common/hfps_fifo.sv
rtl/common/hfps_clkgate.sv
rtl/hfps_mport_skid.sv
rtl/hfps_mport_arb.sv
rtl/hfps_mport_track.sv
rtl/hfps_mport_data.sv
rtl/hfps_mport_error.sv
rtl/hfps_mport_slot.sv
rtl/hfps_mport.sv
dv/unit/mport/mport_tb_pkg.sv
dv/unit/mport/mport_axi_slave.sv
dv/unit/mport/tb_mport.sv
