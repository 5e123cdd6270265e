module hfps_cube_morton #(
    parameter  int unsigned CODE_BITS = 17,
    parameter  int unsigned AXIS_BITS = 8,
    localparam int unsigned PosBits   = 5
) (
    input  logic [          2:0][AXIS_BITS-1:0]              cube_i,
    input  logic [          2:0][AXIS_BITS-1:0][PosBits-1:0] pos_i,
    output logic [CODE_BITS-1:0]                             code_o
);

  // an axis bit past its split has a position that matches no code bit
  always_comb begin
    code_o = '0;
    for (int c = 0; c < CODE_BITS; c++) begin
      for (int a = 0; a < 3; a++) begin
        for (int i = 0; i < AXIS_BITS; i++) begin
          if (pos_i[a][i] == PosBits'(c)) begin
            code_o[c] = code_o[c] | cube_i[a][i];
          end
        end
      end
    end
  end

endmodule
