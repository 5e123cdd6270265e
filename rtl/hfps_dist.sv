module hfps_dist
  import hfps_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    // shadows the package default
    parameter cfg_t CFG = hfps_pkg::CFG,
    /* verilator lint_on VARHIDDEN */
    parameter type query_t = hfps_pkg::query_t,
    parameter type page_dlv_t = hfps_pkg::page_dlv_t,
    parameter type page_ret_t = hfps_pkg::page_ret_t,
    parameter type blkmax_t = hfps_pkg::blkmax_t,
    parameter type cand_t = hfps_pkg::cand_t,
    parameter type thresh_t = hfps_pkg::thresh_t
) (
    input  logic                   clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // sampled by disable iff
    input  logic                   rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                   clear_i,
    input  logic                   discard_i,
    input  logic                   qry_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // k unused here
    input  query_t                 qry_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   dlv_valid_i,
    output logic                   dlv_ready_o,
    input  page_dlv_t              dlv_i,
    output logic                   ret_valid_o,
    input  logic                   ret_ready_i,
    output page_ret_t              ret_o,
    output logic                   upd_valid_o,
    input  logic                   upd_ready_i,
    output blkmax_t                upd_o,
    output logic                   retire_valid_o,
    output tag_t                   retire_tag_o,
    output logic                   cand_valid_o,
    input  logic                   cand_ready_i,
    output cand_t                  cand_o,
    input  thresh_t                thresh_i,
    output logic      [LaneBits:0] evals_o,
    output logic                   busy_o
);

  localparam int unsigned NumLanes = CFG.lanes;
  localparam int unsigned AxisBits = XBits;
  localparam int unsigned SquareBits = 2 * AxisBits;
  localparam int unsigned PieceBits = (AxisBits + 2) / 3;
  localparam int unsigned ProductBits = 2 * PieceBits;
  localparam int unsigned RecordDepth = 2;
  // the sum stage also holds a carry-save row ahead of its add, so it takes
  // the shorter part
  localparam int unsigned LowBits = 12;
  localparam int unsigned HighBits = DistBits - LowBits;
  localparam int unsigned ChunkBits = 7;
  localparam int unsigned LanesPerCenter = 2;
  localparam int unsigned CenterCopies = (NumLanes + LanesPerCenter - 1) / LanesPerCenter;
  localparam int unsigned Chunks = 1 << $clog2(($bits(key_t) + ChunkBits - 1) / ChunkBits);

  typedef logic [AxisBits-1:0] axis_t;
  typedef logic [SquareBits-1:0] square_t;
  typedef logic [IdxBits-1:0] index_t;

  // query kept per tag
  typedef struct packed {
    mode_e  mode;
    index_t center_index;
    coord_t center;
    dist_t  bound;
  } query_entry_t;

  // page fields
  typedef struct packed {
    tag_t                tag;
    logic [LineBits-1:0] line;
    page_t               page;
    mask_t               mask;
    mode_e               mode;
    index_t              center_index;
    dist_t               bound;
  } page_info_t;

  // both differences of an axis, taken apart so that synthesis does not chain
  // the negation behind the borrow
  typedef struct packed {
    logic  negative;
    axis_t forward;
    axis_t backward;
  } span_t;

  typedef struct packed {
    span_t  dx;
    span_t  dy;
    span_t  dz;
    index_t index;
    coord_t pos;
    dist_t  dval;
  } diff_lane_t;

  // partial products per axis
  typedef struct packed {
    logic [3*ProductBits-1:0] squares;
    logic [2*ProductBits-1:0] cross_near;
    logic [ProductBits-1:0]   cross_far;
  } partial_t;

  typedef struct packed {
    partial_t px;
    partial_t py;
    partial_t pz;
    index_t   index;
    coord_t   pos;
    dist_t    dval;
  } mul_lane_t;

  typedef struct packed {
    square_t sx;
    square_t sy;
    square_t sz;
    index_t  index;
    coord_t  pos;
    dist_t   dval;
  } square_lane_t;

  typedef struct packed {
    logic [HighBits-1:0] partial_high;
    logic [HighBits-1:0] carry_high;
    logic [LowBits:0]    low;
    logic [LowBits:0]    low_plus;
    logic                lower;
    index_t              index;
    coord_t              pos;
    dist_t               dval;
  } sum_lane_t;

  typedef struct packed {
    dist_t  distance;
    dist_t  dist_plus;
    logic   lower;
    logic   center;
    logic   keyed;
    index_t index;
    coord_t pos;
    dist_t  dval;
  } dist_lane_t;

  // block maximum candidate
  typedef struct packed {
    key_t   key;
    coord_t pos;
  } node_t;

  typedef logic [3:0] cross_t;

  // new D or candidate distance
  typedef struct packed {
    page_info_t            info;
    mask_t                 change;
    mask_t                 cand;
    dist_t [NumLanes-1:0]  dval;
    index_t [NumLanes-1:0] index;
  } result_t;

  function automatic span_t span(axis_t a, axis_t b);
    logic [AxisBits:0] forward;
    forward = {1'b0, a} - {1'b0, b};
    return '{negative: forward[AxisBits], forward: axis_t'(forward), backward: b - a};
  endfunction

  function automatic axis_t magnitude(span_t s);
    return s.negative ? s.backward : s.forward;
  endfunction

  // the difference is cut in three so that every product is small, which moves
  // most of the carries to the sum of the second stage
  function automatic partial_t partials(axis_t a);
    partial_t p;
    logic [3*PieceBits-1:0] wide;
    logic [ProductBits-1:0] piece[3];
    wide = (3 * PieceBits)'(a);
    for (int k = 0; k < 3; k++) begin
      piece[k] = ProductBits'(wide[k*PieceBits+:PieceBits]);
      p.squares[k*ProductBits+:ProductBits] = piece[k] * piece[k];
    end
    p.cross_near = {piece[2] * piece[1], piece[1] * piece[0]};
    p.cross_far  = piece[2] * piece[0];
    return p;
  endfunction

  function automatic square_t combine(partial_t p);
    return square_t'(p.squares) + (square_t'(p.cross_near) << (PieceBits + 1))
        + (square_t'(p.cross_far) << (2 * PieceBits + 1));
  endfunction

  function automatic dist_t majority(dist_t a, dist_t b, dist_t c);
    return (a & b) | (a & c) | (b & c);
  endfunction

  // chunked wide compare, the chunk results merged as a tree; also used on
  // narrower values zero-extended
  function automatic logic greater(logic [KeyBits-1:0] a, logic [KeyBits-1:0] b);
    logic [Chunks*ChunkBits-1:0] wide_a;
    logic [Chunks*ChunkBits-1:0] wide_b;
    logic [Chunks-1:0] more;
    logic [Chunks-1:0] same;
    wide_a = (Chunks * ChunkBits)'(a);
    wide_b = (Chunks * ChunkBits)'(b);
    for (int k = 0; k < Chunks; k++) begin
      more[k] = wide_a[k*ChunkBits+:ChunkBits] > wide_b[k*ChunkBits+:ChunkBits];
      same[k] = wide_a[k*ChunkBits+:ChunkBits] == wide_b[k*ChunkBits+:ChunkBits];
    end
    for (int width = Chunks / 2; width >= 1; width = width / 2) begin
      for (int k = 0; k < width; k++) begin
        more[k] = more[2*k+1] || (same[2*k+1] && more[2*k]);
        same[k] = same[2*k+1] && same[2*k];
      end
    end
    return more[0];
  endfunction

  function automatic node_t max_node(node_t a, node_t b);
    return greater(b.key, a.key) ? b : a;
  endfunction

  // bit {w1, w0} tells whether the winner of (c, d) beats the winner of (a, b)
  function automatic cross_t cross_greater(key_t a, key_t b, key_t c, key_t d);
    cross_t result;
    result[0] = greater(c, a);
    result[1] = greater(c, b);
    result[2] = greater(d, a);
    result[3] = greater(d, b);
    return result;
  endfunction

  // d + 1 < D with d = p + c, taken from the carry-save pair a stage before the
  // sum. D + ~p + ~c reaches 2^33 exactly when D >= d + 2, and with the third
  // row folded in as s + 2m that is 2m > ~s over 33 bits.
  function automatic logic below_bound(dist_t p, dist_t c, dist_t bound);
    dist_t s;
    dist_t m;
    s = bound ^ ~p ^ ~c;
    m = majority(bound, ~p, ~c);
    return greater(KeyBits'({m, 1'b0}), KeyBits'({1'b1, ~s}));
  endfunction

  function automatic logic [LaneBits:0] popcount(mask_t m);
    logic [LaneBits:0] n;
    n = '0;
    for (int i = 0; i < NumLanes; i++) begin
      n = n + (LaneBits + 1)'(m[i]);
    end
    return n;
  endfunction

  // one copy of the stall for each pipeline stage, in stage order
  localparam int unsigned Stages = 10;
  logic [Stages-1:0] run;

  // query table
  query_entry_t query_q[Queries];
  query_entry_t query_sel;

  always_ff @(posedge clk_i) begin
    if (qry_valid_i) begin
      query_q[qry_i.tag] <= '{
          mode: qry_i.mode,
          center_index: qry_i.center.index,
          center: qry_i.center.pos,
          bound: qry_i.bound
      };
    end
  end

  assign query_sel = query_q[dlv_i.tag];

  // input stage
  logic                          in_valid_q;
  page_info_t                    in_info_q;
  // one copy of the center for every two lanes, kept apart in synthesis to cut
  // the fanout of each bit
  (* keep *)
  coord_t     [CenterCopies-1:0] in_center_q;
  point_t     [    NumLanes-1:0] in_slot_q;
  dist_t      [    NumLanes-1:0] in_dval_q;
  logic                          dlv_fire;
  logic                          alive_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  assign dlv_ready_o = alive_q && run[0] && !clear_i;
  assign dlv_fire = dlv_valid_i && dlv_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else if (clear_i) begin
      in_valid_q <= 1'b0;
    end else if (run[0]) begin
      in_valid_q <= dlv_fire;
    end
  end

  // the input registers load in every running cycle and are read only with
  // in_valid_q, which keeps the handshake off their wide enable, and so do the
  // registers of the tree with their valids
  always_ff @(posedge clk_i) begin
    if (run[0]) begin
      in_info_q <= '{
          tag: dlv_i.tag,
          line: dlv_i.line,
          page: dlv_i.page,
          mask: dlv_i.mask,
          mode: query_sel.mode,
          center_index: query_sel.center_index,
          bound: query_sel.bound
      };
      in_center_q <= {CenterCopies{query_sel.center}};
      in_slot_q <= dlv_i.slot;
      in_dval_q <= dlv_i.dval;
    end
  end

  // axis differences
  logic                      diff_valid_q;
  page_info_t                diff_info_q;
  diff_lane_t [NumLanes-1:0] diff_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      diff_valid_q <= 1'b0;
    end else if (clear_i) begin
      diff_valid_q <= 1'b0;
    end else if (run[1]) begin
      diff_valid_q <= in_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (run[1] && in_valid_q) begin
      diff_info_q <= in_info_q;
      for (int i = 0; i < NumLanes; i++) begin
        diff_q[i].dx <= span(axis_t'(in_slot_q[i].pos.x), axis_t'(in_center_q[i/LanesPerCenter].x));
        diff_q[i].dy <= span(axis_t'(in_slot_q[i].pos.y), axis_t'(in_center_q[i/LanesPerCenter].y));
        diff_q[i].dz <= span(axis_t'(in_slot_q[i].pos.z), axis_t'(in_center_q[i/LanesPerCenter].z));
        diff_q[i].index <= in_slot_q[i].index;
        diff_q[i].pos <= in_slot_q[i].pos;
        diff_q[i].dval <= in_dval_q[i];
      end
    end
  end

  // multiply, partial products
  logic                      mul_valid_q;
  page_info_t                mul_info_q;
  mul_lane_t  [NumLanes-1:0] mul_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_valid_q <= 1'b0;
    end else if (clear_i) begin
      mul_valid_q <= 1'b0;
    end else if (run[2]) begin
      mul_valid_q <= diff_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (run[2] && diff_valid_q) begin
      mul_info_q <= diff_info_q;
      for (int i = 0; i < NumLanes; i++) begin
        mul_q[i].px <= partials(magnitude(diff_q[i].dx));
        mul_q[i].py <= partials(magnitude(diff_q[i].dy));
        mul_q[i].pz <= partials(magnitude(diff_q[i].dz));
        mul_q[i].index <= diff_q[i].index;
        mul_q[i].pos <= diff_q[i].pos;
        mul_q[i].dval <= diff_q[i].dval;
      end
    end
  end

  // multiply, sum of partial products
  logic                        square_valid_q;
  page_info_t                  square_info_q;
  square_lane_t [NumLanes-1:0] square_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      square_valid_q <= 1'b0;
    end else if (clear_i) begin
      square_valid_q <= 1'b0;
    end else if (run[3]) begin
      square_valid_q <= mul_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (run[3] && mul_valid_q) begin
      square_info_q <= mul_info_q;
      for (int i = 0; i < NumLanes; i++) begin
        square_q[i].sx <= combine(mul_q[i].px);
        square_q[i].sy <= combine(mul_q[i].py);
        square_q[i].sz <= combine(mul_q[i].pz);
        square_q[i].index <= mul_q[i].index;
        square_q[i].pos <= mul_q[i].pos;
        square_q[i].dval <= mul_q[i].dval;
      end
    end
  end

  // squares and low half
  logic                      sum_valid_q;
  page_info_t                sum_info_q;
  sum_lane_t  [NumLanes-1:0] sum_q;
  dist_t      [NumLanes-1:0] partial;
  dist_t      [NumLanes-1:0] carry;

  for (genvar i = 0; i < NumLanes; i++) begin : g_carry_save
    assign partial[i] = dist_t'(square_q[i].sx) ^ dist_t'(square_q[i].sy) ^ dist_t'(square_q[i].sz);
    assign carry[i] = majority(
        dist_t'(square_q[i].sx), dist_t'(square_q[i].sy), dist_t'(square_q[i].sz)
    ) << 1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q <= 1'b0;
    end else if (clear_i) begin
      sum_valid_q <= 1'b0;
    end else if (run[4]) begin
      sum_valid_q <= square_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (run[4] && square_valid_q) begin
      sum_info_q <= square_info_q;
      for (int i = 0; i < NumLanes; i++) begin
        sum_q[i].partial_high <= partial[i][DistBits-1:LowBits];
        sum_q[i].carry_high <= carry[i][DistBits-1:LowBits];
        sum_q[i].low <= (LowBits + 1)'(partial[i][LowBits-1:0])
            + (LowBits + 1)'(carry[i][LowBits-1:0]);
        sum_q[i].low_plus <= (LowBits + 1)'(partial[i][LowBits-1:0])
            + (LowBits + 1)'(carry[i][LowBits-1:0]) + 1'b1;
        sum_q[i].lower <= below_bound(partial[i], carry[i], square_q[i].dval);
        sum_q[i].index <= square_q[i].index;
        sum_q[i].pos <= square_q[i].pos;
        sum_q[i].dval <= square_q[i].dval;
      end
    end
  end

  // high half, both biases
  logic                        dist_valid_q;
  page_info_t                  dist_info_q;
  dist_lane_t [  NumLanes-1:0] dist_q;
  // per lane pair, whether the upper lane's key wins on equal D
  logic       [NumLanes/2-1:0] dist_tie_q;
  index_t     [  NumLanes-1:0] sum_tie_index;

  for (genvar i = 0; i < NumLanes; i++) begin : g_tie_index
    assign sum_tie_index[i] = sum_info_q.mode == ModeFps && sum_info_q.mask[i] ? ~sum_q[i].index : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dist_valid_q <= 1'b0;
    end else if (clear_i) begin
      dist_valid_q <= 1'b0;
    end else if (run[5]) begin
      dist_valid_q <= sum_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (run[5] && sum_valid_q) begin
      dist_info_q <= sum_info_q;
      for (int i = 0; i < NumLanes; i++) begin
        dist_q[i].distance <= {
          sum_q[i].partial_high + sum_q[i].carry_high + HighBits'(sum_q[i].low[LowBits]),
          sum_q[i].low[LowBits-1:0]
        };
        dist_q[i].dist_plus <= {
          sum_q[i].partial_high + sum_q[i].carry_high + HighBits'(sum_q[i].low_plus[LowBits]),
          sum_q[i].low_plus[LowBits-1:0]
        };
        dist_q[i].lower <= sum_q[i].lower;
        dist_q[i].center <= sum_q[i].index == sum_info_q.center_index;
        dist_q[i].keyed <= sum_info_q.mode == ModeFps && sum_info_q.mask[i];
        dist_q[i].index <= sum_q[i].index;
        dist_q[i].pos <= sum_q[i].pos;
        dist_q[i].dval <= sum_q[i].dval;
      end
      for (int i = 0; i < NumLanes / 2; i++) begin
        dist_tie_q[i] <= greater(KeyBits'(sum_tie_index[2*i+1]), KeyBits'(sum_tie_index[2*i]));
      end
    end
  end

  // update rule and grouping match
  logic                     cmp_valid_q;
  result_t                  cmp_q;
  node_t   [  NumLanes-1:0] cmp_node_q;
  logic    [NumLanes/2-1:0] cmp_pick_q;
  result_t                  cmp_next;
  node_t   [  NumLanes-1:0] cmp_node_next;
  logic    [NumLanes/2-1:0] cmp_pick_next;

  always_comb begin
    logic  fps;
    logic  ball;
    logic  lower;
    logic  center;
    dist_t dval_new;
    fps = dist_info_q.mode == ModeFps;
    ball = dist_info_q.mode == ModeBall;
    cmp_next.info = dist_info_q;
    cmp_next.change = '0;
    cmp_next.cand = '0;
    for (int i = 0; i < NumLanes; i++) begin
      lower  = dist_q[i].lower;
      center = dist_q[i].center;
      if (center) begin
        dval_new = '0;
      end else if (lower) begin
        dval_new = dist_q[i].dist_plus;
      end else begin
        dval_new = dist_q[i].dval;
      end

      cmp_next.index[i] = dist_q[i].index;
      cmp_node_next[i].pos = dist_q[i].pos;
      cmp_node_next[i].key = '0;
      if (dist_q[i].keyed) begin
        cmp_node_next[i].key = '{dval: dval_new, nindex: ~dist_q[i].index};
      end
      if (fps) begin
        cmp_next.dval[i]   = dist_info_q.mask[i] ? dval_new : dist_q[i].dval;
        cmp_next.change[i] = dist_info_q.mask[i] && (center ? dist_q[i].dval != '0 : lower);
      end else begin
        cmp_next.dval[i] = ball ? '0 : dist_q[i].distance;
        cmp_next.cand[i] = dist_info_q.mask[i] &&
            (!ball || greater(KeyBits'(dist_info_q.bound), KeyBits'(dist_q[i].distance)));
      end
    end

    // only the D part of each pair is compared here, the index part was
    // compared a stage ahead
    for (int i = 0; i < NumLanes / 2; i++) begin
      cmp_pick_next[i] =
          greater(KeyBits'(cmp_node_next[2*i+1].key.dval), KeyBits'(cmp_node_next[2*i].key.dval)) ||
          (cmp_node_next[2*i+1].key.dval == cmp_node_next[2*i].key.dval && dist_tie_q[i]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_valid_q <= 1'b0;
    end else if (clear_i) begin
      cmp_valid_q <= 1'b0;
    end else if (run[6]) begin
      cmp_valid_q <= dist_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (run[6] && dist_valid_q) begin
      cmp_q <= cmp_next;
      cmp_node_q <= cmp_node_next;
      cmp_pick_q <= cmp_pick_next;
    end
  end

  // block maximum tree
  // each stage also compares the nodes that can meet in the next stage, and
  // that stage picks the result with its registered winner bits, so no wide
  // select waits on a key compare
  logic                     tree1_valid_q;
  result_t                  tree1_q;
  node_t   [NumLanes/2-1:0] tree1_node_q;
  logic    [NumLanes/2-1:0] tree1_pick_q;
  cross_t  [NumLanes/4-1:0] tree1_cross_q;
  logic                     tree2_valid_q;
  result_t                  tree2_q;
  node_t   [NumLanes/4-1:0] tree2_node_q;
  logic    [NumLanes/4-1:0] tree2_pick_q;
  cross_t  [NumLanes/8-1:0] tree2_cross_q;
  logic                     tree3_valid_q;
  result_t                  tree3_q;
  node_t   [NumLanes/8-1:0] tree3_node_q;
  logic    [NumLanes/8-1:0] tree3_pick_q;
  cross_t                   tree3_cross_q;

  node_t   [NumLanes/2-1:0] tree1_node_next;
  cross_t  [NumLanes/4-1:0] tree1_cross_next;
  logic    [NumLanes/4-1:0] tree2_pick;
  node_t   [NumLanes/4-1:0] tree2_node_next;
  cross_t  [NumLanes/8-1:0] tree2_cross_next;
  logic    [NumLanes/8-1:0] tree3_pick;
  node_t   [NumLanes/8-1:0] tree3_node_next;
  cross_t                   tree3_cross_next;
  logic                     best_pick;

  always_comb begin
    for (int i = 0; i < NumLanes / 2; i++) begin
      tree1_node_next[i] = cmp_pick_q[i] ? cmp_node_q[2*i+1] : cmp_node_q[2*i];
    end
    for (int i = 0; i < NumLanes / 4; i++) begin
      tree1_cross_next[i] = cross_greater(cmp_node_q[4*i].key, cmp_node_q[4*i+1].key,
                                          cmp_node_q[4*i+2].key, cmp_node_q[4*i+3].key);
    end

    for (int i = 0; i < NumLanes / 4; i++) begin
      tree2_pick[i] = tree1_cross_q[i][{tree1_pick_q[2*i+1], tree1_pick_q[2*i]}];
      tree2_node_next[i] = tree2_pick[i] ? tree1_node_q[2*i+1] : tree1_node_q[2*i];
    end
    for (int i = 0; i < NumLanes / 8; i++) begin
      tree2_cross_next[i] = cross_greater(
        tree1_node_q[4*i].key,
        tree1_node_q[4*i+1].key,
        tree1_node_q[4*i+2].key,
        tree1_node_q[4*i+3].key
      );
    end

    for (int i = 0; i < NumLanes / 8; i++) begin
      tree3_pick[i] = tree2_cross_q[i][{tree2_pick_q[2*i+1], tree2_pick_q[2*i]}];
      tree3_node_next[i] = tree3_pick[i] ? tree2_node_q[2*i+1] : tree2_node_q[2*i];
    end
    tree3_cross_next = cross_greater(tree2_node_q[0].key, tree2_node_q[1].key, tree2_node_q[2].key,
                                     tree2_node_q[3].key);

    best_pick = tree3_cross_q[{tree3_pick_q[1], tree3_pick_q[0]}];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tree1_valid_q <= 1'b0;
      tree2_valid_q <= 1'b0;
      tree3_valid_q <= 1'b0;
    end else if (clear_i) begin
      tree1_valid_q <= 1'b0;
      tree2_valid_q <= 1'b0;
      tree3_valid_q <= 1'b0;
    end else if (run[7]) begin
      tree1_valid_q <= cmp_valid_q;
      tree2_valid_q <= tree1_valid_q;
      tree3_valid_q <= tree2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (run[7]) begin
      tree1_q <= cmp_q;
      tree1_node_q <= tree1_node_next;
      tree1_pick_q <= cmp_pick_q;
      tree1_cross_q <= tree1_cross_next;
    end
    if (run[8]) begin
      tree2_q <= tree1_q;
      tree2_node_q <= tree2_node_next;
      tree2_pick_q <= tree2_pick;
      tree2_cross_q <= tree2_cross_next;
    end
    if (run[9]) begin
      tree3_q <= tree2_q;
      tree3_node_q <= tree3_node_next;
      tree3_pick_q <= tree3_pick;
      tree3_cross_q <= tree3_cross_next;
    end
  end

  // nothing leaves for hierarchy or selectors while discarding, but the line
  // still goes back unmodified so every delivered page gets its ret
  logic  out_busy;
  logic  fps_page;
  node_t best;

  assign fps_page = tree3_q.info.mode == ModeFps;
  assign best = best_pick ? tree3_node_q[1] : tree3_node_q[0];

  hfps_dist_out #(
      .page_ret_t  (page_ret_t),
      .blkmax_t    (blkmax_t),
      .cand_t      (cand_t),
      .thresh_t    (thresh_t),
      .DEPTH       (RecordDepth),
      .READY_COPIES(Stages)
  ) u_out (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_i),
      .discard_i     (discard_i),
      .push_i        (tree3_valid_q && run[9]),
      .ready_o       (run),
      .tag_i         (tree3_q.info.tag),
      .line_i        (tree3_q.info.line),
      .page_i        (tree3_q.info.page),
      .fps_i         (fps_page),
      .write_i       (fps_page && |tree3_q.change && !discard_i),
      .cand_i        (discard_i ? '0 : tree3_q.cand),
      .dval_i        (tree3_q.dval),
      .index_i       (tree3_q.index),
      .best_key_i    (best.key),
      .best_pos_i    (best.pos),
      .ret_valid_o   (ret_valid_o),
      .ret_ready_i   (ret_ready_i),
      .ret_o         (ret_o),
      .upd_valid_o   (upd_valid_o),
      .upd_ready_i   (upd_ready_i),
      .upd_o         (upd_o),
      .cand_valid_o  (cand_valid_o),
      .cand_ready_i  (cand_ready_i),
      .cand_o        (cand_o),
      .thresh_i      (thresh_i),
      .retire_valid_o(retire_valid_o),
      .retire_tag_o  (retire_tag_o),
      .busy_o        (out_busy)
  );

  // evaluation count
  logic [LaneBits:0] evals_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evals_q <= '0;
    end else if (clear_i) begin
      evals_q <= '0;
    end else if (run[0] && in_valid_q && in_info_q.mode == ModeFps) begin
      evals_q <= popcount(in_info_q.mask);
    end else begin
      evals_q <= '0;
    end
  end

  assign evals_o = evals_q;

  // clock enable hold
  assign busy_o = in_valid_q || diff_valid_q || mul_valid_q || square_valid_q || sum_valid_q
               || dist_valid_q || cmp_valid_q || tree1_valid_q || tree2_valid_q
               || tree3_valid_q || out_busy || evals_q != '0;

`ifndef SYNTHESIS
  // verilog_format: off
  int unsigned pages_open;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pages_open <= 0;
    end else if (clear_i) begin
      pages_open <= 0;
    end else begin
      pages_open <= pages_open + (dlv_fire ? 1 : 0) - (retire_valid_o ? 1 : 0);
    end
  end

  initial begin
    a_lanes: assert (NumLanes == Lanes && NumLanes == 16);
  end

  a_ctrl_known: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({dlv_valid_i, qry_valid_i, clear_i, discard_i, evals_o, busy_o}));
  a_retire_after_page: assert property (@(posedge clk_i) disable iff (!rst_ni)
    retire_valid_o |-> pages_open > 0);
  a_idle_means_retired: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !busy_o |-> pages_open == 0);
  a_query_first: assert property (@(posedge clk_i) disable iff (!rst_ni)
    qry_valid_i && dlv_valid_i |-> qry_i.tag != dlv_i.tag);
  // A register whose reset was low from the start of simulation never saw a reset edge, so it
  // takes its reset value only at the first clock edge. The check waits for that edge.
  // the initial value is what the check needs, so it stays beside the clocked write
  /* verilator lint_off PROCASSINIT */
  logic reset_edge_q = 1'b0;
  /* verilator lint_on PROCASSINIT */
  always_ff @(posedge clk_i) reset_edge_q <= !rst_ni;

  a_reset_closed: assert property (@(posedge clk_i)
    !rst_ni && reset_edge_q |-> !dlv_ready_o);
  a_evals_range: assert property (@(posedge clk_i) disable iff (!rst_ni)
    evals_o <= (LaneBits + 1)'(NumLanes));

  for (genvar i = 0; i < NumLanes; i++) begin : g_early_check
    a_lower: assert property (@(posedge clk_i) disable iff (!rst_ni)
      dist_valid_q && dist_q[i].keyed
          |-> dist_q[i].lower == (dist_q[i].dist_plus < dist_q[i].dval));
    a_center: assert property (@(posedge clk_i) disable iff (!rst_ni)
      dist_valid_q && dist_q[i].keyed
          |-> dist_q[i].center == (dist_q[i].index == dist_info_q.center_index));
    a_keyed: assert property (@(posedge clk_i) disable iff (!rst_ni)
      dist_valid_q |-> dist_q[i].keyed == (dist_info_q.mode == ModeFps && dist_info_q.mask[i]));
  end
  for (genvar i = 0; i < NumLanes / 2; i++) begin : g_tree1_check
    a_tree1_max: assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmp_valid_q |-> tree1_node_next[i] == max_node(cmp_node_q[2*i], cmp_node_q[2*i+1]));
  end
  for (genvar i = 0; i < NumLanes / 4; i++) begin : g_tree2_check
    a_tree2_max: assert property (@(posedge clk_i) disable iff (!rst_ni)
      tree1_valid_q |-> tree2_node_next[i] == max_node(tree1_node_q[2*i], tree1_node_q[2*i+1]));
  end
  for (genvar i = 0; i < NumLanes / 8; i++) begin : g_tree3_check
    a_tree3_max: assert property (@(posedge clk_i) disable iff (!rst_ni)
      tree2_valid_q |-> tree3_node_next[i] == max_node(tree2_node_q[2*i], tree2_node_q[2*i+1]));
  end
  a_best_max: assert property (@(posedge clk_i) disable iff (!rst_ni)
    tree3_valid_q |-> best == max_node(tree3_node_q[0], tree3_node_q[1]));
  // verilog_format: on
`endif

endmodule
