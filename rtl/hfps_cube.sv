// disable iff samples the reset, which is also the flops' asynchronous reset
/* verilator lint_off SYNCASYNCNET */
module hfps_cube #(
    parameter hfps_pkg::cfg_t CFG = hfps_pkg::CFG,
    parameter type query_t = hfps_pkg::query_t,
    parameter type page_req_t = hfps_pkg::page_req_t,
    parameter type qdone_t = hfps_pkg::qdone_t,
    parameter type ptab_entry_t = hfps_pkg::ptab_entry_t,
    parameter type thresh_t = hfps_pkg::thresh_t,
    localparam int unsigned CubeBits = CFG.cube_bits,
    localparam int unsigned CubePtrBits = CFG.cube_ptr_bits,
    localparam int unsigned PageBits = CFG.page_bits,
    localparam int unsigned OccWordBits = CFG.cube_bits - 6,
    localparam int unsigned TagBits = CFG.tag_bits,
    localparam int unsigned Queries = 1 << CFG.tag_bits
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               clear_i,
    input  logic                               discard_i,
    input  hfps_pkg::split_t                   split_i,
    input  logic                               qry_valid_i,
    output logic                               qry_ready_o,
    input  query_t                             qry_i,
    output logic                               occ_re_o,
    output logic             [OccWordBits-1:0] occ_addr_o,
    input  logic             [           63:0] occ_rdata_i,
    output logic                               ptr_re_o,
    output logic             [   CubeBits-1:0] ptr_addr_o,
    input  logic             [CubePtrBits-1:0] ptr_rdata_i,
    output logic                               ptab_re_o,
    output logic             [CubePtrBits-1:0] ptab_addr_o,
    input  ptab_entry_t                        ptab_rdata_i,
    output logic                               next_re_o,
    output logic             [   PageBits-1:0] next_addr_o,
    input  logic             [   PageBits-1:0] next_rdata_i,
    output logic                               box_re_o,
    output logic             [   PageBits-1:0] box_addr_o,
    input  hfps_pkg::box_t                     box_rdata_i,
    output logic                               req_valid_o,
    input  logic                               req_ready_i,
    output page_req_t                          req_o,
    output logic                               qdone_valid_o,
    output qdone_t                             qdone_o,
    input  logic                               retire_valid_i,
    input  logic             [    TagBits-1:0] retire_tag_i,
    input  thresh_t                            thresh_i,
    output logic                               busy_o
);

  import hfps_pkg::*;

  localparam int unsigned AxisBits = 8;
  localparam int unsigned PosBits = 5;
  localparam int unsigned RingBits = 8;
  localparam int unsigned JobDepth = 8;
  localparam int unsigned CenterDepth = Queries;
  localparam int unsigned JobCountBits = $clog2(JobDepth + 1);
  localparam int unsigned CenterCountBits = $clog2(CenterDepth + 1);
  localparam int unsigned CountWidth = PageBits + 1;
  localparam int unsigned KWidth = $clog2(CFG.k_max + 1);
  localparam int unsigned SettleBits = KWidth + 1;
  localparam int unsigned SettleExtra = 4;
  localparam int unsigned GapBits = 16;
  localparam int unsigned HalfBits = 8;
  localparam int unsigned LengthBits = 6;
  localparam int unsigned ReachBits = 17;

  typedef logic [TagBits-1:0] qtag_t;
  typedef logic [2:0][AxisBits-1:0] cube_coord_t;

  typedef struct packed {
    qtag_t               tag;
    logic                mark_only;
    logic                ring_scan;
    logic [RingBits-1:0] ring;
    logic                last;
  } job_t;

  typedef struct packed {
    qtag_t               tag;
    logic                marker;
    logic                last;
    logic [CubeBits-1:0] code;
    cube_coord_t         cube;
  } cube_item_t;

  typedef struct packed {
    qtag_t               tag;
    logic                marker;
    logic                last;
    logic [PageBits-1:0] page;
    logic [Lanes-1:0]    mask;
  } page_item_t;

  typedef enum logic [2:0] {
    KnnIdle,
    KnnRing,
    KnnRetire,
    KnnSettle,
    KnnDecide,
    KnnPush,
    KnnFinish
  } knn_state_e;

  typedef enum logic [3:0] {
    DecIdle,
    DecEdge,
    DecGap,
    DecMinAxis,
    DecMinPair,
    DecMinAll,
    DecSquareParts,
    DecSquare,
    DecCompare
  } dec_state_e;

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

  // half-width R of the ball's box with R * R >= D, in eighths of the power of two above sqrt(D)
  function automatic logic [ReachBits-1:0] reach_of(logic [LengthBits-1:0] length, dist_t bound);
    logic [LengthBits-1:0] half;
    logic [ ReachBits-1:0] reach;
    half  = (length + LengthBits'(1)) >> 1;
    reach = ReachBits'(1) << half;
    if (half >= LengthBits'(3)) begin
      for (int step = 7; step >= 4; step--) begin
        if ({2'b00, bound} <= (34'(step * step) << (2 * half - 6))) begin
          reach = ReachBits'(step) << (half - 3);
        end
      end
    end
    return reach;
  endfunction

  function automatic logic [15:0] axis_of(coord_t point, int axis);
    case (axis)
      0: return 16'(point.x);
      1: return 16'(point.y);
      default: return 16'(point.z);
    endcase
  endfunction

  logic flush;
  logic accept;

  // geometry of the split
  logic [2:0][3:0] split_axis;
  logic [2:0][AxisBits-1:0][PosBits-1:0] pos;
  logic [2:0][3:0] shift;
  logic [2:0][1:0] block_bits;
  logic [2:0][4:0] block_shift;
  logic [2:0][2:0] box_shift;
  logic [2:0][AxisBits-1:0] grid_max;
  logic [2:0][AxisBits-1:0][PosBits-1:0] pos_q;
  logic [2:0][3:0] shift_q;
  logic [2:0][1:0] block_bits_q;
  logic [2:0][4:0] block_shift_q;
  logic [2:0][2:0] box_shift_q;
  logic [2:0][AxisBits-1:0] grid_max_q;

  // queries by tag
  coord_t [Queries-1:0] center_q;
  dist_t [Queries-1:0] bound_q;
  logic [LengthBits-1:0] length_q[Queries];
  logic [Queries-1:0][ReachBits-1:0] reach_q;
  logic [Queries-1:0] knn_q;
  logic [KWidth-1:0] k_q[Queries];
  logic [Queries-1:0][2:0][AxisBits-1:0] center_cube_q;
  logic [Queries-1:0][CubeBits-1:0] center_code_q;
  logic [Queries-1:0] inflight_q;
  logic [CountWidth-1:0] req_count_q[Queries];
  logic [CountWidth-1:0] retire_count_q[Queries];

  // second query stage, center cube
  logic q1_valid_q;
  qtag_t q1_tag_q;
  cube_coord_t q1_cube;
  logic [CubeBits-1:0] q1_code;
  logic center_push;
  logic center_fifo_push;
  logic center_queued;
  cube_item_t center_queued_item;
  cube_item_t center_item;
  logic center_valid;
  logic center_ready;
  cube_item_t center_out;
  logic [CenterCountBits-1:0] center_count;
  logic center_room;

  // scan jobs
  logic job_push;
  job_t job_push_data;
  job_t q1_job;
  logic job_valid;
  logic job_ready;
  job_t job_out;
  logic [JobCountBits-1:0] job_count;
  logic job_room;

  // stream between scan and walk
  logic scan_valid;
  logic scan_ready;
  cube_item_t scan_item;
  logic scan_busy;
  logic walk_busy;

  // output
  logic page_valid;
  logic page_ready;
  page_item_t page_item;
  logic req_take;
  logic marker_pop;
  logic qdone_valid_q;
  qdone_t qdone_q;

  // kNN rings
  knn_state_e knn_state_q[Queries];
  logic [RingBits-1:0] ring_q[Queries];
  logic [SettleBits-1:0] settle_q[Queries];
  logic [Queries-1:0] stop_q;
  logic [Queries-1:0] want_decide;
  logic [Queries-1:0] want_push;
  logic dec_start;
  qtag_t dec_pick;
  dec_state_e dec_state_q;
  qtag_t dec_tag_q;
  logic signed [AxisBits+1:0] dec_lo_q[3];
  logic [AxisBits+1:0] dec_hi_q[3];
  logic [2:0] dec_has_lo_q;
  logic [2:0] dec_has_hi_q;
  logic [GapBits-1:0] dec_gap_lo_q[3];
  logic [GapBits-1:0] dec_gap_hi_q[3];
  logic [GapBits-1:0] dec_min_q[3];
  logic dec_covered_q;
  logic [2*GapBits-1:0] dec_low_part_q;
  logic [2*GapBits-1:0] dec_high_part_q;
  logic [2*GapBits-1:0] dec_square_q;
  logic push_grant;
  qtag_t push_pick;
  job_t push_job;

  assign flush = clear_i || discard_i;

  // geometry; the Morton code takes one bit a round from each axis still within its split
  always_comb begin
    split_axis[0] = split_i.sx;
    split_axis[1] = split_i.sy;
    split_axis[2] = split_i.sz;
    for (int i = 0; i < AxisBits; i++) begin
      logic [PosBits-1:0] base;
      base = '0;
      for (int a = 0; a < 3; a++) begin
        base = base + ((split_axis[a] < 4'(i)) ? PosBits'(split_axis[a]) : PosBits'(i));
      end
      for (int a = 0; a < 3; a++) begin
        pos[a][i] = (4'(i) < split_axis[a]) ? base : '1;
        if (4'(i) < split_axis[a]) begin
          base = base + PosBits'(1);
        end
      end
    end
    shift[0] = 4'(XBits) - split_axis[0];
    shift[1] = 4'(YBits) - split_axis[1];
    shift[2] = 4'(ZBits) - split_axis[2];
    for (int a = 0; a < 3; a++) begin
      block_bits[a] = '0;
      for (int i = 0; i < 3; i++) begin
        if (pos[a][i] < PosBits'(BlockBits)) begin
          block_bits[a] = block_bits[a] + 2'd1;
        end
      end
      block_shift[a] = 5'(block_bits[a]) + 5'(shift[a]);
      box_shift[a] = (shift[a] > 4'(BoxBits)) ? 3'(shift[a] - 4'(BoxBits)) : '0;
      grid_max[a] = AxisBits'((9'(1) << split_axis[a]) - 9'(1));
    end
  end

  // query intake
  assign qry_ready_o = discard_i || (!clear_i
      && ((JobCountBits + 1)'(job_count) + (JobCountBits + 1)'(q1_valid_q)
          < (JobCountBits + 1)'(JobDepth))
      && ((CenterCountBits + 1)'(center_count) + (CenterCountBits + 1)'(q1_valid_q)
          < (CenterCountBits + 1)'(CenterDepth)));
  assign accept = qry_valid_i && qry_ready_o && !flush;

  always_ff @(posedge clk_i) begin
    if (accept) begin
      pos_q <= pos;
      shift_q <= shift;
      block_bits_q <= block_bits;
      block_shift_q <= block_shift;
      box_shift_q <= box_shift;
      grid_max_q <= grid_max;
      center_q[qry_i.tag] <= qry_i.center.pos;
      bound_q[qry_i.tag] <= (qry_i.mode == ModeKnn) ? '1 : qry_i.bound;
      knn_q[qry_i.tag] <= (qry_i.mode == ModeKnn);
      k_q[qry_i.tag] <= qry_i.k;
      length_q[qry_i.tag] <= bit_length(qry_i.bound);
    end
    if (q1_valid_q) begin
      reach_q[q1_tag_q] <= reach_of(length_q[q1_tag_q], bound_q[q1_tag_q]);
      center_cube_q[q1_tag_q] <= q1_cube;
      center_code_q[q1_tag_q] <= q1_code;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      q1_valid_q <= 1'b0;
      q1_tag_q   <= '0;
    end else begin
      q1_valid_q <= accept;
      if (accept) begin
        q1_tag_q <= qry_i.tag;
      end
    end
  end

  always_comb begin
    for (int a = 0; a < 3; a++) begin
      q1_cube[a] = AxisBits'(axis_of(center_q[q1_tag_q], a) >> shift_q[a]);
    end
  end

  hfps_cube_morton #(
      .CODE_BITS(CubeBits),
      .AXIS_BITS(AxisBits)
  ) u_center_morton (
      .cube_i(q1_cube),
      .pos_i (pos_q),
      .code_o(q1_code)
  );

  // the center cube skips the scan and the cube test; a zero bound visits nothing
  assign center_push = q1_valid_q && !flush && (knn_q[q1_tag_q] || bound_q[q1_tag_q] != '0);
  assign center_item = '{
          tag: q1_tag_q,
          marker: 1'b0,
          last: 1'b0,
          code: q1_code,
          cube: q1_cube
      };

  // an empty queue hands the center cube straight to the lookup
  assign center_fifo_push = center_push && !(!center_queued && center_ready);
  assign center_valid = center_queued || center_push;
  assign center_out = center_queued ? center_queued_item : center_item;

  hfps_fifo #(
      .T    (cube_item_t),
      .DEPTH(CenterDepth)
  ) u_center_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush),
      .in_valid_i (center_fifo_push),
      .in_ready_o (center_room),
      .in_data_i  (center_item),
      .out_valid_o(center_queued),
      .out_ready_i(center_ready && center_queued),
      .out_data_o (center_queued_item),
      .count_o    (center_count)
  );

  // ring 0 of a kNN query is the center cube alone
  always_comb begin
    q1_job.tag = q1_tag_q;
    q1_job.mark_only = knn_q[q1_tag_q];
    q1_job.ring_scan = 1'b0;
    q1_job.ring = '0;
    q1_job.last = !knn_q[q1_tag_q];
  end

  assign job_push = (q1_valid_q || push_grant) && !flush;
  assign job_push_data = q1_valid_q ? q1_job : push_job;

  hfps_fifo #(
      .T    (job_t),
      .DEPTH(JobDepth)
  ) u_job_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush),
      .in_valid_i (job_push),
      .in_ready_o (job_room),
      .in_data_i  (job_push_data),
      .out_valid_o(job_valid),
      .out_ready_i(job_ready),
      .out_data_o (job_out),
      .count_o    (job_count)
  );

  hfps_cube_scan #(
      .CFG        (CFG),
      .job_t      (job_t),
      .cube_item_t(cube_item_t)
  ) u_scan (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush),
      .shift_i      (shift_q),
      .block_bits_i (block_bits_q),
      .block_shift_i(block_shift_q),
      .grid_max_i   (grid_max_q),
      .pos_i        (pos_q),
      .center_i     (center_q),
      .bound_i      (bound_q),
      .reach_i      (reach_q),
      .center_cube_i(center_cube_q),
      .center_code_i(center_code_q),
      .job_valid_i  (job_valid),
      .job_ready_o  (job_ready),
      .job_i        (job_out),
      .occ_re_o     (occ_re_o),
      .occ_addr_o   (occ_addr_o),
      .occ_rdata_i  (occ_rdata_i),
      .cube_valid_o (scan_valid),
      .cube_ready_i (scan_ready),
      .cube_o       (scan_item),
      .busy_o       (scan_busy)
  );

  hfps_cube_walk #(
      .CFG         (CFG),
      .cube_item_t (cube_item_t),
      .page_item_t (page_item_t),
      .ptab_entry_t(ptab_entry_t)
  ) u_walk (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush),
      .shift_i      (shift_q),
      .box_shift_i  (box_shift_q),
      .center_i     (center_q),
      .bound_i      (bound_q),
      .first_valid_i(center_valid),
      .first_ready_o(center_ready),
      .first_i      (center_out),
      .cube_valid_i (scan_valid),
      .cube_ready_o (scan_ready),
      .cube_i       (scan_item),
      .ptr_re_o     (ptr_re_o),
      .ptr_addr_o   (ptr_addr_o),
      .ptr_rdata_i  (ptr_rdata_i),
      .ptab_re_o    (ptab_re_o),
      .ptab_addr_o  (ptab_addr_o),
      .ptab_rdata_i (ptab_rdata_i),
      .next_re_o    (next_re_o),
      .next_addr_o  (next_addr_o),
      .next_rdata_i (next_rdata_i),
      .box_re_o     (box_re_o),
      .box_addr_o   (box_addr_o),
      .box_rdata_i  (box_rdata_i),
      .page_valid_o (page_valid),
      .page_ready_i (page_ready),
      .page_o       (page_item),
      .busy_o       (walk_busy)
  );

  // page requests; a marker closes a ring or a query
  assign req_valid_o = page_valid && !page_item.marker && !discard_i;
  assign marker_pop = page_valid && page_item.marker && !flush;
  assign page_ready = page_item.marker || req_ready_i || flush;
  assign req_take = req_valid_o && req_ready_i && !clear_i;

  always_comb begin
    req_o = '0;
    req_o.tag = page_item.tag;
    req_o.page = page_item.page;
    req_o.mask = page_item.mask;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      qdone_valid_q <= 1'b0;
      qdone_q <= '0;
    end else begin
      qdone_valid_q <= marker_pop && page_item.last;
      if (marker_pop && page_item.last) begin
        qdone_q.tag   <= page_item.tag;
        qdone_q.pages <= req_count_q[page_item.tag];
      end
    end
  end

  assign qdone_valid_o = qdone_valid_q;
  assign qdone_o = qdone_q;

  // request and retire counts by tag
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
      for (int t = 0; t < Queries; t++) begin
        req_count_q[t]    <= '0;
        retire_count_q[t] <= '0;
      end
    end else if (flush) begin
      inflight_q <= '0;
    end else begin
      for (int t = 0; t < Queries; t++) begin
        if (accept && qry_i.tag == qtag_t'(t)) begin
          inflight_q[t]     <= 1'b1;
          req_count_q[t]    <= '0;
          retire_count_q[t] <= '0;
        end else begin
          if (marker_pop && page_item.last && page_item.tag == qtag_t'(t)) begin
            inflight_q[t] <= 1'b0;
          end
          if (req_take && page_item.tag == qtag_t'(t)) begin
            req_count_q[t] <= req_count_q[t] + CountWidth'(1);
          end
          if (retire_valid_i && retire_tag_i == qtag_t'(t)) begin
            retire_count_q[t] <= retire_count_q[t] + CountWidth'(1);
          end
        end
      end
    end
  end

  // kNN ring control by tag
  always_comb begin
    for (int t = 0; t < Queries; t++) begin
      want_decide[t] = (knn_state_q[t] == KnnDecide);
      want_push[t]   = (knn_state_q[t] == KnnPush);
    end
    dec_pick  = '0;
    push_pick = '0;
    for (int t = Queries - 1; t >= 0; t--) begin
      if (want_decide[t]) begin
        dec_pick = qtag_t'(t);
      end
      if (want_push[t]) begin
        push_pick = qtag_t'(t);
      end
    end
  end

  assign dec_start = (dec_state_q == DecIdle) && (|want_decide) && !flush;

  // a decided ring yields to a new query for the job queue
  assign push_grant = (|want_push) && !q1_valid_q && !accept && !flush
      && (job_count < JobCountBits'(JobDepth));

  always_comb begin
    push_job.tag = push_pick;
    push_job.mark_only = stop_q[push_pick];
    push_job.ring_scan = !stop_q[push_pick];
    push_job.ring = ring_q[push_pick] + RingBits'(1);
    push_job.last = stop_q[push_pick];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int t = 0; t < Queries; t++) begin
        knn_state_q[t] <= KnnIdle;
        ring_q[t] <= '0;
        settle_q[t] <= '0;
        stop_q[t] <= 1'b0;
      end
    end else if (flush) begin
      for (int t = 0; t < Queries; t++) begin
        knn_state_q[t] <= KnnIdle;
      end
    end else begin
      for (int t = 0; t < Queries; t++) begin
        unique case (knn_state_q[t])
          KnnIdle: begin
            if (q1_valid_q && q1_tag_q == qtag_t'(t) && knn_q[t]) begin
              knn_state_q[t] <= KnnRing;
              ring_q[t] <= '0;
            end
          end
          KnnRing: begin
            if (marker_pop && !page_item.last && page_item.tag == qtag_t'(t)) begin
              knn_state_q[t] <= KnnRetire;
            end
          end
          KnnRetire: begin
            if (retire_count_q[t] == req_count_q[t]) begin
              knn_state_q[t] <= KnnSettle;
              settle_q[t] <= SettleBits'(k_q[t]) + SettleBits'(SettleExtra);
            end
          end
          KnnSettle: begin
            settle_q[t] <= settle_q[t] - SettleBits'(1);
            if (settle_q[t] == '0) begin
              knn_state_q[t] <= KnnDecide;
            end
          end
          KnnDecide: begin
            if (dec_state_q == DecCompare && dec_tag_q == qtag_t'(t)) begin
              knn_state_q[t] <= KnnPush;
            end
          end
          KnnPush: begin
            if (push_grant && push_pick == qtag_t'(t)) begin
              knn_state_q[t] <= stop_q[t] ? KnnFinish : KnnRing;
              ring_q[t] <= ring_q[t] + RingBits'(1);
            end
          end
          KnnFinish: begin
            if (marker_pop && page_item.last && page_item.tag == qtag_t'(t)) begin
              knn_state_q[t] <= KnnIdle;
            end
          end
          default: knn_state_q[t] <= KnnIdle;
        endcase
        if (dec_state_q == DecCompare && dec_tag_q == qtag_t'(t)) begin
          stop_q[t] <= dec_covered_q || (thresh_i.valid[t]
              && ({1'b0, thresh_i.key[t].dval} < {1'b0, dec_square_q}));
        end
      end
    end
  end

  // stop test: squared distance from the center to the nearest cube outside the rings
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_state_q <= DecIdle;
      dec_tag_q   <= '0;
    end else if (flush) begin
      dec_state_q <= DecIdle;
    end else begin
      unique case (dec_state_q)
        DecIdle: begin
          if (dec_start) begin
            dec_state_q <= DecEdge;
            dec_tag_q   <= dec_pick;
          end
        end
        DecEdge: dec_state_q <= DecGap;
        DecGap: dec_state_q <= DecMinAxis;
        DecMinAxis: dec_state_q <= DecMinPair;
        DecMinPair: dec_state_q <= DecMinAll;
        DecMinAll: dec_state_q <= DecSquareParts;
        DecSquareParts: dec_state_q <= DecSquare;
        DecSquare: dec_state_q <= DecCompare;
        DecCompare: dec_state_q <= DecIdle;
        default: dec_state_q <= DecIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    unique case (dec_state_q)
      DecEdge: begin
        for (int a = 0; a < 3; a++) begin
          dec_lo_q[a] <= $signed(
              {2'b00, center_cube_q[dec_tag_q][a]}
          ) - $signed(
              {2'b00, ring_q[dec_tag_q]}
          );
          dec_hi_q[a] <= (AxisBits + 2)'(center_cube_q[dec_tag_q][a])
              + (AxisBits + 2)'(ring_q[dec_tag_q]) + (AxisBits + 2)'(1);
          dec_has_lo_q[a] <= (center_cube_q[dec_tag_q][a] > ring_q[dec_tag_q]);
          dec_has_hi_q[a] <= ((AxisBits + 1)'(center_cube_q[dec_tag_q][a])
              + (AxisBits + 1)'(ring_q[dec_tag_q])) < (AxisBits + 1)'(grid_max_q[a]);
        end
      end
      DecGap: begin
        for (int a = 0; a < 3; a++) begin
          logic [GapBits:0] lo_edge;
          logic [GapBits:0] hi_edge;
          lo_edge = (GapBits + 1)'(dec_lo_q[a]) << shift_q[a];
          hi_edge = (GapBits + 1)'(dec_hi_q[a]) << shift_q[a];
          dec_gap_lo_q[a] <= dec_has_lo_q[a] ? GapBits'((GapBits + 1)'(axis_of(
              center_q[dec_tag_q], a
          )) + (GapBits + 1)'(1) - lo_edge) : '1;
          dec_gap_hi_q[a] <= dec_has_hi_q[a] ? GapBits'(hi_edge - (GapBits + 1)'(axis_of(
              center_q[dec_tag_q], a
          ))) : '1;
        end
      end
      DecMinAxis: begin
        for (int a = 0; a < 3; a++) begin
          dec_min_q[a] <= (dec_gap_lo_q[a] < dec_gap_hi_q[a]) ? dec_gap_lo_q[a] : dec_gap_hi_q[a];
        end
        dec_covered_q <= !(|dec_has_lo_q) && !(|dec_has_hi_q);
      end
      DecMinPair: begin
        dec_min_q[0] <= (dec_min_q[0] < dec_min_q[1]) ? dec_min_q[0] : dec_min_q[1];
      end
      DecMinAll: begin
        dec_min_q[0] <= (dec_min_q[0] < dec_min_q[2]) ? dec_min_q[0] : dec_min_q[2];
      end
      DecSquareParts: begin
        dec_low_part_q  <= (2 * GapBits)'(dec_min_q[0][HalfBits-1:0] * dec_min_q[0]);
        dec_high_part_q <= (2 * GapBits)'(dec_min_q[0][GapBits-1:HalfBits] * dec_min_q[0]);
      end
      DecSquare: begin
        dec_square_q <= dec_low_part_q + (dec_high_part_q << HalfBits);
      end
      default: begin
      end
    endcase
  end

  assign busy_o = (|inflight_q) || q1_valid_q || (job_count != '0) || (center_count != '0)
      || scan_busy || walk_busy || qdone_valid_q || (dec_state_q != DecIdle);

`ifndef SYNTHESIS
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush)
    req_valid_o && !req_ready_i |=> req_valid_o && $stable(
      req_o
  ));
  a_qry_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush)
    qry_valid_i && !qry_ready_o |=> qry_valid_i && $stable(
      qry_i
  ));
  a_tag_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush)
    accept |-> !inflight_q[qry_i.tag]);
  a_job_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush) job_push |-> job_room);
  a_center_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush) center_fifo_push |-> center_room);
  a_request_inflight :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush)
    page_valid |-> inflight_q[page_item.tag]);
  a_mask_low :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush)
    req_valid_o |-> req_o.mask[0] && ((req_o.mask & (req_o.mask + 1'b1)) == '0));
  for (genvar t = 0; t < Queries; t++) begin : g_count
    a_retire_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni || flush)
      retire_count_q[t] <= req_count_q[t]);
  end
  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {qry_valid_i, req_ready_i, retire_valid_i, clear_i, discard_i}
  ));
`endif

endmodule
