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
  localparam int unsigned IndexBits = $clog2(XBits);

  typedef logic [PositionBits-1:0] position_t;
  typedef logic [IndexBits-1:0] index_t;

  // the split is registered on the command and decoded in two more cycles, where and
  // from which coordinate bit each round lands first and the selects from them. Intake
  // waits for the first of these cycles, so no point reaches stage 1 before its selects.
  split_t                    split_q;
  logic                      decode_q;
  logic                      rows_q;

  // per-round bit placement
  logic      [   Rounds-1:0] in_x_q;
  logic      [   Rounds-1:0] in_y_q;
  logic      [   Rounds-1:0] in_z_q;
  position_t                 position_x_q[   Rounds];
  position_t                 position_y_q[   Rounds];
  position_t                 position_z_q[   Rounds];
  index_t                    bit_x_q     [   Rounds];
  index_t                    bit_y_q     [   Rounds];
  index_t                    bit_z_q     [   Rounds];

  logic      [    XBits-1:0] select_x_q  [CUBE_BITS];
  logic      [    YBits-1:0] select_y_q  [CUBE_BITS];
  logic      [    ZBits-1:0] select_z_q  [CUBE_BITS];

  // in-cube axis offsets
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

  function automatic logic gives(input int unsigned round, input logic [AxisSplitBits-1:0] split,
                                 input int unsigned width);
    return (32'(split) > round) && (round + width >= 32'(split));
  endfunction

  // earlier rounds per axis
  function automatic position_t taken(
      input int unsigned round, input logic [AxisSplitBits-1:0] split, input int unsigned width);
    position_t first;
    position_t last;
    first = (32'(split) > width) ? position_t'(32'(split) - width) : '0;
    last  = (32'(split) > round) ? position_t'(round) : position_t'(split);
    return (last > first) ? last - first : '0;
  endfunction

  // coordinate to code bit map
  function automatic logic selected(input logic [Rounds-1:0] in_round,
                                    input position_t position[Rounds], input index_t index[Rounds],
                                    input position_t code_bit, input index_t coord_bit);
    logic hit;
    hit = 1'b0;
    for (int unsigned round = 0; round < Rounds; round++) begin
      hit = hit || (in_round[round] && (position[round] == code_bit)
                    && (index[round] == coord_bit));
    end
    return hit;
  endfunction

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

  // round decode
  always_ff @(posedge clk_i) begin
    if (decode_q) begin
      for (int unsigned round = 0; round < Rounds; round++) begin
        in_x_q[round] <= gives(round, split_q.sx, XBits);
        in_y_q[round] <= gives(round, split_q.sy, YBits);
        in_z_q[round] <= gives(round, split_q.sz, ZBits);
        position_x_q[round] <= taken(
            round, split_q.sx, XBits
        ) + taken(
            round, split_q.sy, YBits
        ) + taken(
            round, split_q.sz, ZBits
        );
        position_y_q[round] <= taken(
            round, split_q.sx, XBits
        ) + taken(
            round, split_q.sy, YBits
        ) + taken(
            round, split_q.sz, ZBits
        ) + position_t'(gives(
            round, split_q.sx, XBits
        ));
        position_z_q[round] <= taken(
            round, split_q.sx, XBits
        ) + taken(
            round, split_q.sy, YBits
        ) + taken(
            round, split_q.sz, ZBits
        ) + position_t'(gives(
            round, split_q.sx, XBits
        )) + position_t'(gives(
            round, split_q.sy, YBits
        ));
        bit_x_q[round] <= index_t'(round + XBits - 32'(split_q.sx));
        bit_y_q[round] <= index_t'(round + YBits - 32'(split_q.sy));
        bit_z_q[round] <= index_t'(round + ZBits - 32'(split_q.sz));
      end
    end
  end

  // bit selects
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < CUBE_BITS; c++) begin
        select_x_q[c] <= '0;
        select_y_q[c] <= '0;
        select_z_q[c] <= '0;
      end
    end else if (rows_q) begin
      for (int unsigned c = 0; c < CUBE_BITS; c++) begin
        for (int unsigned b = 0; b < XBits; b++) begin
          select_x_q[c][b] <= selected(in_x_q, position_x_q, bit_x_q, position_t'(c), index_t'(b));
        end
        for (int unsigned b = 0; b < YBits; b++) begin
          select_y_q[c][b] <= selected(in_y_q, position_y_q, bit_y_q, position_t'(c), index_t'(b));
        end
        for (int unsigned b = 0; b < ZBits; b++) begin
          select_z_q[c][b] <= selected(in_z_q, position_z_q, bit_z_q, position_t'(c), index_t'(b));
        end
      end
    end
  end

  // offset registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_x_q  <= '0;
      mask_y_q  <= '0;
      mask_z_q  <= '0;
      shift_x_q <= '0;
      shift_y_q <= '0;
      shift_z_q <= '0;
    end else if (decode_q) begin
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
  // reset sampled by disable iff
  /* verilator lint_off SYNCASYNCNET */
  a_split_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_i |-> (split_i.sx inside {[1:8]}) && (split_i.sy inside {[1:8]})
               && (split_i.sz inside {[1:8]})
               && (32'(split_i.sx) + 32'(split_i.sy) + 32'(split_i.sz) == CUBE_BITS));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
