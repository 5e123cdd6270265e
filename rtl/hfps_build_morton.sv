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
    output logic   [  BoxBits-1:0] offset_z_o,
    output logic                   busy_o
);

  localparam int unsigned Rounds = 8;
  localparam int unsigned ShiftBits = 4;
  localparam int unsigned PositionBits = $clog2(3 * Rounds + 1);

  typedef logic [PositionBits-1:0] position_t;

  // The split is registered on the command and decoded in two more cycles, the code
  // position of every round first and the selects from them. Intake waits for the
  // first of these cycles, so no point reaches stage 1 before its selects.
  split_t                    split_q;
  logic                      decode_q;
  logic                      rows_q;
  logic      [   Rounds-1:0] in_x_q;
  logic      [   Rounds-1:0] in_y_q;
  logic      [   Rounds-1:0] in_z_q;
  position_t                 position_x_q[   Rounds];
  position_t                 position_y_q[   Rounds];
  position_t                 position_z_q[   Rounds];
  logic      [   Rounds-1:0] in_x_d;
  logic      [   Rounds-1:0] in_y_d;
  logic      [   Rounds-1:0] in_z_d;
  position_t                 position_x_d[   Rounds];
  position_t                 position_y_d[   Rounds];
  position_t                 position_z_d[   Rounds];

  // code bit c takes the coordinate bits selected by row c
  logic      [    XBits-1:0] select_x_q  [CUBE_BITS];
  logic      [    YBits-1:0] select_y_q  [CUBE_BITS];
  logic      [    ZBits-1:0] select_z_q  [CUBE_BITS];
  logic      [    XBits-1:0] select_x_d  [CUBE_BITS];
  logic      [    YBits-1:0] select_y_d  [CUBE_BITS];
  logic      [    ZBits-1:0] select_z_d  [CUBE_BITS];

  // in-cube offset of each axis, masked then shifted down to 8 bits
  logic      [    XBits-1:0] mask_x_q;
  logic      [    YBits-1:0] mask_y_q;
  logic      [    ZBits-1:0] mask_z_q;
  logic      [ShiftBits-1:0] shift_x_q;
  logic      [ShiftBits-1:0] shift_y_q;
  logic      [ShiftBits-1:0] shift_z_q;

  function automatic int unsigned inner_bits(input int unsigned width, input int unsigned split);
    return (split >= width) ? 0 : width - split;
  endfunction

  function automatic logic [ShiftBits-1:0] box_shift(input int unsigned inner);
    return (inner > BoxBits) ? ShiftBits'(inner - BoxBits) : '0;
  endfunction

  // code position of every axis in every round
  always_comb begin
    position_t preceding;
    preceding = '0;
    for (int unsigned round = 0; round < Rounds; round++) begin
      in_x_d[round] = (round < split_q.sx) && (round + XBits >= split_q.sx);
      in_y_d[round] = (round < split_q.sy) && (round + YBits >= split_q.sy);
      in_z_d[round] = (round < split_q.sz) && (round + ZBits >= split_q.sz);
      position_x_d[round] = preceding;
      position_y_d[round] = preceding + position_t'(in_x_d[round]);
      position_z_d[round] = preceding + position_t'(in_x_d[round]) + position_t'(in_y_d[round]);
      preceding = preceding + position_t'(in_x_d[round]) + position_t'(in_y_d[round])
                + position_t'(in_z_d[round]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (decode_q) begin
      in_x_q       <= in_x_d;
      in_y_q       <= in_y_d;
      in_z_q       <= in_z_d;
      position_x_q <= position_x_d;
      position_y_q <= position_y_d;
      position_z_q <= position_z_d;
    end
  end

  // round r lands on coordinate bit r + width - split
  always_comb begin
    logic [Rounds-1:0] hit_x;
    logic [Rounds-1:0] hit_y;
    logic [Rounds-1:0] hit_z;
    for (int unsigned c = 0; c < CUBE_BITS; c++) begin
      for (int unsigned round = 0; round < Rounds; round++) begin
        hit_x[round] = in_x_q[round] && (position_x_q[round] == position_t'(c));
        hit_y[round] = in_y_q[round] && (position_y_q[round] == position_t'(c));
        hit_z[round] = in_z_q[round] && (position_z_q[round] == position_t'(c));
      end
      select_x_d[c] = XBits'({hit_x, XBits'(0)} >> split_q.sx);
      select_y_d[c] = YBits'({hit_y, YBits'(0)} >> split_q.sy);
      select_z_d[c] = ZBits'({hit_z, ZBits'(0)} >> split_q.sz);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_q  <= '0;
      decode_q <= 1'b0;
      rows_q   <= 1'b0;
    end else begin
      decode_q <= load_i;
      rows_q   <= decode_q;
      if (load_i) begin
        split_q <= split_i;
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
    end else if (rows_q) begin
      for (int unsigned c = 0; c < CUBE_BITS; c++) begin
        select_x_q[c] <= select_x_d[c];
        select_y_q[c] <= select_y_d[c];
        select_z_q[c] <= select_z_d[c];
      end
      mask_x_q  <= XBits'((1 << inner_bits(XBits, int'(split_q.sx))) - 1);
      mask_y_q  <= YBits'((1 << inner_bits(YBits, int'(split_q.sy))) - 1);
      mask_z_q  <= ZBits'((1 << inner_bits(ZBits, int'(split_q.sz))) - 1);
      shift_x_q <= box_shift(inner_bits(XBits, int'(split_q.sx)));
      shift_y_q <= box_shift(inner_bits(YBits, int'(split_q.sy)));
      shift_z_q <= box_shift(inner_bits(ZBits, int'(split_q.sz)));
    end
  end

  for (genvar c = 0; c < CUBE_BITS; c++) begin : g_code
    assign code_o[c] = |(select_x_q[c] & pos_i.x) || |(select_y_q[c] & pos_i.y)
                       || |(select_z_q[c] & pos_i.z);
  end

  assign busy_o = decode_q;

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
