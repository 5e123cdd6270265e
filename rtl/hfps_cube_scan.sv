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
    localparam int unsigned PosBits = 5,
    localparam int unsigned ReachBits = 17
) (
    input  logic                                                            clk_i,
    input  logic                                                            rst_ni,
    input  logic                                                            flush_i,
    input  logic             [            2:0][          3:0]               shift_i,
    input  logic             [            2:0][          1:0]               block_bits_i,
    input  logic             [            2:0][          4:0]               block_shift_i,
    input  logic             [            2:0][ AxisBits-1:0]               grid_max_i,
    input  logic             [            2:0][ AxisBits-1:0][ PosBits-1:0] pos_i,
    input  hfps_pkg::coord_t [    Queries-1:0]                              center_i,
    input  hfps_pkg::dist_t  [    Queries-1:0]                              bound_i,
    input  logic             [    Queries-1:0][ReachBits-1:0]               reach_i,
    input  logic             [    Queries-1:0][          2:0][AxisBits-1:0] center_cube_i,
    input  logic             [    Queries-1:0][ CubeBits-1:0]               center_code_i,
    input  logic                                                            job_valid_i,
    output logic                                                            job_ready_o,
    input  job_t                                                            job_i,
    output logic                                                            occ_re_o,
    output logic             [OccWordBits-1:0]                              occ_addr_o,
    input  logic             [           63:0]                              occ_rdata_i,
    output logic                                                            cube_valid_o,
    input  logic                                                            cube_ready_i,
    output cube_item_t                                                      cube_o,
    output logic                                                            busy_o
);

  import hfps_pkg::*;

  localparam int unsigned RingBits = 8;
  localparam int unsigned SpanBits = 18;
  localparam int unsigned CubeSpanBits = 10;
  localparam int unsigned BlockDepth = 8;
  localparam int unsigned CubeDepth = 8;
  localparam int unsigned BlockCountBits = $clog2(BlockDepth + 1);
  localparam int unsigned CubeCountBits = $clog2(CubeDepth + 1);
  localparam int unsigned BlockSide = 8;

  typedef logic [TagBits-1:0] qtag_t;
  typedef logic [AxisBits-1:0] axis_t;
  typedef logic signed [SpanBits-1:0] span_t;
  typedef logic signed [CubeSpanBits-1:0] cube_span_t;

  typedef struct packed {
    qtag_t                     tag;
    logic                      marker;
    logic                      last;
    logic                      ring_scan;
    logic [RingBits-1:0]       ring;
    logic [OccWordBits-1:0]    word_addr;
    logic [2:0][AxisBits-1:0]  block;
    logic [2:0][BlockSide-1:0] outer;
    logic [2:0][BlockSide-1:0] inner;
  } block_item_t;

  typedef struct packed {
    qtag_t                    tag;
    logic                     marker;
    logic                     last;
    logic                     ring_scan;
    logic [RingBits-1:0]      ring;
    logic [OccWordBits-1:0]   word_addr;
    logic [2:0][AxisBits-1:0] block;
    logic [63:0]              word;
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

  // box stage, before clamping, in points (ball) or cubes (ring)
  logic bx_valid_q;
  job_t bx_job_q;
  logic bx_empty_q;
  span_t bx_lo_q[3];
  span_t bx_hi_q[3];
  cube_span_t bx_inner_lo_q[3];
  cube_span_t bx_inner_hi_q[3];
  logic bx_ready;

  // stepper
  step_state_e st_state_q;
  job_t st_job_q;
  axis_t st_lo_q[3];
  axis_t st_hi_q[3];
  axis_t st_cur_q[3];
  axis_t st_cube_lo_q[3];
  axis_t st_cube_hi_q[3];
  cube_span_t st_inner_lo_q[3];
  cube_span_t st_inner_hi_q[3];
  logic [CubeSpanBits-1:0] st_jump_q;
  logic st_load;
  axis_t load_cube_lo[3];
  axis_t load_cube_hi[3];
  logic [CubeSpanBits-1:0] load_jump;
  logic [2:0] load_narrow;
  logic [2:0] interior_axis;
  logic interior;
  logic [CubeSpanBits-1:0] next_x;
  logic row_end;
  logic step_advance;
  logic step_slot;
  logic block_emit;
  logic mark_emit;
  logic bypass_emit;
  logic st_bypass_q;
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
  logic oc_take;
  block_item_t oc_next;
  logic oc_valid_q;
  block_item_t oc_item_q;
  logic [2:0][2:0] bit_offset[64];
  logic [63:0] cube_mask;
  logic [63:0] masked_word;
  logic [BlockCountBits-1:0] block_inflight_q;
  logic block_push;
  logic block_fifo_push;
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
  logic load_valid;
  block_word_t load_data;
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
  logic cube_fifo_push;
  cube_item_t cube_push_data;
  logic [CubeCountBits-1:0] cube_inflight_q;
  logic cube_out_valid;
  cube_item_t cube_out;
  logic [CubeCountBits-1:0] cube_count;
  logic cube_room;

  // box of the ball from its half-width, or of the ring
  assign bx_ready = !bx_valid_q || st_load;
  assign job_ready_o = bx_ready || flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bx_valid_q <= 1'b0;
    end else if (flush_i) begin
      bx_valid_q <= 1'b0;
    end else if (bx_ready) begin
      bx_valid_q <= job_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (bx_ready && job_valid_i) begin
      bx_job_q   <= job_i;
      bx_empty_q <= job_i.mark_only || (!job_i.ring_scan && bound_i[job_i.tag] == '0);
      for (int a = 0; a < 3; a++) begin
        if (job_i.ring_scan) begin
          bx_lo_q[a] <= span_t'(center_cube_i[job_i.tag][a]) - span_t'(job_i.ring);
          bx_hi_q[a] <= span_t'(center_cube_i[job_i.tag][a]) + span_t'(job_i.ring);
        end else begin
          bx_lo_q[a] <= span_t'(axis_of(center_i[job_i.tag], a)) - span_t'(reach_i[job_i.tag]);
          bx_hi_q[a] <= span_t'(axis_of(center_i[job_i.tag], a)) + span_t'(reach_i[job_i.tag]);
        end
        bx_inner_lo_q[a] <= cube_span_t'(center_cube_i[job_i.tag][a])
            - cube_span_t'(job_i.ring) + cube_span_t'(1);
        bx_inner_hi_q[a] <= cube_span_t'(center_cube_i[job_i.tag][a])
            + cube_span_t'(job_i.ring) - cube_span_t'(1);
      end
    end
  end

  // clamp to the grid, then to cubes
  always_comb begin
    load_narrow = '0;
    for (int a = 0; a < 3; a++) begin
      logic [SpanBits-1:0] lo;
      logic [SpanBits-1:0] hi;
      logic [SpanBits-1:0] top;
      if (bx_job_q.ring_scan) begin
        top = SpanBits'(grid_max_i[a]);
      end else begin
        top = (a == 2) ? SpanBits'((1 << ZBits) - 1) : SpanBits'((1 << XBits) - 1);
      end
      lo = (bx_lo_q[a] < 0) ? '0 : SpanBits'(bx_lo_q[a]);
      hi = (bx_hi_q[a] > span_t'(top)) ? top : SpanBits'(bx_hi_q[a]);
      if (!bx_job_q.ring_scan) begin
        lo = lo >> shift_i[a];
        hi = hi >> shift_i[a];
      end
      load_cube_lo[a] = AxisBits'(lo);
      load_cube_hi[a] = AxisBits'(hi);
      load_narrow[a]  = ((hi >> block_bits_i[a]) - (lo >> block_bits_i[a])) <= SpanBits'(1);
    end
    load_jump = CubeSpanBits'(bx_hi_q[0]) >> block_bits_i[0];
  end

  // stepper, one block a cycle
  assign st_load = (st_state_q == StIdle) && bx_valid_q;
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
  // a ring, or a ball whose box spans at most two blocks an axis, skips the block test and
  // takes the bitmap read whenever the test pipeline leaves it free
  assign step_slot = block_credit && !flush_i && !(st_bypass_q && bo_valid);
  assign block_emit = (st_state_q == StBlocks) && !interior && step_slot;
  assign mark_emit = (st_state_q == StMark) && step_slot;
  assign bypass_emit = st_bypass_q && (block_emit || mark_emit);
  assign step_advance = (st_state_q == StBlocks) && (interior || step_slot);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_state_q <= StIdle;
    end else if (flush_i) begin
      st_state_q <= StIdle;
    end else begin
      unique case (st_state_q)
        StIdle: begin
          if (st_load) begin
            st_state_q <= bx_empty_q ? StMark : StBlocks;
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
      st_job_q <= bx_job_q;
      st_bypass_q <= bx_job_q.ring_scan || (&load_narrow);
      st_jump_q <= load_jump;
      for (int a = 0; a < 3; a++) begin
        st_lo_q[a]       <= load_cube_lo[a] >> block_bits_i[a];
        st_hi_q[a]       <= load_cube_hi[a] >> block_bits_i[a];
        st_cur_q[a]      <= load_cube_lo[a] >> block_bits_i[a];
        st_cube_lo_q[a]  <= load_cube_lo[a];
        st_cube_hi_q[a]  <= load_cube_hi[a];
        st_inner_lo_q[a] <= bx_inner_lo_q[a];
        st_inner_hi_q[a] <= bx_inner_hi_q[a];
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

  // block range in points, its bitmap word, and which of its rows lie in the box or ring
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
      for (int v = 0; v < BlockSide; v++) begin
        cube_span_t cube;
        cube = cube_span_t'(block_cube[a]) + cube_span_t'(v);
        block_item.outer[a][v] = (v < (1 << block_bits_i[a])) && (cube >= cube_span_t'(
            st_cube_lo_q[a])) && (cube <= cube_span_t'(st_cube_hi_q[a]));
        block_item.inner[a][v] = (cube >= st_inner_lo_q[a]) && (cube <= st_inner_hi_q[a]);
      end
    end
  end

  hfps_cube_mindist #(
      .payload_t(block_item_t)
  ) u_block_test (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .in_valid_i   ((block_emit || mark_emit) && !st_bypass_q),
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
  assign oc_take = (bo_valid && bo_survive) || bypass_emit;
  assign oc_next = bo_valid ? bo_item : block_item;
  assign occ_re_o = oc_take && !oc_next.marker && !flush_i;
  assign occ_addr_o = oc_next.word_addr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      oc_valid_q <= 1'b0;
    end else begin
      oc_valid_q <= oc_take && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (oc_take) begin
      oc_item_q <= oc_next;
    end
  end

  // in-block offsets of each bitmap bit, from the low Morton bits
  always_comb begin
    for (int c = 0; c < 64; c++) begin
      logic [5:0] code_bits;
      code_bits = 6'(c);
      for (int a = 0; a < 3; a++) begin
        bit_offset[c][a] = '0;
        for (int i = 0; i < 3; i++) begin
          if (pos_i[a][i] < PosBits'(6)) begin
            bit_offset[c][a][i] = code_bits[pos_i[a][i][2:0]];
          end
        end
      end
    end
  end

  // cubes outside the box of a ball, or off the shell of a ring, are never scanned
  always_comb begin
    for (int c = 0; c < 64; c++) begin
      logic in_outer;
      logic in_inner;
      in_outer = oc_item_q.outer[0][bit_offset[c][0]] && oc_item_q.outer[1][bit_offset[c][1]]
          && oc_item_q.outer[2][bit_offset[c][2]];
      in_inner = oc_item_q.inner[0][bit_offset[c][0]] && oc_item_q.inner[1][bit_offset[c][1]]
          && oc_item_q.inner[2][bit_offset[c][2]];
      cube_mask[c] = in_outer && !(oc_item_q.ring_scan && in_inner);
    end
    masked_word = occ_rdata_i & cube_mask;
  end

  assign block_push = oc_valid_q && (oc_item_q.marker || (masked_word != '0)) && !flush_i;

  always_comb begin
    block_push_data.tag = oc_item_q.tag;
    block_push_data.marker = oc_item_q.marker;
    block_push_data.last = oc_item_q.last;
    block_push_data.ring_scan = oc_item_q.ring_scan;
    block_push_data.ring = oc_item_q.ring;
    block_push_data.word_addr = oc_item_q.word_addr;
    block_push_data.block = oc_item_q.block;
    block_push_data.word = oc_item_q.marker ? '0 : masked_word;
  end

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

  // an empty queue passes the word straight to the scanner
  assign block_fifo_push = block_push && !(scan_load && !block_out_valid);

  hfps_fifo #(
      .T    (block_word_t),
      .DEPTH(BlockDepth)
  ) u_block_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (block_fifo_push),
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
      scan_cube[a] = (scan_q.block[a] << block_bits_i[a]) | AxisBits'(bit_offset[low_index][a]);
    end
  end

  assign cube_credit = (CubeCountBits + 1)'(cube_count) + (CubeCountBits + 1)'(cube_inflight_q)
      < (CubeCountBits + 1)'(CubeDepth);
  assign scan_emit = scan_valid_q && cube_credit && !flush_i;
  assign scan_done = scan_q.marker || (word_rest == '0);
  assign scan_load = !scan_valid_q || (scan_emit && scan_done);
  assign load_valid = block_out_valid || block_push;
  assign load_data = block_out_valid ? block_out : block_push_data;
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
        scan_valid_q <= load_valid;
      end
      e_valid_q <= scan_emit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (scan_load && load_valid) begin
      scan_q <= load_data;
    end else if (scan_emit) begin
      scan_q.word <= word_rest;
    end
    if (scan_emit) begin
      e_q.tag       <= scan_q.tag;
      e_q.marker    <= scan_q.marker;
      e_q.last      <= scan_q.last;
      e_q.ring_scan <= scan_q.ring_scan;
      e_q.ring      <= scan_q.ring;
      e_q.code      <= {scan_q.word_addr, low_index};
      e_q.cube      <= scan_cube;
    end
  end

  // exact cube test of a ball; the mask already keeps ring cubes to their shell
  always_comb begin
    logic [15:0] lo[3];
    logic [15:0] hi[3];
    for (int a = 0; a < 3; a++) begin
      lo[a] = 16'(e_q.cube[a]) << shift_i[a];
      hi[a] = lo[a] | ((16'(1) << shift_i[a]) - 16'(1));
    end
    cube_lo = '{z: ZBits'(lo[2]), y: YBits'(lo[1]), x: XBits'(lo[0])};
    cube_hi = '{z: ZBits'(hi[2]), y: YBits'(hi[1]), x: XBits'(hi[0])};
    cube_test.cube = e_q;
    cube_test.exclude = (e_q.code == center_code_i[e_q.tag]);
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

  // the center cube of a ball is requested on its own path
  assign cube_push = co_valid && !flush_i && (co_item.cube.marker || co_item.cube.ring_scan
      || (co_pass && !co_item.exclude));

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

  assign cube_fifo_push = cube_push && !(!cube_out_valid && cube_ready_i);

  hfps_fifo #(
      .T    (cube_item_t),
      .DEPTH(CubeDepth)
  ) u_cube_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (cube_fifo_push),
      .in_ready_o (cube_room),
      .in_data_i  (cube_push_data),
      .out_valid_o(cube_out_valid),
      .out_ready_i(cube_ready_i),
      .out_data_o (cube_out),
      .count_o    (cube_count)
  );

  assign cube_valid_o = cube_out_valid || cube_push;
  assign cube_o = cube_out_valid ? cube_out : cube_push_data;

  assign busy_o = bx_valid_q || (st_state_q != StIdle) || (block_inflight_q != '0)
      || (block_count != '0) || scan_valid_q || e_valid_q || (cube_inflight_q != '0)
      || (cube_count != '0);

`ifndef SYNTHESIS
  logic [AxisBits-1:0] ring_distance;

  always_comb begin
    ring_distance = '0;
    for (int a = 0; a < 3; a++) begin
      logic [AxisBits-1:0] distance;
      if (co_item.cube.cube[a] >= center_cube_i[co_item.cube.tag][a]) begin
        distance = co_item.cube.cube[a] - center_cube_i[co_item.cube.tag][a];
      end else begin
        distance = center_cube_i[co_item.cube.tag][a] - co_item.cube.cube[a];
      end
      if (distance > ring_distance) begin
        ring_distance = distance;
      end
    end
  end

  a_occ_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i) !(bypass_emit && bo_valid));
  a_block_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    block_fifo_push |-> block_room);
  a_cube_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i) cube_fifo_push |-> cube_room);
  a_mark_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    st_state_q == StBlocks |-> !st_job_q.mark_only);
  a_block_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    block_emit |-> block_code[5:0] == '0);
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
    scan_valid_q && !scan_q.marker |-> scan_q.word != '0);
  a_step_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    st_state_q == StBlocks |-> st_cur_q[1] <= st_hi_q[1] && st_cur_q[2] <= st_hi_q[2]
      && st_cur_q[0] <= st_hi_q[0]);
  a_ring_shell :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    co_valid && co_item.cube.ring_scan && !co_item.cube.marker |->
      ring_distance == co_item.cube.ring);
`endif

endmodule
