module hfps_mport_arb #(
    parameter int unsigned N = 3,
    localparam int unsigned IndexBits = (N > 1) ? $clog2(N) : 1
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic [N-1:0] req_i,
    input  logic         take_i,
    output logic [N-1:0] grant_o
);

  logic [IndexBits-1:0] start_q;
  logic [IndexBits-1:0] grant_index;
  logic                 found;

  // first request at or after the start index
  always_comb begin
    grant_o = '0;
    grant_index = start_q;
    found = 1'b0;
    for (int unsigned step = 0; step < N; step++) begin
      int unsigned index;
      index = int'(start_q) + step;
      if (index >= N) begin
        index = index - N;
      end
      if (!found && req_i[index]) begin
        found = 1'b1;
        grant_o[index] = 1'b1;
        grant_index = IndexBits'(index);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= '0;
    end else if (take_i) begin
      if (grant_index == IndexBits'(N - 1)) begin
        start_q <= '0;
      end else begin
        start_q <= grant_index + 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  a_grant_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_o));
  a_grant_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_o & ~req_i) == '0);
  a_take_granted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> found);
  a_start_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(start_q) < N);
`endif

endmodule
