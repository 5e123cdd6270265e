rtl/hfps_pkg.sv
rtl/common/hfps_fifo.sv
rtl/hfps_cube_morton.sv
rtl/hfps_cube_mindist.sv
rtl/hfps_cube_block.sv
rtl/hfps_cube_bits.sv
rtl/hfps_cube_walk.sv
rtl/hfps_cube_reach.sv
rtl/hfps_cube_ring.sv
rtl/hfps_cube.sv
dv/unit/cube/tb_cube.sv
