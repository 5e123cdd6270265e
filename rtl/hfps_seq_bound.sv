// reset sampled by disable iff
/* verilator lint_off SYNCASYNCNET */
module hfps_seq_bound (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  hfps_pkg::mode_e mode_i,
    input  hfps_pkg::dist_t radius_sq_i,
    output hfps_pkg::dist_t bound_o
);

  import hfps_pkg::*;

  localparam int unsigned HalfBits = DistBits / 2;

  logic [HalfBits:0] low_sum;
  logic [DistBits-1:HalfBits] high_sum;
  dist_t radius_plus_one;
  dist_t ball_bound_q;
  dist_t group_bound_q;

  // radius plus one, upper half by carry select
  assign low_sum = {1'b0, radius_sq_i[HalfBits-1:0]} + 1'b1;
  assign high_sum = radius_sq_i[DistBits-1:HalfBits] + 1'b1;
  assign radius_plus_one = {
    low_sum[HalfBits] ? high_sum : radius_sq_i[DistBits-1:HalfBits], low_sum[HalfBits-1:0]
  };

  // ball_bound_q resets to 1, the bound of the reset radius 0
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ball_bound_q  <= dist_t'(1);
      group_bound_q <= '0;
    end else begin
      ball_bound_q  <= (radius_sq_i > MaxSqDist) ? MaxSqDist + 1'b1 : radius_plus_one;
      group_bound_q <= (mode_i == ModeKnn) ? DistInit : ball_bound_q;
    end
  end

  assign bound_o = group_bound_q;

`ifndef SYNTHESIS
  a_knn_unbounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      mode_i
  ) == ModeKnn |-> group_bound_q == DistInit);
  a_ball_clamped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      mode_i
  ) != ModeKnn |-> group_bound_q <= MaxSqDist + 1'b1);
`endif

endmodule
