/* verilator coverage_off */
`ifndef CUBE_JOB_DEPTH
`define CUBE_JOB_DEPTH 8
`endif

module tb_cube;

  import hfps_pkg::*;

  localparam int unsigned Watchdog = 3000000;
  localparam int unsigned QueryTimeout = 200000;
  localparam int unsigned CubeCount = 1 << CubeBits;
  localparam int unsigned FillBits = LaneBits + 1;
  localparam int unsigned JobDepth = `CUBE_JOB_DEPTH;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // a falling reset edge resets a random start state before the first clock
  initial #1 rst_n = 1'b0;
  always #5 clk = ~clk;

  logic clear;
  logic discard;
  split_t split;
  logic qry_valid;
  logic qry_ready;
  query_t qry;
  logic occ_re;
  logic [OccWordBits-1:0] occ_addr;
  logic [63:0] occ_rdata;
  logic ptr_re;
  cube_t ptr_addr;
  cube_ptr_t ptr_rdata;
  logic ptab_re;
  cube_ptr_t ptab_addr;
  ptab_entry_t ptab_rdata;
  logic next_re;
  page_t next_addr;
  page_t next_rdata;
  logic box_re;
  page_t box_addr;
  box_t box_rdata;
  logic req_valid;
  logic req_ready;
  page_req_t req;
  logic qdone_valid;
  qdone_t qdone;
  logic retire_valid;
  tag_t retire_tag;
  thresh_t thresh;
  logic busy;

  hfps_cube #(
      .CFG         (CFG),
      .query_t     (query_t),
      .page_req_t  (page_req_t),
      .qdone_t     (qdone_t),
      .ptab_entry_t(ptab_entry_t),
      .thresh_t    (thresh_t),
      .JOB_DEPTH   (JobDepth)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .clear_i       (clear),
      .discard_i     (discard),
      .split_i       (split),
      .qry_valid_i   (qry_valid),
      .qry_ready_o   (qry_ready),
      .qry_i         (qry),
      .occ_re_o      (occ_re),
      .occ_addr_o    (occ_addr),
      .occ_rdata_i   (occ_rdata),
      .ptr_re_o      (ptr_re),
      .ptr_addr_o    (ptr_addr),
      .ptr_rdata_i   (ptr_rdata),
      .ptab_re_o     (ptab_re),
      .ptab_addr_o   (ptab_addr),
      .ptab_rdata_i  (ptab_rdata),
      .next_re_o     (next_re),
      .next_addr_o   (next_addr),
      .next_rdata_i  (next_rdata),
      .box_re_o      (box_re),
      .box_addr_o    (box_addr),
      .box_rdata_i   (box_rdata),
      .req_valid_o   (req_valid),
      .req_ready_i   (req_ready),
      .req_o         (req),
      .qdone_valid_o (qdone_valid),
      .qdone_o       (qdone),
      .retire_valid_i(retire_valid),
      .retire_tag_i  (retire_tag),
      .thresh_i      (thresh),
      .busy_o        (busy)
  );

  int errors = 0;
  longint unsigned cycle = 0;

  function automatic void fail(string msg);
    errors++;
    $error("%0t: %s", $time, msg);
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    wait (cycle > Watchdog);
    fail("watchdog expired");
    $display("TEST FAILED");
    $finish;
  end

  // scene and build tables, binned by the testbench's own model
  int pt_x[$];
  int pt_y[$];
  int pt_z[$];
  int split_axis[3];
  int axis_width[3] = '{XBits, YBits, ZBits};

  logic [63:0] occ_mem[OccWords];
  cube_ptr_t ptr_mem[CubeCount];
  ptab_entry_t ptab_mem[MaxCubes];
  page_t next_mem[MaxPages];
  box_t box_mem[MaxPages];

  int cube_count;
  int page_count;
  int cube_code_of[int];
  int cube_pages[MaxCubes][$];
  int cube_coord[MaxCubes][3];
  int page_points[MaxPages][$];
  int page_cube[MaxPages];
  int page_lo[MaxPages][3];
  int page_hi[MaxPages][3];

  function automatic int cube_shift(int axis);
    return axis_width[axis] - split_axis[axis];
  endfunction

  function automatic int box_shift(int axis);
    int s = cube_shift(axis) - BoxBits;
    return (s > 0) ? s : 0;
  endfunction

  function automatic int point_axis(int id, int axis);
    case (axis)
      0: return pt_x[id];
      1: return pt_y[id];
      default: return pt_z[id];
    endcase
  endfunction

  // rounds 0 to 7, within a round x, y, z while the bit is below the axis split
  function automatic int morton(int c[3]);
    int code = 0;
    int position = 0;
    for (int round = 0; round < 8; round++) begin
      for (int a = 0; a < 3; a++) begin
        if (round < split_axis[a]) begin
          code |= ((c[a] >> round) & 1) << position;
          position++;
        end
      end
    end
    return code;
  endfunction

  function automatic void build_tables();
    foreach (occ_mem[i]) occ_mem[i] = '0;
    cube_code_of.delete();
    cube_count = 0;
    page_count = 0;
    foreach (pt_x[id]) begin
      int c[3];
      int code;
      int cube;
      int page;
      for (int a = 0; a < 3; a++) c[a] = point_axis(id, a) >> cube_shift(a);
      code = morton(c);
      if (!cube_code_of.exists(code)) begin
        cube = cube_count++;
        page = page_count++;
        cube_code_of[code] = cube;
        cube_pages[cube].delete();
        cube_pages[cube].push_back(page);
        for (int a = 0; a < 3; a++) cube_coord[cube][a] = c[a];
        occ_mem[code>>6][code&63] = 1'b1;
        ptr_mem[code] = cube_ptr_t'(cube);
        page_points[page].delete();
        page_cube[page] = cube;
      end else begin
        cube = cube_code_of[code];
        page = cube_pages[cube][$];
        if (page_points[page].size() == Lanes) begin
          int fresh = page_count++;
          next_mem[page] = page_t'(fresh);
          cube_pages[cube].push_back(fresh);
          page = fresh;
          page_points[page].delete();
          page_cube[page] = cube;
        end
      end
      if (page_points[page].size() == 0) begin
        for (int a = 0; a < 3; a++) begin
          page_lo[page][a] = 1 << 30;
          page_hi[page][a] = -1;
        end
      end
      page_points[page].push_back(id);
      for (int a = 0; a < 3; a++) begin
        int offset = (point_axis(id, a) - (c[a] << cube_shift(a))) >> box_shift(a);
        if (offset < page_lo[page][a]) page_lo[page][a] = offset;
        if (offset > page_hi[page][a]) page_hi[page][a] = offset;
      end
      box_mem[page] = '{
          xmin: BoxBits'(page_lo[page][0]),
          xmax: BoxBits'(page_hi[page][0]),
          ymin: BoxBits'(page_lo[page][1]),
          ymax: BoxBits'(page_hi[page][1]),
          zmin: BoxBits'(page_lo[page][2]),
          zmax: BoxBits'(page_hi[page][2])
      };
      ptab_mem[cube].head = page_t'(cube_pages[cube][0]);
      ptab_mem[cube].tail = page_t'(page);
      ptab_mem[cube].fill = (LaneBits + 1)'(page_points[page].size());
      ptab_mem[cube].box = box_mem[page];
    end
    if (cube_count > MaxCubes || page_count > MaxPages) begin
      fail($sformatf("scene too large: %0d cubes, %0d pages", cube_count, page_count));
    end
  endfunction

  // table read ports, data valid only in the cycle after the read
  always @(posedge clk) begin
    occ_rdata  <= 'x;
    ptr_rdata  <= 'x;
    ptab_rdata <= 'x;
    next_rdata <= 'x;
    box_rdata  <= 'x;
    if (occ_re) occ_rdata <= occ_mem[occ_addr];
    if (ptr_re) begin
      if (rst_n && !occ_mem[ptr_addr>>6][ptr_addr&63])
        fail($sformatf("pointer read of empty cube %0h", ptr_addr));
      ptr_rdata <= ptr_mem[ptr_addr];
    end
    if (ptab_re) begin
      if (rst_n && ptab_addr >= cube_count)
        fail($sformatf("page table read past the cubes: %0d", ptab_addr));
      ptab_rdata <= ptab_mem[ptab_addr];
    end
    if (next_re) next_rdata <= next_mem[next_addr];
    if (box_re) begin
      if (rst_n && box_addr >= page_count)
        fail($sformatf("box read past the pages: %0d", box_addr));
      box_rdata <= box_mem[box_addr];
    end
    if (rst_n && $isunknown({occ_re, ptr_re, ptab_re, next_re, box_re}))
      fail("unknown read enable");
  end

  // reference: exact squared distances
  function automatic longint gap(int value, int lo, int hi);
    if (value < lo) return lo - value;
    if (value > hi) return value - hi;
    return 0;
  endfunction

  function automatic longint range_dist(int center[3], int lo[3], int hi[3]);
    longint sum = 0;
    for (int a = 0; a < 3; a++) sum += gap(center[a], lo[a], hi[a]) ** 2;
    return sum;
  endfunction

  function automatic longint cube_dist(int center[3], int c[3]);
    int lo[3];
    int hi[3];
    for (int a = 0; a < 3; a++) begin
      lo[a] = c[a] << cube_shift(a);
      hi[a] = lo[a] + (1 << cube_shift(a)) - 1;
    end
    return range_dist(center, lo, hi);
  endfunction

  function automatic longint page_dist(int center[3], int page);
    int lo[3];
    int hi[3];
    int cube = page_cube[page];
    for (int a = 0; a < 3; a++) begin
      int origin = cube_coord[cube][a] << cube_shift(a);
      lo[a] = origin + (page_lo[page][a] << box_shift(a));
      hi[a] = origin + ((page_hi[page][a] + 1) << box_shift(a)) - 1;
    end
    return range_dist(center, lo, hi);
  endfunction

  function automatic longint point_dist(int center[3], int id);
    longint sum = 0;
    for (int a = 0; a < 3; a++) sum += longint'(center[a] - point_axis(id, a)) ** 2;
    return sum;
  endfunction

  function automatic int page_mask(int page);
    return (1 << page_points[page].size()) - 1;
  endfunction

  // queries in flight, by tag
  bit tag_busy[Queries];
  bit tag_knn[Queries];
  int tag_k[Queries];
  int tag_center[Queries][3];
  int tag_center_id[Queries];
  longint tag_bound[Queries];
  int expect_mask[Queries][int];
  int required_mask[Queries][int];
  int got_mask[Queries][int];
  bit tag_done[Queries];
  int tag_retire_left[Queries];
  longint tag_accept_cycle[Queries];
  bit tag_first_seen[Queries];
  longint latency_sum = 0;
  int latency_count = 0;
  longint latency_max = 0;
  longint tag_first_latency[Queries];
  longint tag_last_cycle[Queries];
  longint tag_qdone_cycle[Queries];
  int queries_checked = 0;
  int pages_checked = 0;
  int knn_rings_max = 0;
  int knn_rings_last = 0;
  int ready_percent = 100;
  longint tag_request_cycles[Queries][$];

  // kNN keys of retired pages, smallest K kept
  longint knn_keys[Queries][$];

  function automatic void expect_ball(int tag);
    expect_mask[tag].delete();
    required_mask[tag].delete();
    if (tag_bound[tag] == 0) return;
    for (int cube = 0; cube < cube_count; cube++) begin
      if (cube_dist(tag_center[tag], cube_coord[cube]) < tag_bound[tag]) begin
        for (int i = 0; i < cube_pages[cube].size(); i++) begin
          int page = cube_pages[cube][i];
          if (page_dist(tag_center[tag], page) < tag_bound[tag]) begin
            expect_mask[tag][page]   = page_mask(page);
            required_mask[tag][page] = page_mask(page);
          end
        end
      end
    end
  endfunction

  function automatic int chebyshev(int a[3], int b[3]);
    int far = 0;
    for (int i = 0; i < 3; i++) begin
      int d = (a[i] > b[i]) ? a[i] - b[i] : b[i] - a[i];
      if (d > far) far = d;
    end
    return far;
  endfunction

  // rings until the K-th distance is below every cube outside them; the nearest cube of ring
  // r + 1 lies on a face, straight out from the center cube
  function automatic void expect_knn(int tag);
    int center_cube[3];
    longint keys[$];
    int rings;
    expect_mask[tag].delete();
    for (int a = 0; a < 3; a++) center_cube[a] = tag_center[tag][a] >> cube_shift(a);
    for (int r = 0; r < 256; r++) begin
      longint outside = -1;
      for (int cube = 0; cube < cube_count; cube++) begin
        if (chebyshev(cube_coord[cube], center_cube) == r) begin
          for (int i = 0; i < cube_pages[cube].size(); i++) begin
            int page = cube_pages[cube][i];
            expect_mask[tag][page] = page_mask(page);
            for (int j = 0; j < page_points[page].size(); j++) begin
              int id = page_points[page][j];
              keys.push_back((point_dist(tag_center[tag], id) << IdxBits) | id);
            end
          end
        end
      end
      rings = r + 1;
      for (int a = 0; a < 3; a++) begin
        for (int side = -1; side <= 1; side += 2) begin
          int c[3] = center_cube;
          c[a] = center_cube[a] + side * (r + 1);
          if (c[a] >= 0 && c[a] < (1 << split_axis[a])) begin
            longint m = cube_dist(tag_center[tag], c);
            if (outside < 0 || m < outside) outside = m;
          end
        end
      end
      if (outside < 0) break;
      keys.sort();
      if (keys.size() >= tag_k[tag] && (keys[tag_k[tag]-1] >> IdxBits) < outside) break;
    end
    knn_rings_last = rings;
    if (rings > knn_rings_max) knn_rings_max = rings;

    // rings the unit enumerates ahead of its stop test may be requested as well, never required
    for (int cube = 0; cube < cube_count; cube++) begin
      int r = chebyshev(cube_coord[cube], center_cube);
      if (r >= rings && r < rings + dut.RingLookahead) begin
        for (int i = 0; i < cube_pages[cube].size(); i++) begin
          expect_mask[tag][cube_pages[cube][i]] = page_mask(cube_pages[cube][i]);
        end
      end
    end

    // a page may be skipped once the published K-th distance is below its box, and the
    // published distance never falls below the final one
    required_mask[tag].delete();
    keys.sort();
    begin
      int pages[int] = expect_mask[tag];
      foreach (pages[page]) begin
        if (keys.size() < tag_k[tag] || page_dist(
                tag_center[tag], page
            ) <= (keys[tag_k[tag]-1] >> IdxBits)) begin
          required_mask[tag][page] = pages[page];
        end
      end
    end
  endfunction

  // every point the query must see lies in a requested page
  function automatic void check_cover(int tag);
    int page_of[int];
    int got[int] = got_mask[tag];
    foreach (got[page]) begin
      for (int j = 0; j < page_points[page].size(); j++) page_of[page_points[page][j]] = page;
    end
    if (tag_knn[tag]) begin
      longint keys[$];
      foreach (pt_x[id]) keys.push_back((point_dist(tag_center[tag], id) << IdxBits) | id);
      keys.sort();
      for (int i = 0; i < tag_k[tag] && i < keys.size(); i++) begin
        int id = int'(keys[i] & ((1 << IdxBits) - 1));
        if (!page_of.exists(id)) fail($sformatf("tag %0d: neighbor %0d not requested", tag, id));
      end
    end else begin
      foreach (pt_x[id]) begin
        if (point_dist(tag_center[tag], id) < tag_bound[tag] && !page_of.exists(id)) begin
          fail($sformatf("tag %0d: point %0d within the bound not requested", tag, id));
        end
      end
    end
  endfunction

  function automatic void check_query(int tag, int pages);
    int expected[int] = required_mask[tag];
    int got[int] = got_mask[tag];
    int errors_before = errors;
    queries_checked++;
    if (pages != got_mask[tag].size()) begin
      fail($sformatf(
           "tag %0d: qdone counts %0d pages, %0d requested", tag, pages, got_mask[tag].size()));
    end
    foreach (expected[page]) begin
      if (!got_mask[tag].exists(page)) begin
        fail($sformatf("tag %0d: page %0d not requested", tag, page));
      end else if (got_mask[tag][page] != expect_mask[tag][page]) begin
        fail($sformatf(
             "tag %0d: page %0d mask %h, expected %h",
             tag,
             page,
             got_mask[tag][page],
             expect_mask[tag][page]
             ));
      end
    end
    foreach (got[page]) begin
      if (!expect_mask[tag].exists(page)) begin
        fail($sformatf("tag %0d: page %0d requested, not expected", tag, page));
      end else if (got[page] != expect_mask[tag][page]) begin
        fail($sformatf(
             "tag %0d: page %0d mask %h, expected %h", tag, page, got[page], expect_mask[tag][page]
             ));
      end
    end
    pages_checked += got_mask[tag].size();
    check_cover(tag);
    if (errors != errors_before) begin
      $display("tag %0d query: %s center %0d (%0d %0d %0d) bound %0d K %0d", tag,
               tag_knn[tag] ? "knn" : "ball", tag_center_id[tag], tag_center[tag][0],
               tag_center[tag][1], tag_center[tag][2], tag_bound[tag], tag_k[tag]);
    end
  endfunction

  // request sink, retire and threshold model
  int retire_tag_q[$];
  int retire_page_q[$];
  longint retire_due_q[$];

  always @(negedge clk) begin
    req_ready <= ($urandom_range(99) < ready_percent);
  end

  // the selector publishes its K-th key up to K + 2 cycles after the page's last candidate
  int thresh_tag_q[$];
  longint thresh_key_q[$];
  longint thresh_due_q[$];

  always @(posedge clk) begin
    for (int i = 0; i < thresh_due_q.size(); i++) begin
      if (thresh_due_q[i] <= cycle) begin
        if (tag_busy[thresh_tag_q[i]] && tag_knn[thresh_tag_q[i]]) begin
          thresh.valid[thresh_tag_q[i]] <= 1'b1;
          thresh.key[thresh_tag_q[i]]   <= key_t'(thresh_key_q[i]);
        end
        thresh_tag_q.delete(i);
        thresh_key_q.delete(i);
        thresh_due_q.delete(i);
        i--;
      end
    end
  end

  always @(negedge clk) begin
    retire_valid <= 1'b0;
    if (!discard && retire_tag_q.size() > 0 && retire_due_q[0] <= cycle && $urandom_range(
            3
        ) != 0) begin
      retire_valid <= 1'b1;
      retire_tag   <= tag_t'(retire_tag_q[0]);
    end
  end

  bit trace = $test$plusargs("trace");

  // a query taken with a ring push that leaves the job queue full
  int full_pushes = 0;

  always @(posedge clk) begin
    if (rst_n && dut.accept && dut.ring_push && int'(dut.job_held) + 2 >= int'(JobDepth)) begin
      full_pushes++;
    end
  end

  always @(posedge clk) begin
    if (trace && qry_valid && qry_ready) $display("%0d: query tag %0d", cycle, qry.tag);
    if (trace && req_valid && req_ready)
      $display("%0d: request tag %0d page %0d", cycle, req.tag, req.page);
    if (trace && qdone_valid)
      $display("%0d: qdone tag %0d pages %0d", cycle, qdone.tag, qdone.pages);
    if (rst_n && !clear && !discard) begin
      if (req_valid && req_ready) begin
        automatic int tag = req.tag;
        if (!tag_busy[tag] || tag_done[tag]) begin
          fail($sformatf("request for idle tag %0d", tag));
        end else if (got_mask[tag].exists(req.page)) begin
          fail($sformatf("tag %0d: page %0d requested twice", tag, req.page));
        end else begin
          got_mask[tag][req.page] = req.mask;
          tag_last_cycle[tag] = cycle;
          tag_request_cycles[tag].push_back(cycle);
          if (!tag_first_seen[tag]) begin
            automatic longint latency = cycle - tag_accept_cycle[tag];
            tag_first_seen[tag] = 1'b1;
            tag_first_latency[tag] = latency;
            latency_sum += latency;
            latency_count++;
            if (latency > latency_max) latency_max = latency;
          end
          tag_retire_left[tag]++;
          retire_tag_q.push_back(tag);
          retire_page_q.push_back(req.page);
          retire_due_q.push_back(cycle + $urandom_range(3, 40));
        end
      end
      if (retire_valid) begin
        automatic int tag = retire_tag_q.pop_front();
        automatic int page = retire_page_q.pop_front();
        void'(retire_due_q.pop_front());
        tag_retire_left[tag]--;
        if (tag_knn[tag]) begin
          for (int j = 0; j < page_points[page].size(); j++) begin
            automatic int id = page_points[page][j];
            knn_keys[tag].push_back((point_dist(tag_center[tag], id) << IdxBits) | id);
          end
          knn_keys[tag].sort();
          while (knn_keys[tag].size() > tag_k[tag]) void'(knn_keys[tag].pop_back());
          if (knn_keys[tag].size() == tag_k[tag]) begin
            thresh_tag_q.push_back(tag);
            thresh_key_q.push_back(knn_keys[tag][$]);
            thresh_due_q.push_back(cycle + tag_k[tag] + 2);
          end
        end
      end
      if (qdone_valid) begin
        automatic int tag = qdone.tag;
        if (!tag_busy[tag] || tag_done[tag]) begin
          fail($sformatf("qdone for idle tag %0d", tag));
        end else begin
          tag_done[tag] = 1'b1;
          tag_qdone_cycle[tag] = cycle;
          check_query(tag, qdone.pages);
        end
      end
    end
  end

  // stimulus
  task automatic wait_tag_free(int tag);
    longint start = cycle;
    while (tag_busy[tag] && !(tag_done[tag] && tag_retire_left[tag] == 0)) begin
      @(posedge clk);
      if (cycle - start > QueryTimeout) begin
        fail($sformatf("tag %0d never finished", tag));
        $display("TEST FAILED");
        $finish;
      end
    end
    tag_busy[tag] = 1'b0;
  endtask

  task automatic send_query(int tag, mode_e mode, int center_id, longint bound, int k);
    wait_tag_free(tag);
    @(negedge clk);
    tag_busy[tag] = 1'b1;
    tag_done[tag] = 1'b0;
    tag_knn[tag] = (mode == ModeKnn);
    tag_k[tag] = k;
    tag_center_id[tag] = center_id;
    for (int a = 0; a < 3; a++) tag_center[tag][a] = point_axis(center_id, a);
    tag_bound[tag] = bound;
    tag_first_seen[tag] = 1'b0;
    got_mask[tag].delete();
    tag_request_cycles[tag].delete();
    knn_keys[tag].delete();
    thresh.valid[tag] <= 1'b0;
    for (int i = thresh_tag_q.size() - 1; i >= 0; i--) begin
      if (thresh_tag_q[i] == tag) begin
        thresh_tag_q.delete(i);
        thresh_key_q.delete(i);
        thresh_due_q.delete(i);
      end
    end
    if (tag_knn[tag]) expect_knn(tag);
    else expect_ball(tag);
    qry_valid = 1'b1;
    qry = '0;
    qry.tag = tag_t'(tag);
    qry.mode = mode;
    qry.center.index = IdxBits'(center_id);
    qry.center.pos = '{
        x: XBits'(pt_x[center_id]),
        y: YBits'(pt_y[center_id]),
        z: ZBits'(pt_z[center_id])
    };
    qry.bound = dist_t'(bound);
    qry.k = KBits'(k);
    do @(posedge clk); while (!qry_ready);
    tag_accept_cycle[tag] = cycle;
    @(negedge clk);
    qry_valid = 1'b0;
  endtask

  task automatic wait_all();
    for (int t = 0; t < Queries; t++) wait_tag_free(t);
    repeat (5) @(posedge clk);
    if (busy) fail("busy with every query finished");
  endtask

  function automatic longint first_latency(int tag);
    return tag_first_latency[tag];
  endfunction

  function automatic longint random_bound();
    int r;
    case ($urandom_range(
        9
    ))
      0: return 64'hFFFF_FFFF;
      1: return 1;
      2: return 0;
      3, 4: r = $urandom_range(0, 200);
      5, 6: r = $urandom_range(0, 2000);
      default: r = $urandom_range(0, 9000);
    endcase
    return longint'(r) * r + 1;
  endfunction

  int special_a = -1;
  int special_b = -1;
  int face_low = -1;
  int face_high = -1;

  function automatic void add_point(int x, int y, int z);
    pt_x.push_back(x);
    pt_y.push_back(y);
    pt_z.push_back(z);
  endfunction

  function automatic bit reserved(int x, int y);
    return x < 1024 && y >= 4096 && y < 6144;
  endfunction

  // clusters, a dense cube in scan order, uniform points, duplicates and the coordinate limits
  function automatic void make_scene(int kind, int dense_points);
    pt_x.delete();
    pt_y.delete();
    pt_z.delete();
    if (kind == 1) begin
      int base[3];
      int xs  [$];
      for (int a = 0; a < 3; a++)
      base[a] = $urandom_range(0, (1 << split_axis[a]) - 1) << cube_shift(a);
      for (int i = 0; i < dense_points; i++)
      xs.push_back($urandom_range(0, (1 << cube_shift(0)) - 1));
      xs.sort();
      foreach (xs[i]) begin
        add_point(base[0] + xs[i], base[1] + $urandom_range(0, (1 << cube_shift(1)) - 1),
                  base[2] + $urandom_range(0, (1 << cube_shift(2)) - 1));
      end
      return;
    end
    if (kind == 2) begin
      add_point(0, 0, 0);
      add_point(32767, 32767, 2047);
      for (int i = 0; i < 14; i++) begin
        add_point($urandom_range(0, 32767), $urandom_range(0, 32767), $urandom_range(0, 2047));
      end
      return;
    end
    special_a = pt_x.size();
    add_point(100, 5000, 100);
    special_b = pt_x.size();
    add_point(256, 5000, 100);
    begin
      int base[3];
      int xs  [$];
      do begin
        for (int a = 0; a < 3; a++)
        base[a] = $urandom_range(0, (1 << split_axis[a]) - 1) << cube_shift(a);
      end while (reserved(
          base[0], base[1]
      ) || reserved(
          base[0] + (1 << cube_shift(0)) - 1, base[1]
      ));
      for (int i = 0; i < 400; i++) xs.push_back($urandom_range(0, (1 << cube_shift(0)) - 1));
      xs.sort();
      foreach (xs[i]) begin
        add_point(base[0] + xs[i], base[1] + $urandom_range(0, (1 << cube_shift(1)) - 1),
                  base[2] + $urandom_range(0, (1 << cube_shift(2)) - 1));
      end
    end
    for (int c = 0; c < 10; c++) begin
      int cx = $urandom_range(0, 32767);
      int cy = $urandom_range(0, 32767);
      int cz = $urandom_range(0, 2047);
      int spread = $urandom_range(50, 600);
      for (int i = 0; i < 100; i++) begin
        int x = cx + $urandom_range(0, 2 * spread) - spread;
        int y = cy + $urandom_range(0, 2 * spread) - spread;
        int z = cz + $urandom_range(0, spread) - spread / 2;
        if (x < 0 || x > 32767 || y < 0 || y > 32767 || z < 0 || z > 2047 || reserved(x, y))
          continue;
        add_point(x, y, z);
      end
    end
    for (int i = 0; i < 900; i++) begin
      int x = $urandom_range(0, 32767);
      int y = $urandom_range(0, 32767);
      if (reserved(x, y)) continue;
      add_point(x, y, $urandom_range(0, 2047));
    end
    for (int i = 0; i < 40; i++) begin
      int id = $urandom_range(2, pt_x.size() - 1);
      add_point(pt_x[id], pt_y[id], pt_z[id]);
    end
    face_low = pt_x.size();
    add_point(4096, 20000, 512);
    add_point(4095, 20000, 512);
    add_point(4097, 20000, 512);
    face_high = pt_x.size();
    add_point(8191, 24000, 600);
    add_point(8192, 24000, 600);
    add_point(8190, 24000, 600);
    add_point(32767, 32767, 2047);
    add_point(32767, 0, 0);
    add_point(1500, 32767, 2047);
  endfunction

  task automatic random_queries(int count, int knn_percent, int max_tags);
    for (int q = 0; q < count; q++) begin
      int tag = q % max_tags;
      bit knn = ($urandom_range(99) < knn_percent);
      int center = $urandom_range(0, pt_x.size() - 1);
      int k = ($urandom_range(3) == 0) ? 64 : $urandom_range(1, 64);
      send_query(tag, knn ? ModeKnn : (($urandom_range(1) == 0) ? ModeFps : ModeBall), center,
                 knn ? $urandom() : random_bound(), k);
    end
    wait_all();
  endtask

  // every query goes to the first free tag, so that it meets the ring pushes of the others
  task automatic crowded_queries(int count, int knn_percent);
    for (int q = 0; q < count; q++) begin
      int tag = -1;
      bit knn = ($urandom_range(99) < knn_percent);
      int center = $urandom_range(0, pt_x.size() - 1);
      int k = $urandom_range(1, 64);
      while (tag < 0) begin
        for (int t = 0; t < Queries; t++) begin
          if (tag < 0 && (!tag_busy[t] || (tag_done[t] && tag_retire_left[t] == 0))) tag = t;
        end
        if (tag < 0) @(posedge clk);
      end
      send_query(tag, knn ? ModeKnn : ModeBall, center, knn ? $urandom() : random_bound(), k);
    end
    wait_all();
  endtask

  // discard in mid-query, then clear
  task automatic discard_test();
    send_query(0, ModeFps, 0, 64'hFFFF_FFFF, 0);
    repeat (40) @(negedge clk);
    discard = 1'b1;
    repeat (2) @(negedge clk);
    for (int i = 0; i < 30; i++) begin
      @(posedge clk);
      if (req_valid) fail("page request while discarding");
      if (qdone_valid) fail("qdone while discarding");
    end
    @(negedge clk);
    clear = 1'b1;
    @(negedge clk);
    clear   = 1'b0;
    discard = 1'b0;
    retire_tag_q.delete();
    retire_page_q.delete();
    retire_due_q.delete();
    thresh_tag_q.delete();
    thresh_key_q.delete();
    thresh_due_q.delete();
    for (int t = 0; t < Queries; t++) begin
      tag_busy[t] = 1'b0;
      tag_retire_left[t] = 0;
    end
    thresh = '0;
    repeat (3) @(negedge clk);
    if (busy || req_valid) fail("cube unit busy after clear");
  endtask

  // one hop per cycle: with ready held high, the pages of the cube leave on consecutive cycles
  task automatic chain_test();
    int centers[4] = '{0, pt_x.size() / 3, pt_x.size() / 2, pt_x.size() - 1};
    if (cube_count != 1 || page_count < 64) begin
      fail($sformatf("chain test needs one cube of 64 pages or more, not %0d cubes, %0d pages",
                     cube_count, page_count));
      return;
    end
    ready_percent = 100;
    repeat (2) @(negedge clk);
    foreach (centers[i]) begin
      int tag = i % Queries;
      longint span;
      longint gap_max = 0;
      int slow_hops = 0;
      send_query(tag, (i % 2 == 0) ? ModeFps : ModeBall, centers[i], 64'hFFFF_FFFF, 0);
      wait_all();
      if (tag_request_cycles[tag].size() != page_count) begin
        fail($sformatf("chain walk requested %0d of %0d pages", tag_request_cycles[tag].size(),
                       page_count));
        continue;
      end
      for (int n = 1; n < page_count; n++) begin
        longint gap = tag_request_cycles[tag][n] - tag_request_cycles[tag][n-1];
        if (gap > gap_max) gap_max = gap;
        if (gap > 1) slow_hops++;
      end
      span = tag_request_cycles[tag][$] - tag_request_cycles[tag][0] + 1;
      $display("chain walk of %0d pages: first request %0d, span %0d cycles, largest gap %0d",
               page_count, first_latency(tag), span, gap_max);
      if (slow_hops > 0) begin
        fail($sformatf("chain walk of %0d pages took %0d cycles, %0d hops slower than one a cycle",
                       page_count, span, slow_hops));
      end
    end
  endtask

  initial begin
    string split_arg;
    int scene;
    int queries;
    int dense_points;
    if (!$value$plusargs("split=%s", split_arg)) split_arg = "773";
    if (!$value$plusargs("scene=%d", scene)) scene = 0;
    if (!$value$plusargs("queries=%d", queries)) queries = 60;
    if (!$value$plusargs("points=%d", dense_points)) dense_points = 300;
    for (int a = 0; a < 3; a++) split_axis[a] = split_arg.getc(a) - "0";
    split = '{sx: 4'(split_axis[0]), sy: 4'(split_axis[1]), sz: 4'(split_axis[2])};
    clear = 1'b0;
    discard = 1'b0;
    qry_valid = 1'b0;
    qry = '0;
    thresh = '0;
    retire_tag = '0;
    make_scene(scene, dense_points);
    build_tables();
    $display("split %s, scene %0d: %0d points, %0d cubes, %0d pages", split_arg, scene,
             pt_x.size(), cube_count, page_count);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // directed: whole frame, radius 0, zero bound
    send_query(0, ModeFps, 0, 64'hFFFF_FFFF, 0);
    wait_all();
    if (got_mask[0].size() != page_count) fail("all-ones bound missed pages");
    send_query(1, ModeBall, pt_x.size() - 1, 1, 4);
    send_query(2, ModeFps, pt_x.size() / 2, 0, 0);
    wait_all();

    if ($test$plusargs("chain")) chain_test();

    // a cube at exactly r^2 is in with bound r^2 + 1 and out with bound r^2
    if (scene == 0) begin
      automatic longint boundary = longint'(256 - 100) ** 2;
      send_query(3, ModeBall, special_a, boundary + 1, 8);
      wait_all();
      if (split_axis[0] >= 7) begin
        $display("isolated ball over two cubes: first request %0d, last %0d, qdone %0d cycles",
                 first_latency(3), tag_last_cycle[3] - tag_accept_cycle[3],
                 tag_qdone_cycle[3] - tag_accept_cycle[3]);
      end
      if (split_axis[0] >= 7 && !got_mask[3].exists(
              cube_pages[cube_code_of[morton(
                  '{256>>cube_shift(0), 5000>>cube_shift(1), 100>>cube_shift(2)})]][0]
          )) begin
        fail("page at exactly r^2 missing with bound r^2 + 1");
      end
      send_query(3, ModeBall, special_a, boundary, 8);
      wait_all();
      if (split_axis[0] >= 7) begin
        $display("isolated ball over two cubes: first request %0d, last %0d, qdone %0d cycles",
                 first_latency(3), tag_last_cycle[3] - tag_accept_cycle[3],
                 tag_qdone_cycle[3] - tag_accept_cycle[3]);
      end
      if (split_axis[0] >= 7 && got_mask[3].size() != 1)
        fail("page at exactly r^2 taken with bound r^2");
    end

    // kNN with the center on a cube face and a second point one unit away
    if (scene == 0) begin
      send_query(0, ModeKnn, face_low, 0, 1);
      send_query(1, ModeKnn, face_high, 0, 1);
      send_query(2, ModeKnn, face_low, 0, 2);
      send_query(3, ModeKnn, face_high, 0, 2);
      wait_all();
    end

    // a sparse frame, where K at or above the point count walks rings over the whole grid
    if (scene == 2) begin
      automatic int counts[3] = '{pt_x.size(), 64, pt_x.size() / 2};
      foreach (counts[i]) begin
        send_query(0, ModeKnn, i, 0, counts[i]);
        wait_all();
        $display("sparse kNN, K %0d of %0d points: %0d rings, qdone after %0d cycles", counts[i],
                 pt_x.size(), knn_rings_last, tag_qdone_cycle[0] - tag_accept_cycle[0]);
      end
    end

    if ($test$plusargs("crowd")) begin
      ready_percent = 30;
      crowded_queries(queries, 90);
      ready_percent = 100;
      $display("%0d queries taken with a ring push that fills the job queue of %0d", full_pushes,
               JobDepth);
      if (full_pushes == 0) fail("no query was taken with a ring push into a nearly full queue");
    end

    // random ball and FPS, then kNN, then both, with backpressure
    ready_percent = 100;
    random_queries(queries / 3, 0, Queries);
    ready_percent = 40;
    random_queries(queries / 3, 0, Queries);
    ready_percent = 70;
    random_queries(queries / 3, 100, Queries);
    random_queries(queries / 3, 50, Queries);
    ready_percent = 100;

    discard_test();
    random_queries(8, 50, Queries);

    if (queries_checked == 0 || pages_checked == 0) fail("nothing was checked");
    $display("%0d queries and %0d pages checked, up to %0d kNN rings", queries_checked,
             pages_checked, knn_rings_max);
    if (latency_count > 0) begin
      $display("query to first page request: mean %0d, max %0d cycles",
               latency_sum / latency_count, latency_max);
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
/* verilator coverage_on */
