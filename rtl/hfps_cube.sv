// disable iff samples the reset, which is also the flops' asynchronous reset
/* verilator lint_off SYNCASYNCNET */
module hfps_cube #(
    parameter hfps_pkg::cfg_t CFG = hfps_pkg::CFG,
    parameter type query_t = hfps_pkg::query_t,
    parameter type page_req_t = hfps_pkg::page_req_t,
    parameter type qdone_t = hfps_pkg::qdone_t,
    parameter type ptab_entry_t = hfps_pkg::ptab_entry_t,
    parameter type thresh_t = hfps_pkg::thresh_t,
    parameter int unsigned JOB_DEPTH = 8,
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
  localparam int unsigned JobDepth = JOB_DEPTH;
  localparam int unsigned CenterDepth = Queries;
  localparam int unsigned JobCountBits = $clog2(JobDepth + 1);
  localparam int unsigned CenterCountBits = $clog2(CenterDepth + 1);
  localparam int unsigned CountWidth = PageBits + 1;
  localparam int unsigned KWidth = $clog2(CFG.k_max + 1);
  localparam int unsigned ReachBits = 17;
  localparam int unsigned RingLookahead = 0;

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
    qtag_t               tag;
    logic                marker;
    logic                last;
    logic [PageBits-1:0] page;
    logic [Lanes-1:0]    mask;
  } page_item_t;

  function automatic logic [15:0] axis_of(coord_t point, int axis);
    case (axis)
      0: return 16'(point.x);
      1: return 16'(point.y);
      default: return 16'(point.z);
    endcase
  endfunction

  logic discard_q;
  logic clear_q;
  logic flush;
  logic walk_flush_q;
  logic bits_flush_q;
  logic query_room;
  logic accept;
  logic qry_ready_q;
  logic [JobCountBits:0] job_held;
  logic [CenterCountBits:0] center_held;
  logic [2:0] job_step;
  logic [2:0] center_step;

  // geometry of the split
  logic [2:0][3:0] split_axis;
  logic [2:0][AxisBits-1:0][PosBits-1:0] pos;
  logic [2:0][3:0] shift;
  logic [2:0][1:0] block_bits;
  logic [2:0][2:0] box_shift;
  logic [2:0][AxisBits-1:0] grid_max;
  logic [2:0][AxisBits-1:0][PosBits-1:0] pos_q;
  logic [2:0][3:0] shift_q;
  logic [2:0][1:0] block_bits_q;
  logic [2:0][4:0] block_shift_q;
  logic [2:0][2:0] box_shift_q;
  logic [2:0][AxisBits-1:0] grid_max_q;
  logic [63:0][2:0][2:0] bit_offset;
  logic [63:0][2:0][2:0] bit_offset_q;
  logic [2:0][AxisBits-1:0][PosBits-1:0] block_pos;
  logic [CubeBits-1:0][2:0][AxisBits-1:0] block_pick_q;

  // queries by tag
  coord_t [Queries-1:0] center_q;
  logic [Queries-1:0][KWidth-1:0] k_q;
  logic [Queries-1:0][2:0][AxisBits-1:0] center_cube_q;
  logic [Queries-1:0][CubeBits-1:0] center_code_q;
  logic [Queries-1:0] inflight_q;
  logic [Queries-1:0][CountWidth-1:0] req_count_q;
  logic [Queries-1:0][CountWidth-1:0] retire_count_q;

  // bounds and reach by tag
  thresh_t thresh;
  dist_t [Queries-1:0] test_bound;
  logic [Queries-1:0][ReachBits-1:0] reach;
  logic [Queries-1:0][ReachBits-1:0] knn_reach;
  logic [Queries-1:0] knn_clamp;

  // second query stage, center cube
  logic q1_valid_q;
  // the center cube's valid toward the lookup, apart from the fan-out of q1_valid_q
  (* keep *)
  logic q1_center_q;
  qtag_t q1_tag_q;
  logic q1_knn_q;
  logic q1_visit_q;
  logic q2_valid_q;
  qtag_t q2_tag_q;
  cube_coord_t q1_cube_q;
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

  // bitmap words and cubes between the units
  logic word_valid;
  logic word_ready;
  block_word_t word_item;
  logic block_busy;
  logic bits_busy;
  logic scan_valid;
  logic scan_ready;
  cube_item_t scan_item;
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
  logic ring_push_valid;
  logic ring_push_ready;
  logic ring_push;
  job_t ring_job;
  logic ring_busy;

  // clear and discard reach the queues a cycle late, while the handshakes obey them at once
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      discard_q <= 1'b0;
      clear_q   <= 1'b0;
    end else begin
      discard_q <= discard_i;
      clear_q   <= clear_i;
    end
  end

  assign flush = clear_q || discard_q;

  // The walk and the bit scan have flush registers of their own, which take their table reads and
  // pushes off the fan-out of the shared flush. They are formed from the inputs rather than from
  // clear_q and discard_q.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_flush_q <= 1'b0;
      bits_flush_q <= 1'b0;
    end else begin
      walk_flush_q <= clear_i || discard_i;
      bits_flush_q <= clear_i || discard_i;
    end
  end

  // the Morton code takes one bit a round from each axis still within its split
  always_comb begin
    split_axis[0] = split_i.sx;
    split_axis[1] = split_i.sy;
    split_axis[2] = split_i.sz;
    // bit i of an axis follows i bits of its own, the bits of rounds 0 to i of the axes before it
    // and of rounds 0 to i - 1 of the axes after it, summed apart rather than carried along
    for (int i = 0; i < AxisBits; i++) begin
      for (int a = 0; a < 3; a++) begin
        logic [PosBits-1:0] ahead;
        ahead = PosBits'(i);
        for (int b = 0; b < 3; b++) begin
          if (b < a) begin
            ahead = ahead + ((split_axis[b] <= 4'(i)) ? PosBits'(split_axis[b]) : PosBits'(i + 1));
          end else if (b > a) begin
            ahead = ahead + ((split_axis[b] < 4'(i)) ? PosBits'(split_axis[b]) : PosBits'(i));
          end
        end
        pos[a][i] = (4'(i) < split_axis[a]) ? ahead : '1;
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
      box_shift[a] = (shift[a] > 4'(BoxBits)) ? 3'(shift[a] - 4'(BoxBits)) : '0;
      grid_max[a]  = AxisBits'((9'(1) << split_axis[a]) - 9'(1));
    end
  end

  // One-hot code positions of the axis bits, so that a Morton code is an AND-OR of the cube bits.
  // Bit i of an axis lands on a code bit from i to 3 i + 2, and a block number's bit i on one up
  // to 3 i + 11. Picks outside that span are left zero, which trims the compares and the OR.
  function automatic logic [CubeBits-1:0][2:0][AxisBits-1:0] pick_of(
      logic [2:0][AxisBits-1:0][PosBits-1:0] position, int spread);
    logic [CubeBits-1:0][2:0][AxisBits-1:0] pick;
    pick = '0;
    for (int c = 0; c < CubeBits; c++) begin
      for (int a = 0; a < 3; a++) begin
        for (int i = 0; i < AxisBits && i <= c; i++) begin
          if (c <= 3 * i + spread) begin
            pick[c][a][i] = (position[a][i] == PosBits'(c));
          end
        end
      end
    end
    return pick;
  endfunction

  // in-block offsets of each bitmap bit, from the low Morton bits
  always_comb begin
    for (int c = 0; c < 64; c++) begin
      logic [5:0] code_bits;
      code_bits = 6'(c);
      for (int a = 0; a < 3; a++) begin
        bit_offset[c][a] = '0;
        for (int i = 0; i < 3; i++) begin
          if (pos_q[a][i] < PosBits'(BlockBits)) begin
            bit_offset[c][a][i] = code_bits[pos_q[a][i][2:0]];
          end
        end
      end
    end
  end

  // Morton positions of a block number's bits, which spares the stepper the shift to cubes
  always_comb begin
    for (int a = 0; a < 3; a++) begin
      for (int i = 0; i < AxisBits; i++) begin
        block_pos[a][i] = '1;
        for (int b = 0; b < 4; b++) begin
          if (block_bits_q[a] == 2'(b) && i + b < AxisBits) begin
            block_pos[a][i] = pos_q[a][i+b];
          end
        end
      end
    end
  end

  // the split is stable for the job, so the offsets can settle a cycle after the first query
  always_ff @(posedge clk_i) begin
    bit_offset_q <= bit_offset;
    block_pick_q <= pick_of(block_pos, 11);
  end

  // query intake
  // The ready is a register, loaded with the room of the job and center queues in the next
  // cycle. Each count with the query stage comes from registers, and the entries that move in
  // and out this cycle only select one of its prepared compares.
  assign qry_ready_o = qry_ready_q;
  assign accept = qry_valid_i && qry_ready_q && !flush && !discard_i && !clear_i;

  assign job_held = (JobCountBits + 1)'(job_count) + (JobCountBits + 1)'(q1_valid_q);
  assign center_held = (CenterCountBits + 1)'(center_count) + (CenterCountBits + 1)'(q1_valid_q);
  assign job_step = {accept, ring_push, job_valid && job_ready};
  assign center_step = {accept, q1_valid_q && !center_fifo_push, center_queued && center_ready};

  always_comb begin
    logic job_room_next;
    logic center_room_next;
    unique case (job_step)
      3'b110: job_room_next = job_held < (JobCountBits + 1)'(JobDepth - 2);
      3'b100, 3'b010, 3'b111: job_room_next = job_held < (JobCountBits + 1)'(JobDepth - 1);
      3'b001: job_room_next = job_held < (JobCountBits + 1)'(JobDepth + 1);
      default: job_room_next = job_held < (JobCountBits + 1)'(JobDepth);
    endcase
    unique case (center_step)
      3'b100: center_room_next = center_held < (CenterCountBits + 1)'(CenterDepth - 1);
      3'b000, 3'b110, 3'b101: center_room_next = center_held < (CenterCountBits + 1)'(CenterDepth);
      3'b010, 3'b001, 3'b111:
      center_room_next = center_held < (CenterCountBits + 1)'(CenterDepth + 1);
      default: center_room_next = center_held < (CenterCountBits + 1)'(CenterDepth + 2);
    endcase
    query_room = flush || (job_room_next && center_room_next);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      qry_ready_q <= 1'b1;
    end else begin
      qry_ready_q <= discard_i || (!clear_i && query_room);
    end
  end

  // The split's decode loads in every cycle rather than with an offered query, which kept the
  // query valid on 171 enables and slowed the accept. The split is stable for the job, and the
  // unit's clock wakes with the query valid, so the first query's edge still loads its split.
  always_ff @(posedge clk_i) begin
    pos_q <= pos;
    shift_q <= shift;
    block_bits_q <= block_bits;
    box_shift_q <= box_shift;
    grid_max_q <= grid_max;
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      center_q[qry_i.tag] <= qry_i.center.pos;
      k_q[qry_i.tag] <= qry_i.k;
    end
    if (q1_valid_q) begin
      for (int a = 0; a < 3; a++) begin
        block_shift_q[a] <= 5'(block_bits_q[a]) + 5'(shift_q[a]);
      end
      center_cube_q[q1_tag_q] <= q1_cube_q;
      center_code_q[q1_tag_q] <= q1_code;
    end
  end

  // The first stage loads in every cycle, as q1_valid_q qualifies it, which keeps it off the
  // accept. The center cube is shifted here to keep the tag mux off the lookup address.
  always_ff @(posedge clk_i) begin
    q1_knn_q <= (qry_i.mode == ModeKnn);
    q1_visit_q <= (qry_i.mode == ModeKnn) || (qry_i.bound != '0);
    for (int a = 0; a < 3; a++) begin
      q1_cube_q[a] <= AxisBits'(axis_of(qry_i.center.pos, a) >> shift[a]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      q1_valid_q <= 1'b0;
      q1_center_q <= 1'b0;
      q1_tag_q   <= '0;
      q2_valid_q <= 1'b0;
      q2_tag_q   <= '0;
    end else begin
      q1_valid_q <= accept;
      q1_center_q <= accept && ((qry_i.mode == ModeKnn) || (qry_i.bound != '0));
      q2_valid_q <= q1_valid_q;
      if (accept) begin
        q1_tag_q <= qry_i.tag;
      end
      if (q1_valid_q) begin
        q2_tag_q <= q1_tag_q;
      end
    end
  end

  hfps_cube_morton #(
      .CODE_BITS(CubeBits),
      .AXIS_BITS(AxisBits)
  ) u_center_morton (
      .cube_i(q1_cube_q),
      .pick_i(pick_of(pos_q, 2)),
      .code_o(q1_code)
  );

  hfps_cube_reach #(
      .CFG     (CFG),
      .thresh_t(thresh_t)
  ) u_reach (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .accept_i   (accept),
      .tag_i      (qry_i.tag),
      .knn_i      (qry_i.mode == ModeKnn),
      .bound_i    (qry_i.bound),
      .thresh_i   (thresh_i),
      .q1_valid_i (q1_valid_q),
      .q2_valid_i (q2_valid_q),
      .q2_tag_i   (q2_tag_q),
      .thresh_o   (thresh),
      .bound_o    (test_bound),
      .reach_o    (reach),
      .knn_reach_o(knn_reach),
      .knn_clamp_o(knn_clamp)
  );

  // the center cube skips the scan and the cube test, and a zero bound visits nothing
  assign center_push = q1_valid_q && !flush && q1_visit_q;
  assign center_item = '{
          tag: q1_tag_q,
          marker: 1'b0,
          last: 1'b0,
          code: q1_code,
          cube: q1_cube_q
      };

  // an empty queue hands the center cube straight to the lookup
  assign center_fifo_push = center_push && !(!center_queued && center_ready);
  // the walk takes nothing during a flush, so the valid it sees leaves the flush out
  assign center_valid = center_queued || q1_center_q;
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
    q1_job.mark_only = q1_knn_q;
    q1_job.ring_scan = 1'b0;
    q1_job.ring = '0;
    q1_job.last = !q1_knn_q;
  end

  assign job_push = (q1_valid_q || ring_push) && !flush;
  assign job_push_data = q1_valid_q ? q1_job : ring_job;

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

  hfps_cube_block #(
      .CFG         (CFG),
      .job_t       (job_t),
      .block_word_t(block_word_t)
  ) u_block (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush),
      .shift_i      (shift_q),
      .block_bits_i (block_bits_q),
      .block_shift_i(block_shift_q),
      .grid_max_i   (grid_max_q),
      .block_pick_i (block_pick_q),
      .bit_offset_i (bit_offset_q),
      .center_i     (center_q),
      .bound_i      (test_bound),
      .reach_i      (reach),
      .knn_reach_i  (knn_reach),
      .knn_clamp_i  (knn_clamp),
      .center_cube_i(center_cube_q),
      .job_valid_i  (job_valid),
      .job_ready_o  (job_ready),
      .job_i        (job_out),
      .occ_re_o     (occ_re_o),
      .occ_addr_o   (occ_addr_o),
      .occ_rdata_i  (occ_rdata_i),
      .block_valid_o(word_valid),
      .block_ready_i(word_ready),
      .block_o      (word_item),
      .busy_o       (block_busy)
  );

  hfps_cube_bits #(
      .CFG         (CFG),
      .block_word_t(block_word_t),
      .cube_item_t (cube_item_t)
  ) u_bits (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (bits_flush_q),
      .shift_i      (shift_q),
      .block_bits_i (block_bits_q),
      .bit_offset_i (bit_offset_q),
      .center_i     (center_q),
      .bound_i      (test_bound),
      .center_cube_i(center_cube_q),
      .center_code_i(center_code_q),
      .block_valid_i(word_valid),
      .block_ready_o(word_ready),
      .block_i      (word_item),
      .cube_valid_o (scan_valid),
      .cube_ready_i (scan_ready),
      .cube_o       (scan_item),
      .busy_o       (bits_busy)
  );

  hfps_cube_walk #(
      .CFG         (CFG),
      .cube_item_t (cube_item_t),
      .page_item_t (page_item_t),
      .ptab_entry_t(ptab_entry_t)
  ) u_walk (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (walk_flush_q),
      .shift_i      (shift_q),
      .box_shift_i  (box_shift_q),
      .center_i     (center_q),
      .bound_i      (test_bound),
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
      .request_ready_i(page_ready),
      .page_o       (page_item),
      .busy_o       (walk_busy)
  );

  // page requests, with a marker closing each ring or query
  assign req_valid_o = page_valid && !page_item.marker && !discard_i && !clear_q;
  assign marker_pop = page_valid && page_item.marker && !flush && !discard_i && !clear_i;
  // markers leave the walk without this ready
  assign page_ready = req_ready_i || flush;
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
      // The counts of a tag are cleared from the query stage, a cycle after the accept, to keep
      // the query input off the counters. No page of the new query is requested or retired by
      // then, and nothing reads the tag's counts in that cycle.
      for (int t = 0; t < Queries; t++) begin
        if (accept && qry_i.tag == qtag_t'(t)) begin
          inflight_q[t] <= 1'b1;
        end else if (marker_pop && page_item.last && page_item.tag == qtag_t'(t)) begin
          inflight_q[t] <= 1'b0;
        end
        if (q1_valid_q && q1_tag_q == qtag_t'(t)) begin
          req_count_q[t]    <= '0;
          retire_count_q[t] <= '0;
        end else begin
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

  // A ring is pushed from registered state only, to keep the query input off the job queue. While
  // a query can be taken the push leaves a second entry free, because the query's own job follows
  // a cycle later.
  assign ring_push_ready = !q1_valid_q && !flush && job_room
      && (!qry_ready_q || job_count < JobCountBits'(JobDepth - 1));
  assign ring_push = ring_push_valid && ring_push_ready;

  hfps_cube_ring #(
      .CFG      (CFG),
      .job_t    (job_t),
      .thresh_t (thresh_t),
      .LOOKAHEAD(RingLookahead)
  ) u_ring (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .flush_i           (flush),
      .shift_i           (shift_q),
      .grid_max_i        (grid_max_q),
      .center_i          (center_q),
      .center_cube_i     (center_cube_q),
      .k_i               (k_q),
      .start_valid_i     (q1_valid_q && q1_knn_q),
      .start_tag_i       (q1_tag_q),
      .ring_done_valid_i (marker_pop && !page_item.last),
      .ring_done_tag_i   (page_item.tag),
      .query_done_valid_i(marker_pop && page_item.last),
      .query_done_tag_i  (page_item.tag),
      .req_count_i       (req_count_q),
      .retire_count_i    (retire_count_q),
      .thresh_i          (thresh),
      .push_valid_o      (ring_push_valid),
      .push_ready_i      (ring_push_ready),
      .push_job_o        (ring_job),
      .busy_o            (ring_busy)
  );

  assign busy_o = (|inflight_q) || discard_q || clear_q || q1_valid_q || q2_valid_q || (job_count != '0) || (center_count != '0)
      || block_busy || bits_busy || walk_busy || qdone_valid_q || ring_busy || !qry_ready_q;

`ifndef SYNTHESIS
  // discard ends a held page request in its own cycle and clear one cycle later, and the cache drops both
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_o && !req_ready_i |=> discard_i || clear_q || req_valid_o && $stable(
      req_o
  ));
  a_qry_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    qry_valid_i && !qry_ready_o |=> qry_valid_i && $stable(
      qry_i
  ));
  a_query_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !discard_q |-> qry_ready_q == (!clear_q && (job_held < (JobCountBits + 1)'(JobDepth))
                                  && (center_held < (CenterCountBits + 1)'(CenterDepth))));
  // the decode follows the split in every clocked cycle, so a query in flight needs it stable
  a_split_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !flush && !discard_i && !clear_i && (q1_valid_q || (|inflight_q)) |-> $stable(split_i));
  a_no_query_in_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    clear_i && !discard_i |-> !(qry_valid_i && qry_ready_o));
  a_tag_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    accept |-> !inflight_q[qry_i.tag]);
  a_pick_span :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(pos_q) |->
    pick_of(pos_q, 2) == pick_of(pos_q, CubeBits)
      && pick_of(block_pos, 11) == pick_of(block_pos, CubeBits));
  a_center_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    q1_center_q == (q1_valid_q && q1_visit_q));
  a_job_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_push |-> job_room);
  a_center_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) center_fifo_push |-> center_room);
  a_request_inflight :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    page_valid && !flush |-> inflight_q[page_item.tag]);
  a_mask_low :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_o |-> req_o.mask[0] && ((req_o.mask & (req_o.mask + 1'b1)) == '0));
  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {qry_valid_i, req_ready_i, retire_valid_i, clear_i, discard_i}
  ));

  cp_accept_with_ring_push :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    accept && ring_push && job_held == (JobCountBits + 1)'(JobDepth - 2));
  cp_queries_in_flight_4 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) $countones(inflight_q) == 4);
`endif

endmodule
/* verilator lint_on SYNCASYNCNET */
