// disable iff samples the reset, which is also the flops' asynchronous reset
/* verilator lint_off SYNCASYNCNET */
module hfps_cube_block #(
    parameter hfps_pkg::cfg_t CFG = hfps_pkg::CFG,
    parameter type job_t = logic,
    parameter type block_word_t = logic,
    localparam int unsigned CubeBits = CFG.cube_bits,
    localparam int unsigned OccWordBits = CFG.cube_bits - 6,
    localparam int unsigned Queries = 1 << CFG.tag_bits,
    localparam int unsigned TagBits = CFG.tag_bits,
    localparam int unsigned AxisBits = 8,
    localparam int unsigned ReachBits = 17
) (
    input  logic                                                            clk_i,
    input  logic                                                            rst_ni,
    input  logic                                                            flush_i,
    input  logic             [            2:0][          3:0]               shift_i,
    input  logic             [            2:0][          1:0]               block_bits_i,
    input  logic             [            2:0][          4:0]               block_shift_i,
    input  logic             [            2:0][ AxisBits-1:0]               grid_max_i,
    input  logic             [   CubeBits-1:0][          2:0][AxisBits-1:0] block_pick_i,
    input  logic             [           63:0][          2:0][         2:0] bit_offset_i,
    input  hfps_pkg::coord_t [    Queries-1:0]                              center_i,
    input  hfps_pkg::dist_t  [    Queries-1:0]                              bound_i,
    input  logic             [    Queries-1:0][ReachBits-1:0]               reach_i,
    input  logic             [    Queries-1:0][ReachBits-1:0]               knn_reach_i,
    input  logic             [    Queries-1:0]                              knn_clamp_i,
    input  logic             [    Queries-1:0][          2:0][AxisBits-1:0] center_cube_i,
    input  logic                                                            job_valid_i,
    output logic                                                            job_ready_o,
    input  job_t                                                            job_i,
    output logic                                                            occ_re_o,
    output logic             [OccWordBits-1:0]                              occ_addr_o,
    input  logic             [           63:0]                              occ_rdata_i,
    output logic                                                            block_valid_o,
    input  logic                                                            block_ready_i,
    output block_word_t                                                     block_o,
    output logic                                                            busy_o
);

  import hfps_pkg::*;

  localparam int unsigned RingBits = 8;
  localparam int unsigned SpanBits = 18;
  localparam int unsigned CubeSpanBits = 10;
  localparam int unsigned BlockDepth = 10;
  localparam int unsigned BlockCountBits = $clog2(BlockDepth + 1);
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

  // job stage, the query fields of the job's tag; a ball's reach is read a cycle later, as it
  // is written a cycle after the job is queued
  logic jb_valid_q;
  job_t jb_job_q;
  logic jb_zero_q;
  logic jb_clamp_q;
  coord_t jb_center_q;
  axis_t jb_center_cube_q[3];
  logic [ReachBits-1:0] jb_knn_reach_q;
  logic [Queries-1:0] jb_ball_pick_q;
  logic [ReachBits-1:0] jb_reach;
  logic jb_ready;

  // box stage, before clamping, in points (ball) or cubes (ring)
  logic bx_valid_q;
  job_t bx_job_q;
  logic bx_empty_q;
  span_t bx_lo_q[3];
  span_t bx_hi_q[3];
  logic bx_clamp_q;
  span_t bx_point_lo_q[3];
  span_t bx_point_hi_q[3];
  cube_span_t bx_inner_lo_q[3];
  cube_span_t bx_inner_hi_q[3];
  logic bx_ready;

  // clamp stage, in cubes
  logic cl_valid_q;
  job_t cl_job_q;
  logic cl_empty_q;
  axis_t cl_cube_lo_q[3];
  axis_t cl_cube_hi_q[3];
  axis_t cl_block_lo_q[3];
  axis_t cl_block_hi_q[3];
  cube_span_t cl_inner_lo_q[3];
  cube_span_t cl_inner_hi_q[3];
  cube_span_t cl_inner_first_q[3];
  cube_span_t cl_inner_last_q[3];
  logic [CubeSpanBits-1:0] cl_jump_q;
  logic [CubeSpanBits-1:0] cl_jump_y_q;
  logic cl_ready;

  // stepper
  step_state_e st_state_q;
  job_t st_job_q;
  axis_t st_lo_q[3];
  axis_t st_hi_q[3];
  axis_t st_cur_q[3];
  // first cube of the block, stepped beside its number so that the row masks take no shift
  axis_t st_cube_q[3];
  axis_t st_lo_cube_q[2];
  axis_t st_jump_cube_q;
  axis_t st_jump_y_cube_q;
  axis_t step_cubes[3];
  axis_t st_cube_lo_q[3];
  axis_t st_cube_hi_q[3];
  cube_span_t st_inner_lo_q[3];
  cube_span_t st_inner_hi_q[3];
  cube_span_t st_inner_first_q[3];
  cube_span_t st_inner_last_q[3];
  axis_t st_jump_q;
  axis_t st_jump_y_q;
  logic st_jump_end_q;
  logic st_jump_y_end_q;
  logic st_row_interior_q;
  logic st_load;
  axis_t load_cube_lo[3];
  axis_t load_cube_hi[3];
  axis_t load_block_lo[3];
  axis_t load_block_hi[3];
  logic [CubeSpanBits-1:0] load_jump;
  logic [CubeSpanBits-1:0] load_jump_y;
  logic load_row_interior;
  logic load_jump_end;
  logic load_jump_y_end;
  logic [2:0] load_narrow;
  logic [2:0] interior_q;
  logic [1:0] lo_interior_q;
  logic jump_interior_q;
  logic jump_y_interior_q;
  logic [2:0] step_interior;
  logic interior;
  axis_t next_x;
  axis_t next_y;
  logic skip_rows;
  logic row_end;
  logic plane_end;
  logic step_advance;
  logic step_slot;
  logic block_emit;
  logic mark_emit;
  logic bypass_emit;
  logic st_bypass_q;
  logic block_credit;
  logic bt_load;

  // block test and occupancy read
  block_item_t block_item;
  logic [2:0][AxisBits-1:0] block_number;
  logic [2:0][AxisBits-1:0] block_cube;
  logic [CubeBits-1:0] block_code;
  coord_t block_lo;
  coord_t block_hi;
  logic bt_valid_q;
  block_item_t bt_item_q;
  coord_t bt_lo_q;
  coord_t bt_hi_q;
  coord_t bt_center_q;
  dist_t bt_bound_q;
  logic bo_valid;
  logic bo_select;
  logic bo_port;
  block_item_t bo_item;
  logic bo_pass;
  // the edge flag feeds a cover point of the cube test only
  /* verilator lint_off UNUSEDSIGNAL */
  logic bo_edge;
  /* verilator lint_on UNUSEDSIGNAL */
  logic bo_survive;
  logic oc_take;
  block_item_t oc_next;
  logic oc_valid_q;
  block_item_t oc_item_q;
  logic [63:0] cube_mask;
  logic om_valid_q;
  block_word_t om_data_q;
  logic [BlockCountBits-1:0] block_inflight_q;
  logic block_push;
  logic block_fifo_push;
  block_word_t block_push_data;
  logic block_out_valid;
  logic block_pop;
  block_word_t block_out;
  logic [BlockCountBits-1:0] block_count;
  logic block_room;
  logic [2:0][3:0] shift_q;
  logic [2:0][1:0] block_bits_q;
  // the clamp stage shifts by a copy of its own, apart from the stepper's fan-out
  (* keep *)
  logic [2:0][1:0] clamp_bits_q;
  logic [2:0][4:0] block_shift_q;
  logic [2:0][AxisBits-1:0] grid_max_q;

  // The unit keeps its own copy of the split decode, a cycle behind the one it is given, to share
  // out the fan-out of the shift amounts. The split is stable for the job, and a job reaches the
  // box stage no earlier than the fourth cycle after its query.
  always_ff @(posedge clk_i) begin
    shift_q       <= shift_i;
    block_bits_q  <= block_bits_i;
    clamp_bits_q  <= block_bits_i;
    block_shift_q <= block_shift_i;
    grid_max_q    <= grid_max_i;
  end

  // box of the ball from its half-width, or of the ring
  assign cl_ready = !cl_valid_q || st_load;
  assign bx_ready = !bx_valid_q || cl_ready;
  assign jb_ready = !jb_valid_q || bx_ready;
  assign job_ready_o = jb_ready || flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jb_valid_q <= 1'b0;
      bx_valid_q <= 1'b0;
    end else if (flush_i) begin
      jb_valid_q <= 1'b0;
      bx_valid_q <= 1'b0;
    end else begin
      if (jb_ready) begin
        jb_valid_q <= job_valid_i;
      end
      if (bx_ready) begin
        bx_valid_q <= jb_valid_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (jb_ready && job_valid_i) begin
      jb_job_q <= job_i;
      jb_zero_q <= (bound_i[job_i.tag] == '0);
      jb_clamp_q <= knn_clamp_i[job_i.tag];
      jb_center_q <= center_i[job_i.tag];
      jb_knn_reach_q <= job_i.ring_scan ? knn_reach_i[job_i.tag] : '0;
      for (int t = 0; t < Queries; t++) begin
        jb_ball_pick_q[t] <= !job_i.ring_scan && (job_i.tag == qtag_t'(t));
      end
      for (int a = 0; a < 3; a++) begin
        jb_center_cube_q[a] <= center_cube_i[job_i.tag][a];
      end
    end
  end

  // the reach is picked by flags decoded a stage early, which keeps the tag and the ring flag
  // off the box adders
  always_comb begin
    jb_reach = jb_knn_reach_q;
    for (int t = 0; t < Queries; t++) begin
      jb_reach = jb_reach | ({ReachBits{jb_ball_pick_q[t]}} & reach_i[t]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (bx_ready && jb_valid_q) begin
      bx_job_q   <= jb_job_q;
      bx_empty_q <= jb_job_q.mark_only || (!jb_job_q.ring_scan && jb_zero_q);
      bx_clamp_q <= jb_clamp_q;
      for (int a = 0; a < 3; a++) begin
        bx_point_lo_q[a] <= span_t'(axis_of(jb_center_q, a)) - span_t'(jb_reach);
        bx_point_hi_q[a] <= span_t'(axis_of(jb_center_q, a)) + span_t'(jb_reach);
        bx_lo_q[a] <= span_t'(jb_center_cube_q[a]) - span_t'(jb_job_q.ring);
        bx_hi_q[a] <= span_t'(jb_center_cube_q[a]) + span_t'(jb_job_q.ring);
        bx_inner_lo_q[a] <= cube_span_t'(jb_center_cube_q[a]) - cube_span_t'(jb_job_q.ring)
            + cube_span_t'(1);
        bx_inner_hi_q[a] <= cube_span_t'(jb_center_cube_q[a]) + cube_span_t'(jb_job_q.ring)
            - cube_span_t'(1);
      end
    end
  end

  // clamp to the grid, then to cubes; a ring keeps only the cubes within the box of the
  // published K-th distance, which the cube test would drop anyway, so the stepper skips them
  always_comb begin
    for (int a = 0; a < 3; a++) begin
      logic [SpanBits-1:0] point_lo;
      logic [SpanBits-1:0] point_hi;
      logic [SpanBits-1:0] point_top;
      axis_t ball_lo;
      axis_t ball_hi;
      axis_t ring_lo;
      axis_t ring_hi;
      axis_t ball_block_lo;
      axis_t ball_block_hi;
      axis_t ring_block_lo;
      axis_t ring_block_hi;
      point_top = (a == 2) ? SpanBits'((1 << ZBits) - 1) : SpanBits'((1 << XBits) - 1);
      point_lo  = (bx_point_lo_q[a] < 0) ? '0 : SpanBits'(bx_point_lo_q[a]);
      point_hi  = (bx_point_hi_q[a] > span_t'(point_top)) ? point_top : SpanBits'(bx_point_hi_q[a]);
      ball_lo   = AxisBits'(point_lo >> shift_q[a]);
      ball_hi   = AxisBits'(point_hi >> shift_q[a]);
      ring_lo   = (bx_lo_q[a] < 0) ? '0 : AxisBits'(bx_lo_q[a]);
      ring_hi   = (bx_hi_q[a] > span_t'(grid_max_q[a])) ? grid_max_q[a] : AxisBits'(bx_hi_q[a]);
      // the same range in blocks, clamped beside it rather than shifted after it
      ball_block_lo = AxisBits'(point_lo >> block_shift_q[a]);
      ball_block_hi = AxisBits'(point_hi >> block_shift_q[a]);
      ring_block_lo = ring_lo >> clamp_bits_q[a];
      ring_block_hi = ring_hi >> clamp_bits_q[a];
      if (!bx_job_q.ring_scan) begin
        load_cube_lo[a]  = ball_lo;
        load_cube_hi[a]  = ball_hi;
        load_block_lo[a] = ball_block_lo;
        load_block_hi[a] = ball_block_hi;
      end else if (bx_clamp_q) begin
        load_cube_lo[a]  = (ball_lo > ring_lo) ? ball_lo : ring_lo;
        load_cube_hi[a]  = (ball_hi < ring_hi) ? ball_hi : ring_hi;
        load_block_lo[a] = (ball_block_lo > ring_block_lo) ? ball_block_lo : ring_block_lo;
        load_block_hi[a] = (ball_block_hi < ring_block_hi) ? ball_block_hi : ring_block_hi;
      end else begin
        load_cube_lo[a]  = ring_lo;
        load_cube_hi[a]  = ring_hi;
        load_block_lo[a] = ring_block_lo;
        load_block_hi[a] = ring_block_hi;
      end
    end
    load_jump   = CubeSpanBits'(bx_hi_q[0]) >> clamp_bits_q[0];
    load_jump_y = CubeSpanBits'(bx_hi_q[1]) >> clamp_bits_q[1];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cl_valid_q <= 1'b0;
    end else if (flush_i) begin
      cl_valid_q <= 1'b0;
    end else if (cl_ready) begin
      cl_valid_q <= bx_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cl_ready && bx_valid_q) begin
      cl_job_q    <= bx_job_q;
      cl_empty_q  <= bx_empty_q;
      cl_jump_q   <= load_jump;
      cl_jump_y_q <= load_jump_y;
      for (int a = 0; a < 3; a++) begin
        cl_cube_lo_q[a]  <= load_cube_lo[a];
        cl_cube_hi_q[a]  <= load_cube_hi[a];
        cl_block_lo_q[a] <= load_block_lo[a];
        cl_block_hi_q[a] <= load_block_hi[a];
        cl_inner_lo_q[a] <= bx_inner_lo_q[a];
        cl_inner_hi_q[a] <= bx_inner_hi_q[a];
        cl_inner_first_q[a] <= (bx_inner_lo_q[a] + cube_span_t'((1 << clamp_bits_q[a]) - 1))
            >>> clamp_bits_q[a];
        cl_inner_last_q[a] <= ((bx_inner_hi_q[a] + cube_span_t'(1)) >>> clamp_bits_q[a])
            - cube_span_t'(1);
      end
    end
  end

  // the range is also held in blocks, which keeps the split off the bypass choice
  always_comb begin
    for (int a = 0; a < 3; a++) begin
      load_narrow[a] = (cl_block_hi_q[a] - cl_block_lo_q[a]) <= axis_t'(1);
    end
  end

  // every block of a row lies inside the previous rings, and the jumps leave the row or plane
  always_comb begin
    load_row_interior = (cube_span_t'(cl_block_lo_q[0]) >= cl_inner_first_q[0])
        && (cube_span_t'(cl_block_hi_q[0]) <= cl_inner_last_q[0]);
    load_jump_end = cl_jump_q > CubeSpanBits'(cl_block_hi_q[0]);
    load_jump_y_end = cl_jump_y_q > CubeSpanBits'(cl_block_hi_q[1]);
  end

  // stepper, one block a cycle
  assign st_load = (st_state_q == StIdle) && cl_valid_q;
  assign block_credit = (BlockCountBits + 1)'(block_count) + (BlockCountBits + 1)'(block_inflight_q)
      < (BlockCountBits + 1)'(BlockDepth);

  function automatic logic inside_range(axis_t value, cube_span_t first, cube_span_t last);
    return (cube_span_t'(value) >= first) && (cube_span_t'(value) <= last);
  endfunction

  // The inner range is held in blocks, so the test takes no shift. Whether each axis of the
  // block lies inside is registered with the block number, and a step only selects among the
  // prepared results, which keeps the range compares off occ_re_o.
  always_comb begin
    for (int a = 0; a < 3; a++) begin
      step_cubes[a] = AxisBits'(1) << block_bits_q[a];
      step_interior[a] = inside_range(st_cur_q[a] + AxisBits'(1), st_inner_first_q[a],
                                st_inner_last_q[a]);
    end
  end

  // a block inside the previous rings jumps to the far side of the row, and a row wholly
  // inside them jumps to the far side of its plane, as every row up to there is inside too
  assign interior = st_job_q.ring_scan && (&interior_q);
  assign skip_rows = interior && st_row_interior_q;
  assign next_x = interior ? st_jump_q : st_cur_q[0] + AxisBits'(1);
  assign row_end = skip_rows || (interior ? st_jump_end_q : (st_cur_q[0] >= st_hi_q[0]));
  assign next_y = skip_rows ? st_jump_y_q : st_cur_q[1] + AxisBits'(1);
  assign plane_end = skip_rows ? st_jump_y_end_q : (st_cur_q[1] >= st_hi_q[1]);
  // a ring, or a ball whose box spans at most two blocks an axis, skips the block test and
  // takes the bitmap read whenever the test pipeline leaves it free
  assign step_slot = block_credit && !(st_bypass_q && bo_valid);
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
      case (st_state_q)
        StIdle: begin
          if (st_load) begin
            st_state_q <= cl_empty_q ? StMark : StBlocks;
          end
        end
        StBlocks: begin
          if (step_advance && row_end && plane_end && st_cur_q[2] == st_hi_q[2]) begin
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
      st_job_q <= cl_job_q;
      st_bypass_q <= cl_job_q.ring_scan || (&load_narrow);
      st_jump_q <= AxisBits'(cl_jump_q);
      st_jump_y_q <= AxisBits'(cl_jump_y_q);
      st_jump_cube_q <= AxisBits'(cl_jump_q) << block_bits_q[0];
      st_jump_y_cube_q <= AxisBits'(cl_jump_y_q) << block_bits_q[1];
      for (int a = 0; a < 2; a++) begin
        st_lo_cube_q[a] <= cl_block_lo_q[a] << block_bits_q[a];
      end
      st_jump_end_q <= load_jump_end;
      st_jump_y_end_q <= load_jump_y_end;
      st_row_interior_q <= cl_job_q.ring_scan && load_row_interior;
      for (int a = 0; a < 3; a++) begin
        st_lo_q[a]       <= cl_block_lo_q[a];
        st_hi_q[a]       <= cl_block_hi_q[a];
        st_cur_q[a]      <= cl_block_lo_q[a];
        st_cube_q[a]     <= cl_block_lo_q[a] << block_bits_q[a];
        st_cube_lo_q[a]  <= cl_cube_lo_q[a];
        st_cube_hi_q[a]  <= cl_cube_hi_q[a];
        st_inner_lo_q[a] <= cl_inner_lo_q[a];
        st_inner_hi_q[a] <= cl_inner_hi_q[a];
        st_inner_first_q[a] <= cl_inner_first_q[a];
        st_inner_last_q[a] <= cl_inner_last_q[a];
        interior_q[a] <= inside_range(cl_block_lo_q[a], cl_inner_first_q[a], cl_inner_last_q[a]);
      end
      for (int a = 0; a < 2; a++) begin
        lo_interior_q[a] <= inside_range(cl_block_lo_q[a], cl_inner_first_q[a], cl_inner_last_q[a]);
      end
      jump_interior_q <= inside_range(AxisBits'(cl_jump_q), cl_inner_first_q[0],
                                      cl_inner_last_q[0]);
      jump_y_interior_q <= inside_range(AxisBits'(cl_jump_y_q), cl_inner_first_q[1],
                                        cl_inner_last_q[1]);
    end else if (step_advance) begin
      if (!row_end) begin
        st_cur_q[0] <= next_x;
        st_cube_q[0] <= interior ? st_jump_cube_q : st_cube_q[0] + step_cubes[0];
        interior_q[0] <= interior ? jump_interior_q : step_interior[0];
      end else begin
        st_cur_q[0] <= st_lo_q[0];
        st_cube_q[0] <= st_lo_cube_q[0];
        interior_q[0] <= lo_interior_q[0];
        if (!plane_end) begin
          st_cur_q[1] <= next_y;
          st_cube_q[1] <= skip_rows ? st_jump_y_cube_q : st_cube_q[1] + step_cubes[1];
          interior_q[1] <= skip_rows ? jump_y_interior_q : step_interior[1];
        end else begin
          st_cur_q[1] <= st_lo_q[1];
          st_cube_q[1] <= st_lo_cube_q[1];
          interior_q[1] <= lo_interior_q[1];
          st_cur_q[2] <= st_cur_q[2] + AxisBits'(1);
          st_cube_q[2] <= st_cube_q[2] + step_cubes[2];
          interior_q[2] <= step_interior[2];
        end
      end
    end
  end

  // block range in points, its bitmap word, and which of its rows lie in the box or ring
  always_comb begin
    for (int a = 0; a < 3; a++) begin
      block_number[a] = st_cur_q[a];
      block_cube[a] = st_cube_q[a];
    end
  end

  hfps_cube_morton #(
      .CODE_BITS(CubeBits),
      .AXIS_BITS(AxisBits)
  ) u_block_morton (
      .cube_i(block_number),
      .pick_i(block_pick_i),
      .code_o(block_code)
  );

  always_comb begin
    logic [15:0] lo[3];
    logic [15:0] hi[3];
    for (int a = 0; a < 3; a++) begin
      lo[a] = 16'(st_cur_q[a]) << block_shift_q[a];
      hi[a] = lo[a] | ((16'(1) << block_shift_q[a]) - 16'(1));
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
        block_item.outer[a][v] = (v < (1 << block_bits_q[a])) && (cube >= cube_span_t'(
            st_cube_lo_q[a])) && (cube <= cube_span_t'(st_cube_hi_q[a]));
        block_item.inner[a][v] = (cube >= st_inner_lo_q[a]) && (cube <= st_inner_hi_q[a]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bt_valid_q <= 1'b0;
    end else if (flush_i) begin
      bt_valid_q <= 1'b0;
    end else begin
      bt_valid_q <= (block_emit || mark_emit) && !st_bypass_q;
    end
  end

  // the test's inputs load while a tested job steps, as bt_valid_q qualifies them, which keeps
  // the step decode off their enable
  assign bt_load = (st_state_q != StIdle) && !st_bypass_q;

  always_ff @(posedge clk_i) begin
    if (bt_load) begin
      bt_item_q   <= block_item;
      bt_lo_q     <= block_lo;
      bt_hi_q     <= block_hi;
      bt_center_q <= center_i[st_job_q.tag];
      bt_bound_q  <= bound_i[st_job_q.tag];
    end
  end

  hfps_cube_mindist #(
      .payload_t   (block_item_t),
      .VALID_COPIES(3)
  ) u_block_test (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .in_valid_i   (bt_valid_q),
      .in_payload_i (bt_item_q),
      .center_i     (bt_center_q),
      .lo_i         (bt_lo_q),
      .hi_i         (bt_hi_q),
      .bound_i      (bt_bound_q),
      .out_valid_o  ({bo_port, bo_select, bo_valid}),
      .out_payload_o(bo_item),
      .out_pass_o   (bo_pass),
      .out_edge_o   (bo_edge)
  );

  assign bo_survive = bo_item.marker || bo_item.ring_scan || bo_pass;
  assign oc_take = (bo_valid && bo_survive) || bypass_emit;
  // the item register and the table port each select with a valid copy of their own
  assign oc_next = bo_select ? bo_item : block_item;
  // a bypassed block is taken only while no tested block leaves, and a marker reads nothing
  assign occ_re_o = ((bo_port && bo_survive && !bo_item.marker) || (st_bypass_q && block_emit))
      && !flush_i;
  assign occ_addr_o = bo_port ? bo_item.word_addr : block_item.word_addr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      oc_valid_q <= 1'b0;
    end else begin
      oc_valid_q <= oc_take && !flush_i;
    end
  end

  // the item is loaded every cycle, as oc_valid_q qualifies it, to keep the stepper's decode
  // off its enable
  always_ff @(posedge clk_i) begin
    oc_item_q <= oc_next;
  end

  // cubes outside the box of a ball, or off the shell of a ring, are never scanned
  always_comb begin
    for (int c = 0; c < 64; c++) begin
      logic in_outer;
      logic in_inner;
      in_outer = oc_item_q.outer[0][bit_offset_i[c][0]] && oc_item_q.outer[1][bit_offset_i[c][1]]
          && oc_item_q.outer[2][bit_offset_i[c][2]];
      in_inner = oc_item_q.inner[0][bit_offset_i[c][0]] && oc_item_q.inner[1][bit_offset_i[c][1]]
          && oc_item_q.inner[2][bit_offset_i[c][2]];
      cube_mask[c] = in_outer && !(oc_item_q.ring_scan && in_inner);
    end
  end

  // the masked word is registered before its emptiness decides the push
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      om_valid_q <= 1'b0;
    end else if (flush_i) begin
      om_valid_q <= 1'b0;
    end else begin
      om_valid_q <= oc_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (oc_valid_q) begin
      om_data_q.tag <= oc_item_q.tag;
      om_data_q.marker <= oc_item_q.marker;
      om_data_q.last <= oc_item_q.last;
      om_data_q.ring_scan <= oc_item_q.ring_scan;
      om_data_q.ring <= oc_item_q.ring;
      om_data_q.word_addr <= oc_item_q.word_addr;
      om_data_q.block <= oc_item_q.block;
      om_data_q.word <= oc_item_q.marker ? '0 : (occ_rdata_i & cube_mask);
    end
  end

  assign block_push = om_valid_q && (om_data_q.marker || (om_data_q.word != '0));
  assign block_push_data = om_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_inflight_q <= '0;
    end else if (flush_i) begin
      block_inflight_q <= '0;
    end else begin
      block_inflight_q <= block_inflight_q + BlockCountBits'(block_emit || mark_emit)
          - BlockCountBits'(bo_valid && !bo_survive) - BlockCountBits'(om_valid_q);
    end
  end

  // every word goes through the queue, so that the scanner's ready never reaches its writes
  assign block_fifo_push = block_push;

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

  assign block_pop = block_ready_i && block_out_valid;
  assign block_valid_o = block_out_valid;
  assign block_o = block_out;

  assign busy_o = jb_valid_q || bx_valid_q || cl_valid_q || (st_state_q != StIdle) || bt_valid_q || (block_inflight_q != '0)
      || (block_count != '0);

`ifndef SYNTHESIS
  for (genvar a = 0; a < 3; a++) begin : g_interior
    a_interior :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      st_state_q != StIdle |-> interior_q[a] == inside_range(st_cur_q[a], st_inner_first_q[a],
                                                       st_inner_last_q[a]));
  end
  a_occ_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !flush_i |-> !(bypass_emit && bo_valid));
  a_block_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    block_fifo_push && !flush_i |-> block_room);
  a_mark_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    st_state_q == StBlocks && !flush_i |-> !st_job_q.mark_only);
  a_block_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    block_emit && !flush_i |-> block_code[5:0] == '0);
  a_job_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_valid_i && !job_ready_o |=> flush_i || job_valid_i && $stable(
      job_i
  ));
  a_block_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    block_valid_o && !block_ready_i && !flush_i |=> flush_i || block_valid_o && $stable(
      block_o
  ));
  a_word_occupied :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    block_valid_o && !block_o.marker && !flush_i |-> block_o.word != '0);
  a_step_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    st_state_q == StBlocks && !flush_i |-> st_cur_q[1] <= st_hi_q[1] && st_cur_q[2] <= st_hi_q[2]
      && st_cur_q[0] <= st_hi_q[0]);
  for (genvar a = 0; a < 3; a++) begin : g_block_range
    a_block_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      cl_valid_q |-> cl_block_lo_q[a] == cl_cube_lo_q[a] >> block_bits_q[a]
          && cl_block_hi_q[a] == cl_cube_hi_q[a] >> block_bits_q[a]);
  end
`endif

endmodule
/* verilator lint_on SYNCASYNCNET */
