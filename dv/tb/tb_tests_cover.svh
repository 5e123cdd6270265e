  // the region rule with the five pairs of one region of the new job in a single hold

  localparam longint unsigned COVER_PAGE = 4096;
  localparam longint unsigned COVER_LINE = 256;

  function automatic longint unsigned round_up(longint unsigned addr, longint unsigned step);
    return ((addr + step - 1) / step) * step;
  endfunction

  // the earlier job's outputs and page distance region follow its page coordinate region, with a
  // spare page before the page distances, so a region that starts in the last bytes of the page
  // coordinates reaches all five
  task automatic cover_layout(inout job_t early, input longint unsigned zone,
                              output longint unsigned gap_low);
    longint unsigned next = zone + region_size(early, REGION_PAGE_COORD);
    early.page_coord_addr = zone;
    early.sample_addr = next;
    next = round_up(next + region_size(early, REGION_SAMPLE), COVER_LINE);
    early.coord_addr = next;
    next = round_up(next + region_size(early, REGION_COORD), COVER_LINE);
    early.group_addr = next;
    gap_low = next + region_size(early, REGION_GROUP);
    early.page_dist_addr = round_up(gap_low, COVER_PAGE) + COVER_PAGE;
  endtask

  task automatic cover_pairs_case(int new_region, int slot);
    job_t early, late;
    job_t later[$];
    cpl_t early_cpl, late_cpl;
    int early_serial, late_serial;
    int pairs;
    int expected_pairs = 32'h1f << (5 * new_region);
    longint unsigned zone = job_base(slot) + ZONE_OFFSET;
    longint unsigned gap_low, start;
    int first_clean, last_clean;
    bit wait_seen = 0;
    int guard = 0;
    string label;

    make_group_job(early, slot, SCENE_STREET, 1500, 40, 773, (slot % 2) ? MODE_BALL : MODE_KNN,
                   16);
    early.tag = 32'h7C00_0000 + 2 * slot;
    cover_layout(early, zone, gap_low);

    late = default_job(slot);
    late.input_addr += LATE_OFFSET;
    late.page_coord_addr += LATE_OFFSET;
    late.page_dist_addr += LATE_OFFSET;
    late.sample_addr += LATE_OFFSET;
    late.coord_addr += LATE_OFFSET;
    late.group_addr += LATE_OFFSET;
    late.tag = early.tag + 1;
    late.n = 300;
    start = zone + region_size(early, REGION_PAGE_COORD) - COVER_PAGE;
    if (new_region == REGION_INPUT) begin
      // fp32 points from the last line of the page coordinates to a kilobyte into the page
      // distances; the start point is drawn from the points between the group table and the
      // page distances, which keep the loaded scene
      start = zone + region_size(early, REGION_PAGE_COORD) - COVER_LINE;
      late.n = int'((early.page_dist_addr + 1024 - start) / 16);
      first_clean = int'(round_up(gap_low - start, 16) / 16);
      last_clean = int'((early.page_dist_addr - start) / 16) - 1;
    end
    set_region_start(late, new_region, start);
    load_scene(late, SCENE_STREET, late.n, $urandom, FMT_FP32);
    label = $sformatf("%s of the new job over the five regions of the earlier one",
                      flight_region_name(new_region));

    pairs = flight_pairs(overlap_view(late), overlap_view(early));
    check(pairs == expected_pairs,
          $sformatf("%s: the placement overlaps %s", label, flight_pair_list(pairs)));
    $display("region pairs case %0d: %s, new region %h, earlier page coordinates %h, outputs %h %h %h, page distances %h",
             slot, label, start, early.page_coord_addr, early.sample_addr, early.coord_addr,
             early.group_addr, early.page_dist_addr);

    // the earlier job is posted first, since its poison would cover the later input
    flight_copy_outputs(early);
    early_serial = job_serial;
    post_desc(early);
    if (new_region == REGION_INPUT) tb_scene_load(late.input_addr);
    void'(tb_ref_ingest_dram(late.input_addr, late.n, late.format, late.scale, late.ox, late.oy,
                             late.oz));
    if (new_region == REGION_INPUT) begin
      int tries = 0;
      do begin
        late.start = $urandom_range(last_clean, first_clean);
        tries++;
      end while (!ref_admitted(late.start) && tries < 1000);
      check(ref_admitted(late.start),
            $sformatf("%s: no admitted point between points %0d and %0d", label, first_clean,
                      last_clean));
    end else begin
      pick_start(late);
    end
    late.m = 30;
    note_ends(early);
    late_serial = job_serial;
    post_desc(late);
    ring_doorbell();

    while (!logged(early).record_done && guard < 200000) begin
      logic [31:0] status;
      reg_read(REG_STATUS, status);
      if (status[STATUS_REGION_WAIT]) wait_seen = 1;
      wait_cycles(8);
      guard++;
    end
    wait_record(early_cpl);
    wait_record(late_cpl);
    check(early_cpl.tag == early.tag && late_cpl.tag == late.tag,
          $sformatf("%s: records with tags %h and %h, expected %h and %h", label, early_cpl.tag,
                    late_cpl.tag, early.tag, late.tag));
    expect_serialized(early, late, expected_pairs, label);
    check(wait_seen, $sformatf("%s: STATUS never showed the region wait", label));
    later.push_back(late);
    overlap_check_job(early, early_serial, early_cpl, later);
    check_job(late, late_serial, late_cpl);
  endtask

  task automatic test_cover_region_pairs();
    overlap_begin(8);
    for (int new_region = REGION_INPUT; new_region <= REGION_PAGE_DIST; new_region++)
      cover_pairs_case(new_region, new_region);
    expect_idle_status();
  endtask

  task automatic run_cover_test(string name, output bit found);
    found = 1;
    case (name)
      "cover_region_pairs": test_cover_region_pairs();
      default: found = 0;
    endcase
  endtask
