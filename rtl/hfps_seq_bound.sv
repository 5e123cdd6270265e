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

  dist_t radius_clamped_q;
  dist_t group_bound_q;

  // ball bound
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      radius_clamped_q <= '0;
      group_bound_q <= '0;
    end else begin
      radius_clamped_q <= (radius_sq_i > MaxSqDist) ? MaxSqDist : radius_sq_i;
      group_bound_q <= (mode_i == ModeKnn) ? DistInit : radius_clamped_q + 1'b1;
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
