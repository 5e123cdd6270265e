// disable iff samples the reset, which is also the flops' asynchronous reset
/* verilator lint_off SYNCASYNCNET */
module hfps_cube_mindist #(
    parameter type payload_t = logic,
    parameter int unsigned VALID_COPIES = 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             flush_i,
    input  logic             in_valid_i,
    input  payload_t         in_payload_i,
    input  hfps_pkg::coord_t center_i,
    input  hfps_pkg::coord_t lo_i,
    input  hfps_pkg::coord_t hi_i,
    input  hfps_pkg::dist_t  bound_i,
    output logic [VALID_COPIES-1:0] out_valid_o,
    output payload_t         out_payload_o,
    output logic             out_pass_o,
    output logic             out_edge_o
);

  import hfps_pkg::*;

  localparam int unsigned Stages = 6;
  localparam int unsigned GapBits = XBits;
  localparam int unsigned LowBits = 8;
  localparam int unsigned HighBits = GapBits - LowBits;
  localparam int unsigned MidBits = 4;
  localparam int unsigned TopBits = HighBits - MidBits;
  localparam int unsigned SquareBits = 2 * GapBits;
  localparam int unsigned SplitBits = 16;

  typedef logic [GapBits-1:0] gap_t;

  logic [Stages-2:0] valid_q;
  (* keep *)
  logic [VALID_COPIES-1:0] out_valid_q;
  payload_t payload_q[Stages];

  gap_t center_axis[3];
  gap_t lo_axis[3];
  gap_t hi_axis[3];
  gap_t gap[3];
  gap_t gap_q[3];
  dist_t bound_q[4];
  logic [2*LowBits-1:0] low_low_q[3];
  logic [LowBits+MidBits-1:0] low_mid_q[3];
  logic [LowBits+TopBits-1:0] low_top_q[3];
  logic [2*HighBits-1:0] high_high_q[3];
  logic [SquareBits-1:0] square_q[3];
  logic [SplitBits:0] sum_low_q;
  logic [SplitBits:0] rest_low_q;
  logic [SquareBits-SplitBits-1:0] sum_high_q[2];
  logic [SquareBits-SplitBits-1:0] rest_high_q;
  logic [SquareBits:0] sum_q;
  logic [DistBits:0] rest_q;
  logic pass_q;
  logic edge_q;

  always_comb begin
    center_axis[0] = center_i.x;
    center_axis[1] = center_i.y;
    center_axis[2] = gap_t'(center_i.z);
    lo_axis[0] = lo_i.x;
    lo_axis[1] = lo_i.y;
    lo_axis[2] = gap_t'(lo_i.z);
    hi_axis[0] = hi_i.x;
    hi_axis[1] = hi_i.y;
    hi_axis[2] = gap_t'(hi_i.z);
  end

  // gap per axis, zero inside the range; both differences are formed at once and their borrows
  // choose, because a compare ahead of one shared subtractor was the slowest path of the test
  always_comb begin
    for (int a = 0; a < 3; a++) begin
      logic [GapBits:0] below;
      logic [GapBits:0] above;
      below = {1'b0, lo_axis[a]} - {1'b0, center_axis[a]};
      above = {1'b0, center_axis[a]} - {1'b0, hi_axis[a]};
      if (!below[GapBits]) begin
        gap[a] = below[GapBits-1:0];
      end else if (!above[GapBits]) begin
        gap[a] = above[GapBits-1:0];
      end else begin
        gap[a] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      out_valid_q <= '0;
    end else if (flush_i) begin
      valid_q <= '0;
      out_valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-3:0], in_valid_i};
      out_valid_q <= {VALID_COPIES{valid_q[Stages-2]}};
    end
  end

  // The stages never stall and every consumer qualifies them by valid_q, so they load in every
  // cycle. An enable would put each valid on some 400 flops and the block unit's busy and table
  // read behind that fan-out.
  always_ff @(posedge clk_i) begin
    payload_q[0] <= in_payload_i;
    gap_q        <= gap;
    bound_q[0]   <= bound_i;
    for (int s = 1; s < Stages; s++) begin
      payload_q[s] <= payload_q[s-1];
    end
    for (int s = 1; s < 4; s++) begin
      bound_q[s] <= bound_q[s-1];
    end

    // square over two stages, as byte products and their sum; the cross product is split at
    // bit four of the high byte, which keeps the product stage short
    for (int a = 0; a < 3; a++) begin
      low_low_q[a]   <= gap_q[a][LowBits-1:0] * gap_q[a][LowBits-1:0];
      low_mid_q[a]   <= gap_q[a][LowBits-1:0] * gap_q[a][LowBits+:MidBits];
      low_top_q[a]   <= gap_q[a][LowBits-1:0] * gap_q[a][GapBits-1:LowBits+MidBits];
      high_high_q[a] <= gap_q[a][GapBits-1:LowBits] * gap_q[a][GapBits-1:LowBits];
    end
    for (int a = 0; a < 3; a++) begin
      square_q[a] <= SquareBits'(low_low_q[a]) + (SquareBits'(low_mid_q[a]) << (LowBits + 1))
          + (SquareBits'(low_top_q[a]) << (LowBits + MidBits + 1))
          + (SquareBits'(high_high_q[a]) << (2 * LowBits));
    end

    // m < D as x2 + y2 < D - z2, each sum in two halves over two stages
    sum_low_q <= (SplitBits + 1)'(square_q[0][SplitBits-1:0])
        + (SplitBits + 1)'(square_q[1][SplitBits-1:0]);
    rest_low_q <= (SplitBits + 1)'(bound_q[2][SplitBits-1:0])
        - (SplitBits + 1)'(square_q[2][SplitBits-1:0]);
    sum_high_q[0] <= square_q[0][SquareBits-1:SplitBits];
    sum_high_q[1] <= square_q[1][SquareBits-1:SplitBits];
    rest_high_q <= square_q[2][SquareBits-1:SplitBits];
    sum_q[SplitBits-1:0] <= sum_low_q[SplitBits-1:0];
    sum_q[SquareBits:SplitBits] <= (SquareBits - SplitBits + 1)'(sum_high_q[0])
        + (SquareBits - SplitBits + 1)'(sum_high_q[1])
        + (SquareBits - SplitBits + 1)'(sum_low_q[SplitBits]);
    rest_q[SplitBits-1:0] <= rest_low_q[SplitBits-1:0];
    rest_q[DistBits:SplitBits] <= (DistBits - SplitBits + 1)'(bound_q[3][DistBits-1:SplitBits])
        - (DistBits - SplitBits + 1)'(rest_high_q)
        - (DistBits - SplitBits + 1)'(rest_low_q[SplitBits]);
    pass_q <= !rest_q[DistBits] && ((DistBits + 1)'(sum_q) < rest_q);
    edge_q <= !rest_q[DistBits] && ((DistBits + 1)'(sum_q) + (DistBits + 1)'(1) == rest_q);
  end

  // copies of the last valid, each with a load of its own
  assign out_valid_o = out_valid_q;
  assign out_payload_o = payload_q[Stages-1];
  assign out_pass_o = pass_q;
  assign out_edge_o = edge_q;

`ifndef SYNTHESIS
  a_in_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({in_valid_i, flush_i}));
  a_range_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> !$isunknown(
      {center_i, lo_i, hi_i, bound_i}
  ));
  a_range_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_i |-> lo_i.x <= hi_i.x && lo_i.y <= hi_i.y && lo_i.z <= hi_i.z);
`endif

endmodule
/* verilator lint_on SYNCASYNCNET */
