module hfps_pcache_add #(
    parameter  int unsigned WIDTH  = 34,
    localparam int unsigned Levels = $clog2(WIDTH)
) (
    input  logic [WIDTH-1:0] a_i,
    input  logic [WIDTH-1:0] b_i,
    output logic [WIDTH-1:0] sum_o
);

  // the carries are written out as a Kogge-Stone tree, because synthesis turned a plain or carry
  // select add of this width into a ripple chain that did not fit the clock
  logic [  Levels:0][WIDTH-1:0] g;
  logic [Levels-1:0][WIDTH-1:0] p;
  logic [ WIDTH-1:0]            carry;

  assign g[0] = a_i & b_i;
  assign p[0] = a_i ^ b_i;

  for (genvar k = 1; k <= Levels; k++) begin : g_level
    localparam int unsigned Span = 1 << (k - 1);

    assign g[k][Span-1:0] = g[k-1][Span-1:0];
    assign g[k][WIDTH-1:Span] = g[k-1][WIDTH-1:Span]
        | (p[k-1][WIDTH-1:Span] & g[k-1][WIDTH-1-Span:0]);

    if (k < Levels) begin : g_propagate
      assign p[k][Span-1:0] = p[k-1][Span-1:0];
      assign p[k][WIDTH-1:Span] = p[k-1][WIDTH-1:Span] & p[k-1][WIDTH-1-Span:0];
    end
  end

  assign carry = {g[Levels][WIDTH-2:0], 1'b0};
  assign sum_o = p[0] ^ carry;

endmodule
