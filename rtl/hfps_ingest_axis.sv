module hfps_ingest_axis #(
    parameter int unsigned WIDTH = 15
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    flush_i,
    input  logic                    valid_i,
    input  hfps_pkg::fp32_t         raw_i,
    input  logic                    int16_i,
    input  logic signed [      9:0] bias_i,
    input  logic signed [     15:0] origin_i,
    output logic                    valid_o,
    output logic        [WIDTH-1:0] coord_o,
    output logic                    special_o,
    output logic                    crop_o
);

  localparam int unsigned MantBits = 24;
  localparam int unsigned GuardBits = 26;
  localparam int unsigned ShiftBits = MantBits + GuardBits;
  localparam int unsigned MagBits = 18;
  localparam int unsigned ValueBits = 19;
  localparam int unsigned LimitBits = 17;

  logic        [          7:0] exponent;
  logic        [          7:0] exponent_min1;

  // stage 1: decode
  logic                        s1_valid_q;
  logic                        s1_sign_q;
  logic                        s1_special_q;
  logic                        s1_int16_q;
  logic        [ MantBits-1:0] s1_mant_q;
  logic signed [          9:0] s1_rshift_q;
  logic signed [         15:0] s1_int_q;

  // stage 2: align
  logic                        s2_valid_q;
  logic                        s2_sign_q;
  logic                        s2_special_q;
  logic                        s2_int16_q;
  logic                        s2_huge_q;
  logic        [ MantBits-1:0] s2_whole_q;
  logic                        s2_round_up_q;
  logic signed [         15:0] s2_int_q;
  logic        [          4:0] shift;
  logic        [ShiftBits-1:0] aligned;
  logic                        guard;
  logic                        sticky;

  // stage 3: round
  logic                        s3_valid_q;
  logic                        s3_sign_q;
  logic                        s3_special_q;
  logic                        s3_int16_q;
  logic                        s3_huge_q;
  logic        [ MantBits-1:0] s3_mag_q;
  logic signed [         15:0] s3_int_q;

  // stage 4: sign
  logic                        s4_valid_q;
  logic                        s4_special_q;
  logic                        s4_huge_q;
  logic signed [ValueBits-1:0] s4_value_q;
  logic signed [ValueBits-1:0] magnitude;

  // stage 5: origin
  logic                        s5_valid_q;
  logic                        s5_special_q;
  logic                        s5_huge_q;
  logic signed [ValueBits-1:0] s5_coord_q;

  assign exponent = raw_i.exponent;
  assign exponent_min1 = (exponent == 8'd0) ? 8'd1 : exponent;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
      s5_valid_q <= 1'b0;
    end else if (flush_i) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
      s5_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= valid_i;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
      s4_valid_q <= s3_valid_q;
      s5_valid_q <= s4_valid_q;
    end
  end

  // value is mant * 2^-rshift with rshift = 150 - s - max(e, 1)
  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      s1_sign_q    <= raw_i.sign;
      s1_special_q <= !int16_i && (exponent == 8'hFF);
      s1_int16_q   <= int16_i;
      s1_mant_q    <= {exponent != 8'd0, raw_i.fraction};
      s1_rshift_q  <= bias_i - signed'({2'b00, exponent_min1});
      s1_int_q     <= signed'(raw_i[15:0]);
    end
  end

  // a shift of 26 or more leaves zero with a clear guard bit, so clamp at 31
  assign shift   = (s1_rshift_q > 10'sd31) ? 5'd31 : s1_rshift_q[4:0];
  assign aligned = {s1_mant_q, GuardBits'(0)} >> shift;
  assign guard   = aligned[GuardBits-1];
  assign sticky  = |aligned[GuardBits-2:0];

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_sign_q     <= s1_sign_q;
      s2_special_q  <= s1_special_q;
      s2_int16_q    <= s1_int16_q;
      s2_huge_q     <= !s1_int16_q && (s1_rshift_q <= 10'sd0);
      s2_whole_q    <= aligned[ShiftBits-1:GuardBits];
      s2_round_up_q <= guard && (sticky || aligned[GuardBits]);
      s2_int_q      <= s1_int_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      s3_sign_q    <= s2_sign_q;
      s3_special_q <= s2_special_q;
      s3_int16_q   <= s2_int16_q;
      s3_huge_q    <= s2_huge_q;
      s3_mag_q     <= s2_whole_q + MantBits'(s2_round_up_q);
      s3_int_q     <= s2_int_q;
    end
  end

  assign magnitude = signed'({1'b0, s3_mag_q[MagBits-1:0]});

  always_ff @(posedge clk_i) begin
    if (s3_valid_q) begin
      s4_special_q <= s3_special_q;
      s4_huge_q    <= s3_huge_q || (!s3_int16_q && (s3_mag_q[MantBits-1:LimitBits] != '0));
      if (s3_int16_q) begin
        s4_value_q <= ValueBits'(s3_int_q);
      end else if (s3_sign_q) begin
        s4_value_q <= -magnitude;
      end else begin
        s4_value_q <= magnitude;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s4_valid_q) begin
      s5_special_q <= s4_special_q;
      s5_huge_q    <= s4_huge_q;
      s5_coord_q   <= s4_value_q - ValueBits'(origin_i);
    end
  end

  assign valid_o = s5_valid_q;
  assign coord_o = s5_coord_q[WIDTH-1:0];
  assign special_o = s5_special_q;
  assign crop_o = s5_huge_q || (s5_coord_q[ValueBits-1:WIDTH] != '0);

`ifndef SYNTHESIS
  a_out_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> !$isunknown(
      {special_o, crop_o}
  ));
  a_value_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s4_valid_q && !s4_huge_q |-> (s4_value_q < 19'sd131072) && (s4_value_q > -19'sd131072));
`endif

endmodule
