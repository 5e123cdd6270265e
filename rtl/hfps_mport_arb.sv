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
  logic [        N-1:0] upper;
  logic [        N-1:0] upper_req;
  logic [        N-1:0] pick_from;
  logic                 found;

  // round robin pick
  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      upper[i] = (i >= int'(start_q));
    end
  end

  assign upper_req = req_i & upper;
  assign pick_from = (upper_req != '0) ? upper_req : req_i;
  assign grant_o = pick_from & (~pick_from + 1'b1);
  assign found = (req_i != '0);

  always_comb begin
    grant_index = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (grant_o[i]) begin
        grant_index = grant_index | IndexBits'(i);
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
  assert property (@(posedge clk_i) disable iff (!$sampled(rst_ni)) $onehot0(grant_o));
  a_grant_requested :
  assert property (@(posedge clk_i) disable iff (!$sampled(rst_ni)) (grant_o & ~req_i) == '0);
  a_take_granted :
  assert property (@(posedge clk_i) disable iff (!$sampled(rst_ni)) take_i |-> found);
  a_start_range :
  assert property (@(posedge clk_i) disable iff (!$sampled(rst_ni)) int'(start_q) < N);
`endif

endmodule
