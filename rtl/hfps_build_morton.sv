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

  // The split is registered on the command and decoded a cycle later, before the
  // first point of the job can reach stage 1, to keep the decode off the command port.
  split_t                 split_q;
  logic                   decode_q;

  // code bit c takes the coordinate bits selected by row c
  logic   [    XBits-1:0] select_x_q[CUBE_BITS];
  logic   [    YBits-1:0] select_y_q[CUBE_BITS];
  logic   [    ZBits-1:0] select_z_q[CUBE_BITS];
  logic   [    XBits-1:0] select_x_d[CUBE_BITS];
  logic   [    YBits-1:0] select_y_d[CUBE_BITS];
  logic   [    ZBits-1:0] select_z_d[CUBE_BITS];

  // in-cube offset of each axis, masked then shifted down to 8 bits
  logic   [    XBits-1:0] mask_x_q;
  logic   [    YBits-1:0] mask_y_q;
  logic   [    ZBits-1:0] mask_z_q;
  logic   [ShiftBits-1:0] shift_x_q;
  logic   [ShiftBits-1:0] shift_y_q;
  logic   [ShiftBits-1:0] shift_z_q;

  function automatic int unsigned inner_bits(input int unsigned width, input int unsigned split);
    return (split >= width) ? 0 : width - split;
  endfunction

  function automatic logic [ShiftBits-1:0] box_shift(input int unsigned inner);
    return (inner > BoxBits) ? ShiftBits'(inner - BoxBits) : '0;
  endfunction

  // rounds before this one in which an axis gives a bit
  function automatic int unsigned taken(input int unsigned round, input int unsigned split,
                                        input int unsigned width);
    int unsigned first;
    int unsigned last;
    first = (split > width) ? split - width : 0;
    last  = (round < split) ? round : split;
    return (last > first) ? last - first : 0;
  endfunction

  // Each row is formed directly from the rounds that precede it, because the
  // running position count of a sequential decode is too deep for one cycle.
  always_comb begin
    int unsigned sx;
    int unsigned sy;
    int unsigned sz;
    int unsigned preceding;
    logic [Rounds-1:0] in_x;
    logic [Rounds-1:0] in_y;
    logic [Rounds-1:0] in_z;
    int unsigned position_x[Rounds];
    int unsigned position_y[Rounds];
    int unsigned position_z[Rounds];
    logic [Rounds-1:0] hit_x;
    logic [Rounds-1:0] hit_y;
    logic [Rounds-1:0] hit_z;
    sx = int'(split_q.sx);
    sy = int'(split_q.sy);
    sz = int'(split_q.sz);

    // code position of every axis in every round
    for (int unsigned round = 0; round < Rounds; round++) begin
      in_x[round] = (round < sx) && (round + XBits >= sx);
      in_y[round] = (round < sy) && (round + YBits >= sy);
      in_z[round] = (round < sz) && (round + ZBits >= sz);
      preceding = taken(round, sx, XBits) + taken(round, sy, YBits) + taken(round, sz, ZBits);
      position_x[round] = preceding;
      position_y[round] = preceding + int'(in_x[round]);
      position_z[round] = preceding + int'(in_x[round]) + int'(in_y[round]);
    end

    // round r lands on coordinate bit r + width - split
    for (int unsigned c = 0; c < CUBE_BITS; c++) begin
      for (int unsigned round = 0; round < Rounds; round++) begin
        hit_x[round] = in_x[round] && (position_x[round] == c);
        hit_y[round] = in_y[round] && (position_y[round] == c);
        hit_z[round] = in_z[round] && (position_z[round] == c);
      end
      select_x_d[c] = XBits'({hit_x, XBits'(0)} >> sx);
      select_y_d[c] = YBits'({hit_y, YBits'(0)} >> sy);
      select_z_d[c] = ZBits'({hit_z, ZBits'(0)} >> sz);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_q  <= '0;
      decode_q <= 1'b0;
    end else begin
      decode_q <= load_i;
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
    end else if (decode_q) begin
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
