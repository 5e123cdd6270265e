module hfps_build_morton
  import hfps_pkg::*;
#(
    parameter int unsigned CUBE_BITS = 17
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   load_i,
    input  split_t                 split_i,
    input  coord_t                 pos_i,
    output logic   [CUBE_BITS-1:0] code_o,
    output logic   [  BoxBits-1:0] offset_x_o,
    output logic   [  BoxBits-1:0] offset_y_o,
    output logic   [  BoxBits-1:0] offset_z_o
);

  localparam int unsigned Rounds = 8;
  localparam int unsigned ShiftBits = 4;

  // code bit c takes the coordinate bits selected by row c
  logic [    XBits-1:0] select_x_q[CUBE_BITS];
  logic [    YBits-1:0] select_y_q[CUBE_BITS];
  logic [    ZBits-1:0] select_z_q[CUBE_BITS];
  logic [    XBits-1:0] select_x_d[CUBE_BITS];
  logic [    YBits-1:0] select_y_d[CUBE_BITS];
  logic [    ZBits-1:0] select_z_d[CUBE_BITS];

  // in-cube offset of each axis, masked then shifted down to 8 bits
  logic [    XBits-1:0] mask_x_q;
  logic [    YBits-1:0] mask_y_q;
  logic [    ZBits-1:0] mask_z_q;
  logic [ShiftBits-1:0] shift_x_q;
  logic [ShiftBits-1:0] shift_y_q;
  logic [ShiftBits-1:0] shift_z_q;

  function automatic int unsigned inner_bits(input int unsigned width, input int unsigned split);
    return (split >= width) ? 0 : width - split;
  endfunction

  function automatic logic [ShiftBits-1:0] box_shift(input int unsigned inner);
    return (inner > BoxBits) ? ShiftBits'(inner - BoxBits) : '0;
  endfunction

  always_comb begin
    int unsigned position;
    int unsigned sx;
    int unsigned sy;
    int unsigned sz;
    sx = int'(split_i.sx);
    sy = int'(split_i.sy);
    sz = int'(split_i.sz);
    position = 0;
    for (int unsigned c = 0; c < CUBE_BITS; c++) begin
      select_x_d[c] = '0;
      select_y_d[c] = '0;
      select_z_d[c] = '0;
    end
    for (int unsigned round = 0; round < Rounds; round++) begin
      if (round < sx && round + XBits >= sx) begin
        if (position < CUBE_BITS) begin
          select_x_d[position][round+XBits-sx] = 1'b1;
        end
        position++;
      end
      if (round < sy && round + YBits >= sy) begin
        if (position < CUBE_BITS) begin
          select_y_d[position][round+YBits-sy] = 1'b1;
        end
        position++;
      end
      if (round < sz && round + ZBits >= sz) begin
        if (position < CUBE_BITS) begin
          select_z_d[position][round+ZBits-sz] = 1'b1;
        end
        position++;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < CUBE_BITS; c++) begin
        select_x_q[c] <= '0;
        select_y_q[c] <= '0;
        select_z_q[c] <= '0;
      end
      mask_x_q  <= '0;
      mask_y_q  <= '0;
      mask_z_q  <= '0;
      shift_x_q <= '0;
      shift_y_q <= '0;
      shift_z_q <= '0;
    end else if (load_i) begin
      for (int unsigned c = 0; c < CUBE_BITS; c++) begin
        select_x_q[c] <= select_x_d[c];
        select_y_q[c] <= select_y_d[c];
        select_z_q[c] <= select_z_d[c];
      end
      mask_x_q  <= XBits'((1 << inner_bits(XBits, int'(split_i.sx))) - 1);
      mask_y_q  <= YBits'((1 << inner_bits(YBits, int'(split_i.sy))) - 1);
      mask_z_q  <= ZBits'((1 << inner_bits(ZBits, int'(split_i.sz))) - 1);
      shift_x_q <= box_shift(inner_bits(XBits, int'(split_i.sx)));
      shift_y_q <= box_shift(inner_bits(YBits, int'(split_i.sy)));
      shift_z_q <= box_shift(inner_bits(ZBits, int'(split_i.sz)));
    end
  end

  for (genvar c = 0; c < CUBE_BITS; c++) begin : g_code
    assign code_o[c] = |(select_x_q[c] & pos_i.x) || |(select_y_q[c] & pos_i.y)
                       || |(select_z_q[c] & pos_i.z);
  end

  assign offset_x_o = BoxBits'((pos_i.x & mask_x_q) >> shift_x_q);
  assign offset_y_o = BoxBits'((pos_i.y & mask_y_q) >> shift_y_q);
  assign offset_z_o = BoxBits'((pos_i.z & mask_z_q) >> shift_z_q);

`ifndef SYNTHESIS
  // assertions sample the reset synchronously through disable iff
  /* verilator lint_off SYNCASYNCNET */
  a_split_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_i |-> (split_i.sx inside {[1:8]}) && (split_i.sy inside {[1:8]})
               && (split_i.sz inside {[1:8]})
               && (32'(split_i.sx) + 32'(split_i.sy) + 32'(split_i.sz) == CUBE_BITS));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
