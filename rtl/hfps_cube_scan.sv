// disable iff samples the reset, which is also the flops' asynchronous reset
/* verilator lint_off SYNCASYNCNET */
module hfps_cube_scan #(
    parameter hfps_pkg::cfg_t CFG = hfps_pkg::CFG,
    parameter type job_t = logic,
    parameter type cube_item_t = logic,
    localparam int unsigned CubeBits = CFG.cube_bits,
    localparam int unsigned OccWordBits = CFG.cube_bits - 6,
    localparam int unsigned Queries = 1 << CFG.tag_bits,
    localparam int unsigned TagBits = CFG.tag_bits,
    localparam int unsigned AxisBits = 8,
    localparam int unsigned PosBits = 5
) (
    input  logic                                                           clk_i,
    input  logic                                                           rst_ni,
    input  logic                                                           flush_i,
    input  logic             [            2:0][         3:0]               shift_i,
    input  logic             [            2:0][         1:0]               block_bits_i,
    input  logic             [            2:0][         4:0]               block_shift_i,
    input  logic             [            2:0][AxisBits-1:0]               grid_max_i,
    input  logic             [            2:0][AxisBits-1:0][ PosBits-1:0] pos_i,
    input  hfps_pkg::coord_t [    Queries-1:0]                             center_i,
    input  hfps_pkg::dist_t  [    Queries-1:0]                             bound_i,
    input  logic             [    Queries-1:0][         2:0][AxisBits-1:0] center_cube_i,
    input  logic             [    Queries-1:0][CubeBits-1:0]               center_code_i,
    input  logic                                                           job_valid_i,
    output logic                                                           job_ready_o,
    input  job_t                                                           job_i,
    output logic                                                           occ_re_o,
    output logic             [OccWordBits-1:0]                             occ_addr_o,
    input  logic             [           63:0]                             occ_rdata_i,
    output logic                                                           cube_valid_o,
    input  logic                                                           cube_ready_i,
    output cube_item_t                                                     cube_o,
    output logic                                                           busy_o
);

  import hfps_pkg::*;

  localparam int unsigned RingBits = 8;
  localparam int unsigned SpanBits = 18;
  localparam int unsigned CubeSpanBits = 10;
  localparam int unsigned BlockDepth = 8;
  localparam int unsigned CubeDepth = 8;
  localparam int unsigned BlockCountBits = $clog2(BlockDepth + 1);
  localparam int unsigned CubeCountBits = $clog2(CubeDepth + 1);
  localparam int unsigned BoundLenBits = 6;

  typedef logic [TagBits-1:0] qtag_t;
  typedef logic [AxisBits-1:0] axis_t;
  typedef logic signed [SpanBits-1:0] span_t;
  typedef logic signed [CubeSpanBits-1:0] cube_span_t;

  typedef struct packed {
    qtag_t                    tag;
    logic                     marker;
    logic                     last;
    logic                     ring_scan;
    logic [RingBits-1:0]      ring;
    logic [OccWordBits-1:0]   word_addr;
    logic [2:0][AxisBits-1:0] block;
  } block_item_t;

  typedef struct packed {
    block_item_t item;
    logic [63:0] word;
  } block_word_t;

  typedef struct packed {
    qtag_t                    tag;
    logic                     marker;
    logic                     last;
    logic                     ring_scan;
    logic [RingBits-1:0]      ring;
    logic [CubeBits-1:0]      code;
    logic [2:0][AxisBits-1:0] cube;
  } scan_cube_t;

  typedef struct packed {
    scan_cube_t    cube;
    logic exclude;
    logic          ring_match;
  } cube_test_t;

  typedef enum logic [1:0] {
    StIdle,
    StBlocks,
    StMark
  } step_state_e;

  function automatic logic [15:0] axis_of(coord_t point, int axis);
    case (axis)
      0: return 16'(point.x);
      1: return 16'(point.y);
      default: return 16'(point.z);
    endcase
  endfunction

  function automatic logic [BoundLenBits-1:0] bit_length(dist_t value);
    logic [BoundLenBits-1:0] length;
    length = '0;
    for (int i = 0; i < DistBits; i++) begin
      if (value[i]) begin
        length = BoundLenBits'(i + 1);
      end
    end
    return length;
  endfunction

  // setup stage 1, ball half-width as a power of two at least sqrt(D)
  logic s1_valid_q;
  job_t s1_job_q;
  logic s1_empty_q;
  logic [16:0] s1_reach_q;
  logic s1_ready;
  logic [BoundLenBits-1:0] bound_length;
  dist_t job_bound;

  // setup stage 2, box before clamping, in points (ball) or cubes (ring)
  logic s2_valid_q;
  job_t s2_job_q;
  logic s2_empty_q;
  span_t s2_lo_q[3];
  span_t s2_hi_q[3];
  cube_span_t s2_inner_lo_q[3];
  cube_span_t s2_inner_hi_q[3];
  logic s2_ready;

  // stepper
  step_state_e st_state_q;
  job_t st_job_q;
  axis_t st_lo_q[3];
  axis_t st_hi_q[3];
  axis_t st_cur_q[3];
  cube_span_t st_inner_lo_q[3];
  cube_span_t st_inner_hi_q[3];
  logic [CubeSpanBits-1:0] st_jump_q;
  logic st_load;
  axis_t load_lo[3];
  axis_t load_hi[3];
  logic [CubeSpanBits-1:0] load_jump;
  logic [2:0] interior_axis;
  logic interior;
  logic [CubeSpanBits-1:0] next_x;
  logic row_end;
  logic step_advance;
  logic block_emit;
  logic mark_emit;
  logic block_credit;

  // block test and occupancy read
  block_item_t block_item;
  logic [2:0][AxisBits-1:0] block_cube;
  logic [CubeBits-1:0] block_code;
  coord_t block_lo;
  coord_t block_hi;
  logic bo_valid;
  block_item_t bo_item;
  logic bo_pass;
  logic bo_survive;
  logic oc_valid_q;
  block_item_t oc_item_q;
  logic [BlockCountBits-1:0] block_inflight_q;
  logic block_push;
  block_word_t block_push_data;
  logic block_out_valid;
  logic block_pop;
  block_word_t block_out;
  logic [BlockCountBits-1:0] block_count;
  logic block_room;

  // bit scan
  logic scan_valid_q;
  block_word_t scan_q;
  logic [5:0] low_index;
  logic [63:0] word_rest;
  logic scan_done;
  logic scan_emit;
  logic scan_load;
  logic cube_credit;
  logic [2:0][AxisBits-1:0] scan_cube;
  logic e_valid_q;
  scan_cube_t e_q;

  // cube test
  cube_test_t cube_test;
  coord_t cube_lo;
  coord_t cube_hi;
  logic co_valid;
  cube_test_t co_item;
  logic co_pass;
  logic cube_push;
  cube_item_t cube_push_data;
  logic [CubeCountBits-1:0] cube_inflight_q;
  logic [CubeCountBits-1:0] cube_count;
  logic cube_room;

  // setup stage 1
  assign job_bound = bound_i[job_i.tag];
  assign bound_length = bit_length(job_bound);
  assign s2_ready = !s2_valid_q || st_load;
  assign s1_ready = !s1_valid_q || s2_ready;
  assign job_ready_o = s1_ready || flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else if (flush_i) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      if (s1_ready) begin
        s1_valid_q <= job_valid_i;
      end
      if (s2_ready) begin
        s2_valid_q <= s1_valid_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_ready && job_valid_i) begin
      s1_job_q   <= job_i;
      s1_empty_q <= job_i.mark_only || (!job_i.ring_scan && job_bound == '0);
      s1_reach_q <= 17'(1) << ((bound_length + BoundLenBits'(1)) >> 1);
    end
    if (s2_ready && s1_valid_q) begin
      s2_job_q   <= s1_job_q;
      s2_empty_q <= s1_empty_q;
      for (int a = 0; a < 3; a++) begin
        if (s1_job_q.ring_scan) begin
          s2_lo_q[a] <= span_t'(center_cube_i[s1_job_q.tag][a]) - span_t'(s1_job_q.ring);
          s2_hi_q[a] <= span_t'(center_cube_i[s1_job_q.tag][a]) + span_t'(s1_job_q.ring);
        end else begin
          s2_lo_q[a] <= span_t'(axis_of(center_i[s1_job_q.tag], a)) - span_t'(s1_reach_q);
          s2_hi_q[a] <= span_t'(axis_of(center_i[s1_job_q.tag], a)) + span_t'(s1_reach_q);
        end
        s2_inner_lo_q[a] <= cube_span_t'(center_cube_i[s1_job_q.tag][a])
            - cube_span_t'(s1_job_q.ring) + cube_span_t'(1);
        s2_inner_hi_q[a] <= cube_span_t'(center_cube_i[s1_job_q.tag][a])
            + cube_span_t'(s1_job_q.ring) - cube_span_t'(1);
      end
    end
  end

  // clamp to the grid, then to cubes and blocks
  always_comb begin
    for (int a = 0; a < 3; a++) begin
      logic [SpanBits-1:0] lo;
      logic [SpanBits-1:0] hi;
      logic [SpanBits-1:0] top;
      if (s2_job_q.ring_scan) begin
        top = SpanBits'(grid_max_i[a]);
      end else begin
        top = (a == 2) ? SpanBits'((1 << ZBits) - 1) : SpanBits'((1 << XBits) - 1);
      end
      lo = (s2_lo_q[a] < 0) ? '0 : SpanBits'(s2_lo_q[a]);
      hi = (s2_hi_q[a] > span_t'(top)) ? top : SpanBits'(s2_hi_q[a]);
      if (!s2_job_q.ring_scan) begin
        lo = lo >> shift_i[a];
        hi = hi >> shift_i[a];
      end
      load_lo[a] = AxisBits'(lo >> block_bits_i[a]);
      load_hi[a] = AxisBits'(hi >> block_bits_i[a]);
    end
    load_jump = CubeSpanBits'(s2_hi_q[0]) >> block_bits_i[0];
  end

  // stepper, one block a cycle
  assign st_load = (st_state_q == StIdle) && s2_valid_q;
  assign block_credit = (BlockCountBits + 1)'(block_count) + (BlockCountBits + 1)'(block_inflight_q)
      < (BlockCountBits + 1)'(BlockDepth);

  always_comb begin
    for (int a = 0; a < 3; a++) begin
      cube_span_t first;
      cube_span_t last;
      first = cube_span_t'(st_cur_q[a]) <<< block_bits_i[a];
      last = first + cube_span_t'((1 << block_bits_i[a]) - 1);
      interior_axis[a] = (first >= st_inner_lo_q[a]) && (last <= st_inner_hi_q[a]);
    end
  end

  // a block inside the previous rings jumps to the far side of the row
  assign interior = st_job_q.ring_scan && (&interior_axis);
  assign next_x = interior ? st_jump_q : CubeSpanBits'(st_cur_q[0]) + CubeSpanBits'(1);
  assign row_end = next_x > CubeSpanBits'(st_hi_q[0]);
  assign block_emit = (st_state_q == StBlocks) && !interior && block_credit && !flush_i;
  assign mark_emit = (st_state_q == StMark) && block_credit && !flush_i;
  assign step_advance = (st_state_q == StBlocks) && (interior || block_credit);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_state_q <= StIdle;
    end else if (flush_i) begin
      st_state_q <= StIdle;
    end else begin
      unique case (st_state_q)
        StIdle: begin
          if (st_load) begin
            st_state_q <= s2_empty_q ? StMark : StBlocks;
          end
        end
        StBlocks: begin
          if (step_advance && row_end && st_cur_q[1] == st_hi_q[1] && st_cur_q[2] == st_hi_q[2])
          begin
            st_state_q <= StMark;
          end
        end
        StMark: begin
          if (mark_emit) begin
            st_state_q <= StIdle;
          end
        end
        default: st_state_q <= StIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (st_load) begin
      st_job_q  <= s2_job_q;
      st_jump_q <= load_jump;
      for (int a = 0; a < 3; a++) begin
        st_lo_q[a]       <= load_lo[a];
        st_hi_q[a]       <= load_hi[a];
        st_cur_q[a]      <= load_lo[a];
        st_inner_lo_q[a] <= s2_inner_lo_q[a];
        st_inner_hi_q[a] <= s2_inner_hi_q[a];
      end
    end else if (step_advance) begin
      if (!row_end) begin
        st_cur_q[0] <= AxisBits'(next_x);
      end else begin
        st_cur_q[0] <= st_lo_q[0];
        if (st_cur_q[1] != st_hi_q[1]) begin
          st_cur_q[1] <= st_cur_q[1] + AxisBits'(1);
        end else begin
          st_cur_q[1] <= st_lo_q[1];
          st_cur_q[2] <= st_cur_q[2] + AxisBits'(1);
        end
      end
    end
  end

  // block range in points and its bitmap word
  always_comb begin
    for (int a = 0; a < 3; a++) begin
      block_cube[a] = st_cur_q[a] << block_bits_i[a];
    end
  end

  hfps_cube_morton #(
      .CODE_BITS(CubeBits),
      .AXIS_BITS(AxisBits)
  ) u_block_morton (
      .cube_i(block_cube),
      .pos_i (pos_i),
      .code_o(block_code)
  );

  always_comb begin
    logic [15:0] lo[3];
    logic [15:0] hi[3];
    for (int a = 0; a < 3; a++) begin
      lo[a] = 16'(st_cur_q[a]) << block_shift_i[a];
      hi[a] = lo[a] | ((16'(1) << block_shift_i[a]) - 16'(1));
    end
    block_lo = '{z: ZBits'(lo[2]), y: YBits'(lo[1]), x: XBits'(lo[0])};
    block_hi = '{z: ZBits'(hi[2]), y: YBits'(hi[1]), x: XBits'(hi[0])};
    block_item.tag = st_job_q.tag;
    block_item.marker = mark_emit;
    block_item.last = st_job_q.last;
    block_item.ring_scan = st_job_q.ring_scan;
    block_item.ring = st_job_q.ring;
    block_item.word_addr = block_code[CubeBits-1:6];
    for (int a = 0; a < 3; a++) begin
      block_item.block[a] = st_cur_q[a];
    end
  end

  hfps_cube_mindist #(
      .payload_t(block_item_t)
  ) u_block_test (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .in_valid_i   (block_emit || mark_emit),
      .in_payload_i (block_item),
      .center_i     (center_i[st_job_q.tag]),
      .lo_i         (block_lo),
      .hi_i         (block_hi),
      .bound_i      (bound_i[st_job_q.tag]),
      .out_valid_o  (bo_valid),
      .out_payload_o(bo_item),
      .out_pass_o   (bo_pass)
  );

  assign bo_survive = bo_item.marker || bo_item.ring_scan || bo_pass;
  assign occ_re_o   = bo_valid && bo_survive && !bo_item.marker && !flush_i;
  assign occ_addr_o = bo_item.word_addr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      oc_valid_q <= 1'b0;
    end else begin
      oc_valid_q <= bo_valid && bo_survive && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (bo_valid) begin
      oc_item_q <= bo_item;
    end
  end

  // empty words stop here
  assign block_push = oc_valid_q && (oc_item_q.marker || (occ_rdata_i != '0)) && !flush_i;
  assign block_push_data = '{item: oc_item_q, word: oc_item_q.marker ? '0 : occ_rdata_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_inflight_q <= '0;
    end else if (flush_i) begin
      block_inflight_q <= '0;
    end else begin
      block_inflight_q <= block_inflight_q + BlockCountBits'(block_emit || mark_emit)
          - BlockCountBits'(bo_valid && !bo_survive) - BlockCountBits'(oc_valid_q);
    end
  end

  hfps_fifo #(
      .T    (block_word_t),
      .DEPTH(BlockDepth)
  ) u_block_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (block_push),
      .in_ready_o (block_room),
      .in_data_i  (block_push_data),
      .out_valid_o(block_out_valid),
      .out_ready_i(block_pop),
      .out_data_o (block_out),
      .count_o    (block_count)
  );

  // lowest occupied cube of the word, in two levels of eight
  always_comb begin
    logic [7:0] group_any;
    logic [7:0] group_bits;
    logic [2:0] group;
    logic [2:0] bit_in_group;
    for (int g = 0; g < 8; g++) begin
      group_any[g] = |scan_q.word[8*g+:8];
    end
    group = '0;
    for (int g = 7; g >= 0; g--) begin
      if (group_any[g]) begin
        group = 3'(g);
      end
    end
    group_bits   = scan_q.word[8*group+:8];
    bit_in_group = '0;
    for (int i = 7; i >= 0; i--) begin
      if (group_bits[i]) begin
        bit_in_group = 3'(i);
      end
    end
    low_index = {group, bit_in_group};
    word_rest = scan_q.word & ~(64'(1) << low_index);
  end

  // cube coordinates of the bit
  always_comb begin
    for (int a = 0; a < 3; a++) begin
      scan_cube[a] = scan_q.item.block[a] << block_bits_i[a];
      for (int i = 0; i < 3; i++) begin
        if (pos_i[a][i] < PosBits'(6)) begin
          scan_cube[a][i] = low_index[pos_i[a][i][2:0]];
        end
      end
    end
  end

  assign cube_credit = (CubeCountBits + 1)'(cube_count) + (CubeCountBits + 1)'(cube_inflight_q)
      < (CubeCountBits + 1)'(CubeDepth);
  assign scan_emit = scan_valid_q && cube_credit && !flush_i;
  assign scan_done = scan_q.item.marker || (word_rest == '0);
  assign scan_load = !scan_valid_q || (scan_emit && scan_done);
  assign block_pop = scan_load && block_out_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_valid_q <= 1'b0;
      e_valid_q    <= 1'b0;
    end else if (flush_i) begin
      scan_valid_q <= 1'b0;
      e_valid_q    <= 1'b0;
    end else begin
      if (scan_load) begin
        scan_valid_q <= block_out_valid;
      end
      e_valid_q <= scan_emit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (block_pop) begin
      scan_q <= block_out;
    end else if (scan_emit) begin
      scan_q.word <= word_rest;
    end
    if (scan_emit) begin
      e_q.tag       <= scan_q.item.tag;
      e_q.marker    <= scan_q.item.marker;
      e_q.last      <= scan_q.item.last;
      e_q.ring_scan <= scan_q.item.ring_scan;
      e_q.ring      <= scan_q.item.ring;
      e_q.code      <= {scan_q.item.word_addr, low_index};
      e_q.cube      <= scan_cube;
    end
  end

  // exact cube test, or the ring test in kNN
  always_comb begin
    logic [15:0] lo[3];
    logic [15:0] hi[3];
    logic [AxisBits-1:0] distance[3];
    logic [AxisBits-1:0] farthest;
    for (int a = 0; a < 3; a++) begin
      lo[a] = 16'(e_q.cube[a]) << shift_i[a];
      hi[a] = lo[a] | ((16'(1) << shift_i[a]) - 16'(1));
      if (e_q.cube[a] >= center_cube_i[e_q.tag][a]) begin
        distance[a] = e_q.cube[a] - center_cube_i[e_q.tag][a];
      end else begin
        distance[a] = center_cube_i[e_q.tag][a] - e_q.cube[a];
      end
    end
    farthest = distance[0];
    if (distance[1] > farthest) begin
      farthest = distance[1];
    end
    if (distance[2] > farthest) begin
      farthest = distance[2];
    end
    cube_lo = '{z: ZBits'(lo[2]), y: YBits'(lo[1]), x: XBits'(lo[0])};
    cube_hi = '{z: ZBits'(hi[2]), y: YBits'(hi[1]), x: XBits'(hi[0])};
    cube_test.cube = e_q;
    cube_test.exclude = (e_q.code == center_code_i[e_q.tag]);
    cube_test.ring_match = (farthest == e_q.ring);
  end

  hfps_cube_mindist #(
      .payload_t(cube_test_t)
  ) u_cube_test (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .in_valid_i   (e_valid_q),
      .in_payload_i (cube_test),
      .center_i     (center_i[e_q.tag]),
      .lo_i         (cube_lo),
      .hi_i         (cube_hi),
      .bound_i      (bound_i[e_q.tag]),
      .out_valid_o  (co_valid),
      .out_payload_o(co_item),
      .out_pass_o   (co_pass)
  );

  // the center cube is requested on its own path
  assign cube_push = co_valid && !flush_i && (co_item.cube.marker
      || (co_item.cube.ring_scan ? co_item.ring_match : (co_pass && !co_item.exclude)));

  always_comb begin
    cube_push_data.tag = co_item.cube.tag;
    cube_push_data.marker = co_item.cube.marker;
    cube_push_data.last = co_item.cube.last;
    cube_push_data.code = co_item.cube.code;
    cube_push_data.cube = co_item.cube.cube;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cube_inflight_q <= '0;
    end else if (flush_i) begin
      cube_inflight_q <= '0;
    end else begin
      cube_inflight_q <= cube_inflight_q + CubeCountBits'(scan_emit) - CubeCountBits'(co_valid);
    end
  end

  hfps_fifo #(
      .T    (cube_item_t),
      .DEPTH(CubeDepth)
  ) u_cube_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (cube_push),
      .in_ready_o (cube_room),
      .in_data_i  (cube_push_data),
      .out_valid_o(cube_valid_o),
      .out_ready_i(cube_ready_i),
      .out_data_o (cube_o),
      .count_o    (cube_count)
  );

  assign busy_o = s1_valid_q || s2_valid_q || (st_state_q != StIdle) || (block_inflight_q != '0)
      || (block_count != '0) || scan_valid_q || e_valid_q || (cube_inflight_q != '0)
      || (cube_count != '0);

`ifndef SYNTHESIS
  a_mark_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    st_state_q == StBlocks |-> !st_job_q.mark_only);
  a_block_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    block_emit |-> block_code[5:0] == '0);
  a_block_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i) block_push |-> block_room);
  a_cube_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i) cube_push |-> cube_room);
  a_job_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    job_valid_i && !job_ready_o |=> job_valid_i && $stable(
      job_i
  ));
  a_cube_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    cube_valid_o && !cube_ready_i |=> cube_valid_o && $stable(
      cube_o
  ));
  a_scan_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    scan_valid_q && !scan_q.item.marker |-> scan_q.word != '0);
  a_step_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    st_state_q == StBlocks |-> st_cur_q[1] <= st_hi_q[1] && st_cur_q[2] <= st_hi_q[2]
      && st_cur_q[0] <= st_hi_q[0]);
`endif

endmodule
