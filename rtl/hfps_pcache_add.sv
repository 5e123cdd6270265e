module hfps_pcache_add #(
    parameter  int unsigned WIDTH    = 34,
    localparam int unsigned LowBits  = WIDTH / 2,
    localparam int unsigned HighBits = WIDTH - LowBits
) (
    input  logic [WIDTH-1:0] a_i,
    input  logic [WIDTH-1:0] b_i,
    output logic [WIDTH-1:0] sum_o
);

  // Carry select: the upper half is added with and without a carry while the lower half settles,
  // because a plain ripple adder of this width does not fit the clock.
  logic [LowBits:0] low;
  logic [HighBits-1:0] high;
  logic [HighBits-1:0] high_carry;

  assign low        = {1'b0, a_i[LowBits-1:0]} + {1'b0, b_i[LowBits-1:0]};
  assign high       = a_i[WIDTH-1:LowBits] + b_i[WIDTH-1:LowBits];
  assign high_carry = a_i[WIDTH-1:LowBits] + b_i[WIDTH-1:LowBits] + 1'b1;
  assign sum_o      = {low[LowBits] ? high_carry : high, low[LowBits-1:0]};

endmodule
