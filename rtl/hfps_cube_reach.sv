module hfps_cube_reach #(
    parameter hfps_pkg::cfg_t CFG = hfps_pkg::CFG,
    parameter type thresh_t = hfps_pkg::thresh_t,
    localparam int unsigned TagBits = CFG.tag_bits,
    localparam int unsigned Queries = 1 << CFG.tag_bits,
    localparam int unsigned ReachBits = 17
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         accept_i,
    input  logic            [TagBits-1:0]                tag_i,
    input  logic                                         knn_i,
    input  hfps_pkg::dist_t                              bound_i,
    input  thresh_t                                      thresh_i,
    input  logic                                         q1_valid_i,
    input  logic                                         q2_valid_i,
    input  logic            [TagBits-1:0]                q2_tag_i,
    output thresh_t                                      thresh_o,
    output hfps_pkg::dist_t [Queries-1:0]                bound_o,
    output logic            [Queries-1:0][ReachBits-1:0] reach_o,
    output logic            [Queries-1:0][ReachBits-1:0] knn_reach_o,
    output logic            [Queries-1:0]                knn_clamp_o
);

  import hfps_pkg::*;

  localparam int unsigned LengthBits = 6;

  typedef logic [TagBits-1:0] qtag_t;

  function automatic logic [LengthBits-1:0] bit_length(dist_t value);
    logic [LengthBits-1:0] length;
    length = '0;
    for (int i = 0; i < DistBits; i++) begin
      if (value[i]) begin
        length = LengthBits'(i + 1);
      end
    end
    return length;
  endfunction

  // value + 1 with its carry as a prefix tree, as the ripple chain was too slow
  function automatic dist_t increment(dist_t value);
    dist_t prefix;
    prefix = value;
    for (int step = 1; step < DistBits; step = step * 2) begin
      prefix = prefix & ((prefix << step) | dist_t'((64'd1 << step) - 64'd1));
    end
    return value ^ ((prefix << 1) | dist_t'(1));
  endfunction

  // bit length of value + 1 without its carry chain: a value that is all ones below its top bit
  // gains a bit, and all ones wraps to zero
  function automatic logic [LengthBits-1:0] bit_length_next(dist_t value);
    if (value == '1) begin
      return '0;
    end
    if (((value >> 1) & ~value) == '0) begin
      return bit_length(value) + LengthBits'(1);
    end
    return bit_length(value);
  endfunction

  // D >> e keeps only the bits below the power of two above sqrt(D), so the shifters
  // form six bits rather than the whole distance
  typedef logic [5:0] top_t;

  typedef struct packed {
    logic                  wide;
    logic [LengthBits-1:0] half;
    logic [LengthBits-1:0] scale;
    dist_t                 rest_mask;
  } reach_prep_t;

  // shift amounts of the reach, taken a cycle ahead of it
  function automatic reach_prep_t reach_prep(logic [LengthBits-1:0] length);
    reach_prep_t prep;
    prep.half = (length + LengthBits'(1)) >> 1;
    prep.wide = prep.half >= LengthBits'(3);
    prep.scale = prep.wide ? (prep.half << 1) - LengthBits'(6) : '0;
    prep.rest_mask = (dist_t'(1) << prep.scale) - dist_t'(1);
    return prep;
  endfunction

  // half-width R of the ball's box with R * R >= D, in eighths of the power of two above sqrt(D);
  // D <= s * s << e is taken on D >> e, which is below 64, and the bits shifted out
  function automatic logic [ReachBits-1:0] reach_from(logic wide, logic [LengthBits-1:0] half,
                                                      top_t top, logic rest_zero);
    logic [ReachBits-1:0] reach;
    reach = ReachBits'(1) << half;
    if (wide) begin
      for (int step = 7; step >= 4; step--) begin
        if (top < top_t'(step * step) || (top == top_t'(step * step) && rest_zero)) begin
          reach = ReachBits'(step) << (half - 3);
        end
      end
    end
    return reach;
  endfunction

  // bounds and kNN reach by tag
  thresh_t thresh_q;
  dist_t [Queries-1:0] bound_q;
  logic [Queries-1:0] knn_q;
  dist_t [Queries-1:0] test_bound_q;
  logic [Queries-1:0][LengthBits-1:0] test_length_q;
  logic [Queries-1:0][ReachBits-1:0] reach_q;
  reach_prep_t [Queries-1:0] knn_prep_q;
  top_t [Queries-1:0] knn_top_q;
  logic [Queries-1:0] knn_rest_zero_q;
  logic [Queries-1:0][ReachBits-1:0] knn_reach_q;
  logic [2:0] knn_age_q[Queries];
  logic [Queries-1:0] knn_clamp;

  // reach of the query's own bound
  dist_t q1_bound_q;
  logic [LengthBits-1:0] q1_length_q;
  reach_prep_t q1_prep;
  logic q2_wide_q;
  logic [LengthBits-1:0] q2_half_q;
  top_t q2_top_q;
  logic q2_rest_zero_q;

  always_ff @(posedge clk_i) begin
    if (accept_i) begin
      bound_q[tag_i] <= knn_i ? '1 : bound_i;
      knn_q[tag_i] <= knn_i;
    end
  end

  always_ff @(posedge clk_i) begin
    q1_bound_q <= knn_i ? '1 : bound_i;
    q1_length_q <= bit_length(bound_i);
  end

  assign q1_prep = reach_prep(q1_length_q);

  always_ff @(posedge clk_i) begin
    if (q1_valid_i) begin
      q2_wide_q <= q1_prep.wide;
      q2_half_q <= q1_prep.half;
      q2_top_q <= top_t'(q1_bound_q >> q1_prep.scale);
      q2_rest_zero_q <= (q1_bound_q & q1_prep.rest_mask) == '0;
    end

    // the reach is ready a cycle after the job is queued, before the block unit reads it
    if (q2_valid_i) begin
      reach_q[q2_tag_i] <= reach_from(q2_wide_q, q2_half_q, q2_top_q, q2_rest_zero_q);
    end
  end

  // a kNN query tests cubes and pages against its published K-th distance; the key is
  // registered on entry and dropped with the accept of its tag, as the selector drops it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      thresh_q <= '0;
    end else begin
      thresh_q <= thresh_i;
      for (int t = 0; t < Queries; t++) begin
        if (accept_i && tag_i == qtag_t'(t)) begin
          thresh_q.valid[t] <= 1'b0;
        end
      end
    end
  end

  // the bit length is registered beside the bound, so that the reach's shift starts from registers
  always_ff @(posedge clk_i) begin
    for (int t = 0; t < Queries; t++) begin
      if (knn_q[t] && thresh_q.valid[t]) begin
        test_bound_q[t]  <= increment(thresh_q.key[t].dval);
        test_length_q[t] <= bit_length_next(thresh_q.key[t].dval);
      end else begin
        test_bound_q[t]  <= bound_q[t];
        test_length_q[t] <= bit_length(bound_q[t]);
      end
    end
  end

  // half-width of the box around the published K-th distance, which bounds every later ring;
  // it follows the threshold by two cycles, so a new query's rings are not clamped until then
  always_ff @(posedge clk_i) begin
    for (int t = 0; t < Queries; t++) begin
      reach_prep_t prep;
      prep = reach_prep(test_length_q[t]);
      knn_prep_q[t] <= prep;

      // the wide shift goes with the prep, as the shift amount fans out too far to share a
      // stage with the reach compare
      knn_top_q[t] <= top_t'(test_bound_q[t] >> prep.scale);
      knn_rest_zero_q[t] <= (test_bound_q[t] & prep.rest_mask) == '0;

      knn_reach_q[t] <= reach_from(
          knn_prep_q[t].wide, knn_prep_q[t].half, knn_top_q[t], knn_rest_zero_q[t]
      );
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int t = 0; t < Queries; t++) begin
        knn_age_q[t] <= '0;
      end
    end else begin
      for (int t = 0; t < Queries; t++) begin
        if (accept_i && tag_i == qtag_t'(t)) begin
          knn_age_q[t] <= 3'd4;
        end else if (knn_age_q[t] != '0) begin
          knn_age_q[t] <= knn_age_q[t] - 3'd1;
        end
      end
    end
  end

  always_comb begin
    for (int t = 0; t < Queries; t++) begin
      knn_clamp[t] = (knn_age_q[t] == '0);
    end
  end

  assign thresh_o = thresh_q;
  assign bound_o = test_bound_q;
  assign reach_o = reach_q;
  assign knn_reach_o = knn_reach_q;
  assign knn_clamp_o = knn_clamp;

endmodule
