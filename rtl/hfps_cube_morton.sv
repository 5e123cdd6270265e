module hfps_cube_morton #(
    parameter int unsigned CODE_BITS = 17,
    parameter int unsigned AXIS_BITS = 8
) (
    input  logic [          2:0][AXIS_BITS-1:0] cube_i,
    input  logic [CODE_BITS-1:0][          2:0][AXIS_BITS-1:0] pick_i,
    output logic [CODE_BITS-1:0]                code_o
);

  // each code bit takes the axis bits its one-hot pick names, and none past a split
  always_comb begin
    for (int c = 0; c < CODE_BITS; c++) begin
      code_o[c] = |(pick_i[c] & cube_i);
    end
  end

endmodule
