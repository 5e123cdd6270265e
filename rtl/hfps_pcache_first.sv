module hfps_pcache_first #(
    parameter  int unsigned WIDTH     = 64,
    localparam int unsigned IndexBits = $clog2(WIDTH)
) (
    input  logic [    WIDTH-1:0] bits_i,
    output logic                 found_o,
    output logic [IndexBits-1:0] index_o
);

  // lowest set bit tree
  logic [IndexBits:0][WIDTH-1:0]                found;
  logic [IndexBits:0][WIDTH-1:0][IndexBits-1:0] index;

  always_comb begin
    found = '0;
    index = '0;
    found[0] = bits_i;
    for (int k = 1; k <= IndexBits; k++) begin
      for (int n = 0; n < (WIDTH >> k); n++) begin
        found[k][n] = found[k-1][2*n] || found[k-1][2*n+1];
        if (found[k-1][2*n]) begin
          index[k][n] = index[k-1][2*n];
        end else begin
          index[k][n] = index[k-1][2*n+1] | IndexBits'(1 << (k - 1));
        end
      end
    end
    found_o = found[IndexBits][0];
    index_o = index[IndexBits][0];
  end

  if (2 ** IndexBits != WIDTH) begin : g_width_check
    $error("the search tree needs a power-of-two width");
  end

endmodule
