  // checkpoint invariants, read through the debug window and the paused page regions

  localparam int PAGES = 16384;
  localparam int LEVEL1_WORDS = PAGES / 16;

  function automatic int axis_width(int axis);
    return (axis == 2) ? 11 : 15;
  endfunction

  function automatic int box_shift(job_t job, int axis);
    int split = (axis == 0) ? job.sx : (axis == 1) ? job.sy : job.sz;
    int spare = axis_width(axis) - split - 8;
    return (spare > 0) ? spare : 0;
  endfunction

  function automatic int in_cube_offset(job_t job, int axis, int unsigned coordinate);
    int split = (axis == 0) ? job.sx : (axis == 1) ? job.sy : job.sz;
    return int'(coordinate) & ((1 << (axis_width(axis) - split)) - 1);
  endfunction

  function automatic logic [48:0] slot_key(int unsigned distance, int unsigned index);
    return {distance, ~index[16:0]};
  endfunction

  function automatic logic [48:0] max_key(logic [48:0] a, logic [48:0] b);
    return (a > b) ? a : b;
  endfunction

  int debug_slot_reads = 64;

  // c is the number of completed iterations, so samples 0 to c-1 have been centers
  task automatic check_invariants(job_t job, int c);
    string label = $sformatf("checkpoint %0d", c);
    logic [95:0] data;
    logic [63:0] bitmap[int];
    int cube_points[int][$];
    bit seen[int];
    int page_fill[int];
    int page_cube[int];
    logic [48:0] level0[int];
    logic [48:0] level1[int];
    logic [48:0] level2[64];
    logic [48:0] level3[4];
    logic [48:0] top;
    int page_count = 0;
    int bad = 0;
    int bad_distance = 0;
    int highest_page = -1;
    logic [31:0] value;

    // model state at the checkpoint
    void'(tb_ref_ingest_dram(job.input_addr, job.n, job.format, job.scale, job.ox, job.oy, job.oz));
    void'(ref_fps(job.start, job.m));
    ref_biased_prepare(c);

    reg_read(REG_ITERATION, value);
    check(value == c, $sformatf("%s: ITERATION reads %0d", label, value));

    for (int i = 0; i < job.n; i++)
      if (ref_admitted(i)) cube_points[tb_ref_cube_code(i, job.sx, job.sy, job.sz)].push_back(i);

    // occupancy bitmap against the model's cubes
    for (int word = 0; word < 2048; word++) begin
      logic [63:0] expected = '0;
      dbg_expect(DBG_BITMAP, word, data);
      bitmap[word] = data[63:0];
      for (int bit_index = 0; bit_index < 64; bit_index++)
        if (cube_points.exists(word * 64 + bit_index)) expected[bit_index] = 1'b1;
      if (data[63:0] !== expected) begin
        bad++;
        if (bad <= mismatch_limit)
          fail($sformatf("%s: bitmap word %0d is %h, model cubes give %h", label, word, data[63:0],
                         expected));
      end
    end

    // every admitted point in exactly one slot of its own cube's chain
    foreach (cube_points[code]) begin
      int unsigned table_index;
      int head, tail, tail_fill, page, hops, points;
      logic [47:0] tail_box;
      dbg_expect(DBG_OCC_PTR, code, data);
      table_index = data[12:0];
      dbg_expect(DBG_PAGE_TABLE, table_index, data);
      tail_box = data[47:0];
      tail_fill = data[52:48];
      tail = data[66:53];
      head = data[80:67];
      page = head;
      hops = 0;
      points = 0;
      forever begin
        int fill = (page == tail) ? tail_fill : 16;
        if (page_cube.exists(page)) begin
          fail($sformatf("%s: page %0d is in the chains of cubes %0d and %0d", label, page,
                         page_cube[page], code));
          break;
        end
        page_cube[page] = code;
        page_fill[page] = fill;
        page_count++;
        if (page > highest_page) highest_page = page;
        for (int slot = 0; slot < fill; slot++) begin
          logic [63:0] word = dram_read64(job.page_coord_addr + 128 * longint'(page) + 8 * slot);
          int unsigned index = word[57:41];
          if (word[63:58] != 0 || !ref_admitted(index) || seen.exists(index) ||
              word[14:0] != ref_coord(index, 0) || word[29:15] != ref_coord(index, 1) ||
              word[40:30] != ref_coord(index, 2) ||
              tb_ref_cube_code(index, job.sx, job.sy, job.sz) != code) begin
            bad++;
            if (bad <= mismatch_limit)
              fail($sformatf("%s: page %0d slot %0d holds %h, not a new admitted point of cube %0d",
                             label, page, slot, word, code));
          end
          seen[index] = 1;
          points++;
        end
        if (page == tail) break;
        if (++hops > PAGES) begin
          fail($sformatf("%s: the chain of cube %0d does not reach its tail", label, code));
          break;
        end
        dbg_expect(DBG_NEXT_PAGE, page, data);
        page = data[13:0];
      end
      if (points != cube_points[code].size()) begin
        bad++;
        if (bad <= mismatch_limit)
          fail($sformatf("%s: cube %0d chains %0d points, the model has %0d", label, code, points,
                         cube_points[code].size()));
      end
      begin
        logic [95:0] box;
        dbg_expect(DBG_PAGE_BOX, tail, box);
        check(box[47:0] == tail_box, $sformatf("%s: cube %0d tail box %h differs from page box %h",
                                               label, code, tail_box, box[47:0]));
      end
    end
    for (int i = 0; i < job.n; i++)
      if (ref_admitted(i) && !seen.exists(i)) begin
        bad++;
        if (bad <= mismatch_limit) fail($sformatf("%s: point %0d is in no page", label, i));
      end
    check(bad == 0, $sformatf("%s: page layout has %0d faults", label, bad));

    // page boxes, distances and block maxima
    bad = 0;
    foreach (page_fill[page]) begin
      logic [47:0] expected_box;
      logic [48:0] expected_key = '0;
      int low[3] = '{1 << 30, 1 << 30, 1 << 30};
      int high[3] = '{-1, -1, -1};
      for (int slot = 0; slot < page_fill[page]; slot++) begin
        logic [63:0] word = dram_read64(job.page_coord_addr + 128 * longint'(page) + 8 * slot);
        int unsigned index = word[57:41];
        int unsigned distance = dram_read32(job.page_dist_addr + 64 * longint'(page) + 4 * slot);
        if (distance != ref_biased(index)) begin
          bad_distance++;
          if (bad_distance <= mismatch_limit)
            fail($sformatf("%s: D of point %0d (page %0d slot %0d) is %0d, model %0d", label, index,
                           page, slot, distance, ref_biased(index)));
        end
        expected_key = max_key(expected_key, slot_key(distance, index));
        for (int axis = 0; axis < 3; axis++) begin
          int offset = in_cube_offset(job, axis, ref_coord(index, axis)) >> box_shift(job, axis);
          if (offset < low[axis]) low[axis] = offset;
          if (offset > high[axis]) high[axis] = offset;
        end
      end
      expected_box = {8'(high[2]), 8'(low[2]), 8'(high[1]), 8'(low[1]), 8'(high[0]), 8'(low[0])};
      dbg_expect(DBG_PAGE_BOX, page, data);
      if (data[47:0] != expected_box) begin
        bad++;
        if (bad <= mismatch_limit)
          fail($sformatf("%s: box of page %0d is %h, its points give %h", label, page, data[47:0],
                         expected_box));
      end
      dbg_expect(DBG_LEVEL0, page, data);
      level0[page] = data[48:0];
      if (data[48:0] != expected_key) begin
        bad++;
        if (bad <= mismatch_limit)
          fail($sformatf("%s: level-0 key of page %0d is %h, its slots give %h", label, page,
                         data[48:0], expected_key));
      end
      dbg_expect(DBG_LEAF, page, data);
      begin
        int unsigned index = 32'(17'(~expected_key[16:0]));
        logic [40:0] expected_leaf = {11'(ref_coord(index, 2)), 15'(ref_coord(index, 1)),
                                      15'(ref_coord(index, 0))};
        if (data[40:0] != expected_leaf) begin
          bad++;
          if (bad <= mismatch_limit)
            fail($sformatf("%s: leaf point of page %0d is %h, expected %h (point %0d)", label, page,
                           data[40:0], expected_leaf, index));
        end
      end
    end
    check(bad_distance == 0, $sformatf("%s: %0d cached distances differ from the model", label,
                                       bad_distance));

    // the same distances through the memory master
    for (int i = 0; i < debug_slot_reads; i++) begin
      int page = $urandom_range(highest_page);
      int slot;
      if (!page_fill.exists(page)) continue;
      slot = $urandom_range(page_fill[page] - 1);
      dbg_expect(DBG_DIST, page * 16 + slot, data);
      check(data[31:0] == dram_read32(job.page_dist_addr + 64 * longint'(page) + 4 * slot),
            $sformatf("%s: debug read of D at page %0d slot %0d gives %h, memory holds %h", label,
                      page, slot, data[31:0],
                      dram_read32(job.page_dist_addr + 64 * longint'(page) + 4 * slot)));
    end

    // hierarchy, each entry the maximum of its 16 children
    for (int page = 0; page < 16 * ((highest_page + 16) / 16); page++) begin
      if (level0.exists(page)) continue;
      dbg_expect(DBG_LEVEL0, page, data);
      level0[page] = data[48:0];
      check(data[48:0] == 0, $sformatf("%s: unused page %0d has level-0 key %h", label, page,
                                       data[48:0]));
    end
    for (int word = 0; word < 16 * ((highest_page + 256) / 256); word++) begin
      logic [48:0] expected = '0;
      for (int child = 0; child < 16; child++)
        if (level0.exists(16 * word + child)) expected = max_key(expected, level0[16 * word + child]);
      dbg_expect(DBG_LEVEL1, word, data);
      level1[word] = data[48:0];
      if (data[48:0] != expected) begin
        bad++;
        if (bad <= mismatch_limit)
          fail($sformatf("%s: level-1 entry %0d is %h, children give %h", label, word, data[48:0],
                         expected));
      end
    end
    for (int word = 0; word < 64; word++) begin
      logic [48:0] expected = '0;
      for (int child = 0; child < 16; child++)
        if (level1.exists(16 * word + child)) expected = max_key(expected, level1[16 * word + child]);
      dbg_expect(DBG_LEVEL2, word, data);
      level2[word] = data[48:0];
      if (data[48:0] != expected) begin
        bad++;
        if (bad <= mismatch_limit)
          fail($sformatf("%s: level-2 entry %0d is %h, children give %h", label, word, data[48:0],
                         expected));
      end
    end
    for (int word = 0; word < 4; word++) begin
      logic [48:0] expected = '0;
      for (int child = 0; child < 16; child++) expected = max_key(expected, level2[16 * word + child]);
      dbg_expect(DBG_LEVEL3, word, data);
      level3[word] = data[48:0];
      if (data[48:0] != expected) begin
        bad++;
        if (bad <= mismatch_limit)
          fail($sformatf("%s: level-3 entry %0d is %h, children give %h", label, word, data[48:0],
                         expected));
      end
    end
    dbg_expect(DBG_TOP, 0, data);
    top = data[48:0];
    begin
      logic [48:0] expected = '0;
      for (int child = 0; child < 4; child++) expected = max_key(expected, level3[child]);
      check(top == expected, $sformatf("%s: top key %h, children give %h", label, top, expected));
    end
    if (c < job.m) begin
      int unsigned next = ref_sample(c);
      check(top == slot_key(ref_biased(next), next),
            $sformatf("%s: top key %h, the model's sample %0d is point %0d with key %h", label, top,
                      c, next, slot_key(ref_biased(next), next)));
    end
    check(bad == 0, $sformatf("%s: %0d faults in boxes, maxima and hierarchy", label, bad));
    $display("%s: %0d cubes, %0d pages checked", label, cube_points.num(), page_count);
  endtask
