module hfps_pcache_add #(
    parameter  int unsigned WIDTH    = 34,
    localparam int unsigned LowBits  = WIDTH / 3,
    localparam int unsigned MidBits  = WIDTH / 3,
    localparam int unsigned HighBits = WIDTH - LowBits - MidBits
) (
    input  logic [WIDTH-1:0] a_i,
    input  logic [WIDTH-1:0] b_i,
    output logic [WIDTH-1:0] sum_o
);

  // carry select in three parts: the upper two are added with and without a carry while the lower
  // one settles, because a ripple adder of this width does not fit the clock.
  logic [LowBits:0] low;
  logic [MidBits:0] mid;
  logic [MidBits:0] mid_carry;
  logic [HighBits-1:0] high;
  logic [HighBits-1:0] high_carry;
  logic [MidBits:0] mid_sum;

  assign low = {1'b0, a_i[LowBits-1:0]} + {1'b0, b_i[LowBits-1:0]};
  assign mid = {1'b0, a_i[LowBits+:MidBits]} + {1'b0, b_i[LowBits+:MidBits]};
  assign mid_carry = {1'b0, a_i[LowBits+:MidBits]} + {1'b0, b_i[LowBits+:MidBits]} + 1'b1;
  assign high = a_i[WIDTH-1:LowBits+MidBits] + b_i[WIDTH-1:LowBits+MidBits];
  assign high_carry = a_i[WIDTH-1:LowBits+MidBits] + b_i[WIDTH-1:LowBits+MidBits] + 1'b1;
  assign mid_sum = low[LowBits] ? mid_carry : mid;
  assign sum_o = {mid_sum[MidBits] ? high_carry : high, mid_sum[MidBits-1:0], low[LowBits-1:0]};

endmodule
