  // two jobs in flight: streams, the region rule, chains and readback under a build

  `include "tb_overlap_monitor.svh"

  localparam longint unsigned LATE_OFFSET = 40'h00_4000_0000;
  localparam longint unsigned ZONE_OFFSET = 40'h00_2000_0000;
  localparam int RECORD_SLACK = 4096;

  // placements of the region under test against the earlier job's region
  localparam int PLACE_END_OVER = 0;
  localparam int PLACE_START_OVER = 1;
  localparam int PLACE_END_MEETS = 2;
  localparam int PLACE_START_MEETS = 3;

  localparam int STATUS_REGION_WAIT = 11;

  // words past the output arrays as loaded, before any job ran
  int unsigned overlap_end_before[longint unsigned];

  task automatic overlap_begin(int ring);
    apply_traffic();
    program_rings(ring, ring);
    flight_forget_copies();
    overlap_end_before.delete();
  endtask

  function automatic flight_job_t overlap_view(job_t job);
    logic [511:0] words;
    for (int word = 0; word < 16; word++) words[32*word+:32] = desc_word(job, word);
    return flight_decode(words, 1);
  endfunction

  function automatic longint unsigned region_size(job_t job, int region);
    flight_job_t view = overlap_view(job);
    return view.high[region] - view.low[region];
  endfunction

  function automatic longint unsigned region_start(job_t job, int region);
    case (region)
      REGION_INPUT: return job.input_addr;
      REGION_PAGE_COORD: return job.page_coord_addr;
      REGION_PAGE_DIST: return job.page_dist_addr;
      REGION_SAMPLE: return job.sample_addr;
      REGION_COORD: return job.coord_addr;
      default: return job.group_addr;
    endcase
  endfunction

  task automatic set_region_start(inout job_t job, input int region, input longint unsigned addr);
    case (region)
      REGION_INPUT: job.input_addr = addr;
      REGION_PAGE_COORD: job.page_coord_addr = addr;
      REGION_PAGE_DIST: job.page_dist_addr = addr;
      REGION_SAMPLE: job.sample_addr = addr;
      REGION_COORD: job.coord_addr = addr;
      default: job.group_addr = addr;
    endcase
  endtask

  function automatic bit inside_region(longint unsigned addr, job_t job, int region);
    longint unsigned low = region_start(job, region);
    return addr >= low && addr < low + region_size(job, region);
  endfunction

  // the first word past each output array, which the poison marks
  function automatic void output_ends(job_t job, output longint unsigned ends[$]);
    ends.delete();
    ends.push_back(job.sample_addr + 4 * longint'(job.m));
    ends.push_back(job.coord_addr + 8 * longint'(job.m));
    if (job.mode != MODE_FPS) ends.push_back(job.group_addr + 4 * longint'(job.m) * job.k);
  endfunction

  function automatic void note_ends(job_t job);
    longint unsigned ends[$];
    output_ends(job, ends);
    foreach (ends[i]) overlap_end_before[ends[i]] = dram_read32(ends[i]);
  endfunction

  // puts back the outputs copied at the record and checks the job; a word past an
  // output array that lies in a later job's region holds that job's data, so it is
  // poisoned for the check and put back after
  task automatic overlap_check_job(job_t job, int serial, cpl_t cpl, job_t later[$]);
    longint unsigned ends[$];
    longint unsigned moved[$];
    int unsigned kept[$];
    if (cpl.status == STS_OK || cpl.status == STS_OK_DROPS)
      check(flight_restore(job.tag), $sformatf("no copy of the outputs of job tag %h", job.tag));
    output_ends(job, ends);
    foreach (ends[i]) begin
      bit in_pages = 0;
      bit in_input = 0;
      foreach (later[j]) begin
        if (inside_region(ends[i], later[j], REGION_PAGE_COORD) ||
            inside_region(ends[i], later[j], REGION_PAGE_DIST))
          in_pages = 1;
        if (inside_region(ends[i], later[j], REGION_INPUT)) in_input = 1;
      end
      if (!in_pages && !in_input) continue;
      if (!in_pages && overlap_end_before.exists(ends[i]))
        check(dram_read32(ends[i]) == overlap_end_before[ends[i]],
              $sformatf("job tag %h wrote past an output array at %h", job.tag, ends[i]));
      moved.push_back(ends[i]);
      kept.push_back(dram_read32(ends[i]));
      dram_write32(ends[i], POISON);
    end
    check_job(job, serial, cpl);
    foreach (moved[i]) dram_write32(moved[i], kept[i]);
  endtask

  // the record of the next job, with the counters it loaded
  task automatic record_with_perf(output cpl_t cpl, output int unsigned perf[16]);
    logic [31:0] prod_before, prod_after;
    int guard = 0;
    while (flight_records <= records_seen && guard < 50_000_000) begin
      @(posedge clk);
      guard++;
    end
    reg_read(REG_CRING_PROD, prod_before);
    read_perf(perf);
    reg_read(REG_CRING_PROD, prod_after);
    check(prod_before == prod_after && prod_after[15:0] == (cring_cons + 1) % cring_size,
          $sformatf("CRING_PROD moved from %0d to %0d while the counters of the record in slot %0d were read",
                    prod_before, prod_after, cring_cons));
    wait_record(cpl);
  endtask

  function automatic flight_job_t logged(job_t job);
    int index = flight_find(job.tag);
    flight_job_t none;
    if (index >= 0) return flight_log[index];
    none = '{default: 0};
    none.earlier = -1;
    return none;
  endfunction

  // the later job's input reads begin before the earlier record is presented
  task automatic expect_overlapped(job_t earlier, job_t later, string label);
    flight_job_t first = logged(earlier);
    flight_job_t second = logged(later);
    check(!second.held, $sformatf("%s: job tag %h held by the region rule (%s)", label, later.tag,
                                  flight_pair_list(second.pairs)));
    check(second.first_input_read != 0 && first.record_aw != 0 &&
          second.first_input_read < first.record_aw,
          $sformatf("%s: input read of job tag %h at cycle %0d, record of job tag %h presented at cycle %0d",
                    label, later.tag, second.first_input_read, earlier.tag, first.record_aw));
  endtask

  // no request of the later job before the earlier record's response
  task automatic expect_serialized(job_t earlier, job_t later, int pairs, string label);
    flight_job_t first = logged(earlier);
    flight_job_t second = logged(later);
    check(second.held && second.pairs == pairs,
          $sformatf("%s: job tag %h was checked against %0d with pairs %s, expected %s", label,
                    later.tag, second.earlier, flight_pair_list(second.pairs),
                    flight_pair_list(pairs)));
    check(second.first_request != 0 && first.record_b != 0 && second.first_request > first.record_b,
          $sformatf("%s: first request of job tag %h at cycle %0d, record response of job tag %h at cycle %0d",
                    label, later.tag, second.first_request, earlier.tag, first.record_b));
  endtask

  // a stream of FPS jobs, then every mode, each job's build under the previous job's sampling
  task automatic test_overlap_stream();
    int fps_jobs = plus_int("fps_jobs", 3);
    int total = fps_jobs + plus_int("mixed_jobs", 6);
    int splits[3] = '{773, 881, 665};
    job_t jobs[$];
    int serials[$];
    int unsigned perf[16];
    cpl_t cpl;
    overlap_begin(16);
    for (int j = 0; j < total; j++) begin
      job_t job;
      int mode = (j < fps_jobs) ? MODE_FPS : (j - fps_jobs) % 3;
      int m = plus_int("m_min", 40) + $urandom_range(plus_int("m_spread", 40));
      make_group_job(job, j, SCENE_STREET,
                     plus_int("n_min", 300) + $urandom_range(plus_int("n_spread", 200)), m,
                     splits[j % 3], mode, 4 + $urandom_range(plus_int("k_spread", 12)));
      job.tag = 32'h5E00_0000 + j;
      serials.push_back(job_serial);
      post_desc(job);
      jobs.push_back(job);
    end
    ring_doorbell();

    for (int j = 0; j < total; j++) begin
      flight_job_t previous, current;
      longint unsigned spent;
      record_with_perf(cpl, perf);
      check(cpl.tag == jobs[j].tag, $sformatf("record %0d has tag %h, expected %h", j, cpl.tag,
                                              jobs[j].tag));
      check_job(jobs[j], serials[j], cpl);
      current = logged(jobs[j]);
      spent = longint'(perf[PERF_CYC_SAMPLE]) + perf[PERF_CYC_GROUP] + perf[PERF_CYC_DONE];
      $display("stream job %0d: mode %0d n %0d m %0d, counters build %0d sampling %0d grouping %0d finish %0d, record at cycle %0d",
               j, jobs[j].mode, jobs[j].n, jobs[j].m, perf[PERF_CYC_BUILD], perf[PERF_CYC_SAMPLE],
               perf[PERF_CYC_GROUP], perf[PERF_CYC_DONE], current.record_b);
      if (j == 0) continue;
      previous = logged(jobs[j - 1]);
      expect_overlapped(jobs[j - 1], jobs[j], $sformatf("stream job %0d", j));
      check(current.record_b - previous.record_b <= spent + RECORD_SLACK,
            $sformatf("stream job %0d: record %0d cycles after the previous one, its own sampling, grouping and finish took %0d",
                      j, current.record_b - previous.record_b, spent));
    end
    expect_idle_status();
  endtask

  // sizes that give the smallest overlap of each pair, or round sizes for regions that meet
  task automatic region_jobs(int pair, int place, int slot, output job_t early, output job_t late);
    int new_region = pair / 5;
    int old_region = pair % 5 + 1;
    bit meets = place >= PLACE_END_MEETS;
    int modes[3] = '{MODE_FPS, MODE_BALL, MODE_KNN};
    int early_mode = (old_region == REGION_GROUP) ? modes[1 + place % 2] :
                                                    modes[(pair + place) % 3];
    int early_m = plus_int("early_m", 16);
    int early_k = 8;
    int late_n = plus_int("late_n", 96) / 32 * 32;
    // sizes whose ends fall 4 or 8 bytes past a 256-byte boundary, or on one where the regions meet
    case (old_region)
      REGION_SAMPLE: early_m = meets ? 64 : 65;
      REGION_COORD: early_m = meets ? 32 : 33;
      REGION_GROUP: begin
        early_m = meets ? 16 : 13;
        early_k = meets ? 4 : 5;
      end
      default: ;
    endcase
    make_group_job(early, slot, SCENE_STREET, plus_int("early_n", 300), early_m, 773, early_mode,
                   early_k);
    early.tag = 32'h7E00_0000 + 2 * slot;
    late = default_job(slot);
    late.input_addr += LATE_OFFSET;
    late.page_coord_addr += LATE_OFFSET;
    late.page_dist_addr += LATE_OFFSET;
    late.sample_addr += LATE_OFFSET;
    late.coord_addr += LATE_OFFSET;
    late.group_addr += LATE_OFFSET;
    late.tag = early.tag + 1;
    late.n = (new_region == REGION_INPUT && !meets) ? late_n + 1 : late_n;
    late.format = (new_region == REGION_INPUT) ? FMT_INT16 : FMT_FP32;
  endtask

  // start of the earlier region and of the new one for a placement, searched over the alignments
  task automatic place_regions(int pair, int place, job_t early, job_t late, longint unsigned zone,
                               output longint unsigned old_start, output longint unsigned new_start,
                               output longint unsigned overlap);
    int new_region = pair / 5;
    int old_region = pair % 5 + 1;
    longint unsigned old_size = region_size(early, old_region);
    longint unsigned new_size = region_size(late, new_region);
    longint unsigned old_align = (old_region <= REGION_PAGE_DIST) ? 4096 : 256;
    longint unsigned new_align = (new_region == REGION_INPUT) ? 256 : 4096;
    bit found = 0;
    old_start = 0;
    new_start = 0;
    overlap = 0;
    for (longint unsigned step = 0; step < 4096 / old_align; step++) begin
      longint unsigned low = zone + step * old_align;
      longint unsigned high = low + old_size;
      longint unsigned start, amount;
      bit fits = 1;
      case (place)
        PLACE_END_OVER: begin
          start = ((low - new_size + new_align) / new_align) * new_align;
          amount = start + new_size - low;
        end
        PLACE_START_OVER: begin
          start = ((high - 1) / new_align) * new_align;
          amount = high - start;
        end
        PLACE_END_MEETS: begin
          start = low - new_size;
          fits = start % new_align == 0;
          amount = 0;
        end
        default: begin
          start = high;
          fits = start % new_align == 0;
          amount = 0;
        end
      endcase
      if (fits && (!found || amount < overlap)) begin
        found = 1;
        overlap = amount;
        old_start = low;
        new_start = start;
      end
    end
    check(found, $sformatf("%s: no placement found", flight_pair_name(pair)));
  endtask

  // one case of the region rule: the earlier job and the later one posted with one doorbell
  task automatic region_case(int pair, int place, int slot);
    job_t early, late;
    job_t later[$];
    cpl_t early_cpl, late_cpl;
    int early_serial, late_serial;
    int new_region = pair / 5;
    int old_region = pair % 5 + 1;
    bit meets = place >= PLACE_END_MEETS;
    longint unsigned old_start, new_start, overlap;
    flight_job_t early_view, late_view;
    int pairs;
    bit wait_seen = 0;
    int guard = 0;
    string label;

    region_jobs(pair, place, slot, early, late);
    place_regions(pair, place, early, late, job_base(slot) + ZONE_OFFSET, old_start, new_start,
                  overlap);
    set_region_start(early, old_region, old_start);
    set_region_start(late, new_region, new_start);
    load_scene(late, SCENE_STREET, late.n, $urandom, late.format);
    case (place)
      PLACE_END_OVER: label = $sformatf("end over start by %0d bytes", overlap);
      PLACE_START_OVER: label = $sformatf("start under end by %0d bytes", overlap);
      PLACE_END_MEETS: label = "end meets start";
      default: label = "start meets end";
    endcase
    label = $sformatf("%s, %s", flight_pair_name(pair), label);

    // the placement gives this pair alone
    early_view = overlap_view(early);
    late_view = overlap_view(late);
    pairs = flight_pairs(late_view, early_view);
    check(pairs == (meets ? 0 : 1 << pair),
          $sformatf("%s: the placement overlaps %s", label, flight_pair_list(pairs)));
    $display("region case %0d: %s, earlier %h to %h, new %h to %h", slot, label,
             early_view.low[old_region], early_view.high[old_region], late_view.low[new_region],
             late_view.high[new_region]);

    // the earlier outputs go first, so that the later input read over them stays as loaded
    flight_copy_outputs(early);
    early_serial = job_serial;
    post_desc(early);
    if (new_region == REGION_INPUT) tb_scene_load(late.input_addr);
    void'(tb_ref_ingest_dram(late.input_addr, late.n, late.format, late.scale, late.ox, late.oy,
                             late.oz));
    do late.start = $urandom_range(late.n - 41, 40); while (!ref_admitted(late.start));
    late.m = plus_int("late_m", 8);
    note_ends(early);
    late_serial = job_serial;
    post_desc(late);
    ring_doorbell();

    // region wait in STATUS while the earlier job runs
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

    $display("region case %0d: records of %0d and %0d cycles, new input read at cycle %0d, earlier record presented at cycle %0d",
             slot, early_cpl.cycles, late_cpl.cycles, logged(late).first_input_read,
             logged(early).record_aw);
    if (meets) begin
      expect_overlapped(early, late, label);
      check(!wait_seen, $sformatf("%s: STATUS showed the region wait", label));
    end else begin
      expect_serialized(early, late, 1 << pair, label);
      check(wait_seen, $sformatf("%s: STATUS never showed the region wait", label));
    end
    later.push_back(late);
    overlap_check_job(early, early_serial, early_cpl, later);
    check_job(late, late_serial, late_cpl);
  endtask

  // the five pairs of one region of the new job, in every placement
  task automatic test_region_rule();
    int new_region = plus_int("new_region", REGION_INPUT);
    int slot = 0;
    overlap_begin(8);
    for (int old_region = REGION_PAGE_COORD; old_region <= REGION_GROUP; old_region++)
      for (int place = PLACE_END_OVER; place <= PLACE_START_MEETS; place++)
        region_case(flight_pair_index(new_region, old_region), place, slot++);
    expect_idle_status();
  endtask

  // a region past the top of the address space fails the descriptor check, one that ends there runs
  task automatic test_region_top();
    overlap_begin(8);
    for (int region = REGION_INPUT; region <= REGION_GROUP; region++) begin
      job_t jobs[3];
      int serials[3];
      cpl_t cpls[3];
      flight_job_t view;
      bit pages = region == REGION_PAGE_COORD || region == REGION_PAGE_DIST;
      longint unsigned align = pages ? 4096 : 256;
      longint unsigned size;
      // the sample list, sample coordinates and group table of the last job fill whole lines
      int end_m = (region == REGION_SAMPLE) ? 64 : (region == REGION_COORD) ? 32 : 16;
      make_group_job(jobs[0], 3 * region, SCENE_STREET, 250, 16, 773, MODE_KNN, 4);
      make_group_job(jobs[1], 3 * region + 1, SCENE_STREET, 800, 65, 881, MODE_BALL, 1);
      make_group_job(jobs[2], 3 * region + 2, SCENE_STREET, 256, end_m, 665, MODE_KNN, 4);
      for (int j = 0; j < 3; j++) jobs[j].tag = 32'h70F0_0000 + 16 * region + j;

      // one past the top by the least the sizes and alignment allow, one ending at it
      case (region)
        REGION_INPUT: begin
          jobs[1].n = 785;
          jobs[2].format = FMT_FP32;
          jobs[2].n = 256;
        end
        REGION_GROUP: begin
          jobs[1].m = 67;
          jobs[1].k = 43;
        end
        default: ;
      endcase
      size = region_size(jobs[1], region);
      set_region_start(jobs[1], region, ((ADDRESS_TOP - size + align) / align) * align);
      set_region_start(jobs[2], region, ADDRESS_TOP - region_size(jobs[2], region));
      if (region == REGION_INPUT) begin
        load_scene(jobs[2], SCENE_STREET, jobs[2].n, $urandom, FMT_FP32);
        pick_start(jobs[2]);
      end
      view = overlap_view(jobs[1]);
      check(view.past_top && !overlap_view(jobs[2]).past_top && overlap_view(jobs[2]).valid,
            $sformatf("%s: the placements do not straddle the top", flight_region_name(region)));
      $display("%s: %h to %h passes the top by %0d bytes, %h ends at it",
               flight_region_name(region), view.low[region], view.high[region],
               view.high[region] - ADDRESS_TOP, region_start(jobs[2], region));

      for (int j = 0; j < 3; j++) begin
        serials[j] = job_serial;
        post_desc(jobs[j]);
      end
      ring_doorbell();
      for (int j = 0; j < 3; j++) wait_record(cpls[j]);
      check_job(jobs[0], serials[0], cpls[0]);
      check_job(jobs[1], serials[1], cpls[1], STS_DESC);
      check(logged(jobs[1]).first_request == 0,
            $sformatf("%s past the top: the job issued a request at cycle %0d",
                      flight_region_name(region), logged(jobs[1]).first_request));
      check_job(jobs[2], serials[2], cpls[2]);
    end
    expect_idle_status();
  endtask

  // the chain 2,048 to 512 to 128 to 32 on one scratch area or two
  task automatic test_chain_scratch();
    int scratch = plus_int("scratch", 1);
    job_t jobs[3];
    int serials[3];
    cpl_t cpl;
    overlap_begin(8);
    jobs[0] = default_job(0);
    load_scene(jobs[0], SCENE_STREET, plus_int("n", 2048), $urandom, FMT_FP32);
    pick_start(jobs[0]);
    jobs[0].m = plus_int("m1", 512);
    for (int j = 1; j < 3; j++) begin
      jobs[j] = default_job(j);
      jobs[j].format = FMT_INT16;
      jobs[j].input_addr = jobs[j - 1].coord_addr;
      jobs[j].n = jobs[j - 1].m;
      jobs[j].m = plus_int((j == 1) ? "m2" : "m3", (j == 1) ? 128 : 32);
      jobs[j].start = $urandom_range(jobs[j].n - 1);
      jobs[j].ox = jobs[0].ox;
      jobs[j].oy = jobs[0].oy;
      jobs[j].oz = jobs[0].oz;
      if (scratch == 1 || j == 2) begin
        jobs[j].page_coord_addr = jobs[0].page_coord_addr;
        jobs[j].page_dist_addr = jobs[0].page_dist_addr;
      end
    end
    for (int j = 0; j < 3; j++) begin
      jobs[j].tag = 32'hC4A5_0000 + 16 * scratch + j;
      serials[j] = job_serial;
      post_desc(jobs[j]);
    end
    ring_doorbell();
    for (int j = 0; j < 3; j++) begin
      wait_record(cpl);
      check(cpl.tag == jobs[j].tag, $sformatf("chain record %0d has tag %h", j, cpl.tag));
      check_job(jobs[j], serials[j], cpl);
      $display("chain job %0d: n %0d m %0d, %0d cycles, record at cycle %0d", j, jobs[j].n,
               jobs[j].m, cpl.cycles, logged(jobs[j]).record_b);
    end
    for (int j = 1; j < 3; j++)
      expect_serialized(jobs[j - 1], jobs[j], flight_pairs(overlap_view(jobs[j]),
                        overlap_view(jobs[j - 1])), $sformatf("chain job %0d", j));
    expect_idle_status();
  endtask

  // the readback of a grouping job while the next job reads a large input
  task automatic test_readback_under_build();
    job_t early, late;
    int early_serial, late_serial;
    cpl_t cpl;
    flight_job_t early_view, late_view;
    int mode = mode_code(plus_string("mode", "ball"));
    overlap_begin(8);
    make_group_job(early, 0, SCENE_STREET, plus_int("n_early", 600), plus_int("m_early", 8), 773,
                   mode, plus_int("k", 16));
    early.tag = 32'hBB00_0000 + mode;
    late = default_job(1);
    load_scene(late, SCENE_STREET, plus_int("n_late", 10000), $urandom, FMT_FP32);
    pick_start(late);
    late.m = plus_int("m_late", 16);
    late.tag = 32'hBB10_0000 + mode;
    early_serial = job_serial;
    post_desc(early);
    late_serial = job_serial;
    post_desc(late);
    ring_doorbell();
    wait_record(cpl);
    check_job(early, early_serial, cpl);
    wait_record(cpl);
    check_job(late, late_serial, cpl);
    early_view = logged(early);
    late_view = logged(late);
    $display("readback of job tag %h: cycles %0d to %0d; input read of job tag %h from cycle %0d; %0d cycles with both open",
             early.tag, early_view.first_readback, early_view.last_readback, late.tag,
             late_view.first_input_read, late_view.shared_cycles);
    check(early_view.first_readback != 0, "the grouping job read no sample coordinates back");
    check(late_view.shared_cycles > 0,
          $sformatf("readback of job tag %h (cycles %0d to %0d) and input reads of job tag %h never open together",
                    early.tag, early_view.first_readback, early_view.last_readback, late.tag));
    expect_overlapped(early, late, "readback under build");
  endtask

  // sharing of the later job with the jobs before it
  localparam int SHARE_NONE = 0;
  localparam int SHARE_INPUT = 1;
  localparam int SHARE_OLDER_PAGES = 2;
  localparam int SHARE_PAGE_COORD = 3;
  localparam int SHARE_PAGE_DIST = 4;
  localparam int SHARE_CROSSED_PAGES = 5;
  localparam int SHARE_CHAIN = 6;
  localparam int SHARE_OVER_SAMPLES = 7;
  localparam int SHARE_OVER_GROUPS = 8;

  task automatic share_regions(inout job_t job, input job_t jobs[$], input int kind);
    job_t previous = jobs[$];
    case (kind)
      SHARE_INPUT: begin
        job.input_addr = previous.input_addr;
        job.n = previous.n;
        job.format = previous.format;
        job.scale = previous.scale;
        job.ox = previous.ox;
        job.oy = previous.oy;
        job.oz = previous.oz;
      end
      SHARE_OLDER_PAGES: begin
        job.page_coord_addr = jobs[jobs.size() - 2].page_coord_addr;
        job.page_dist_addr = jobs[jobs.size() - 2].page_dist_addr;
      end
      SHARE_PAGE_COORD: job.page_coord_addr = previous.page_coord_addr;
      SHARE_PAGE_DIST: job.page_dist_addr = previous.page_dist_addr;
      SHARE_CROSSED_PAGES: begin
        job.page_coord_addr = previous.page_dist_addr;
        job.page_dist_addr = previous.page_coord_addr;
      end
      SHARE_CHAIN: begin
        job.input_addr = previous.coord_addr;
        job.format = FMT_INT16;
        job.n = previous.m;
        job.ox = previous.ox;
        job.oy = previous.oy;
        job.oz = previous.oz;
      end
      SHARE_OVER_SAMPLES: job.page_coord_addr = previous.sample_addr & ~40'hFFF;
      SHARE_OVER_GROUPS: job.page_dist_addr = (previous.group_addr & ~40'hFFF) - 64 * 4096;
      default: ;
    endcase
  endtask

  // the random mix with regions shared between neighbours, then the idle check
  task automatic test_mix_overlap();
    int total = plus_int("jobs", 40);
    int ring = plus_int("ring", 8);
    int splits[3] = '{773, 881, 665};
    job_t jobs[$];
    int serials[$];
    int kinds[$];
    cpl_t cpls[$];
    int posted = 0;
    int held = 0;
    int overlapped = 0;
    overlap_begin(ring);
    while (cpls.size() < total) begin
      while (posted < total && posted - cpls.size() < ring - 1) begin
        job_t job;
        int kind = SHARE_NONE;
        job = default_job(posted);
        load_scene(job, ($urandom_range(9) == 0) ? SCENE_DROPS : SCENE_STREET,
                   $urandom_range(plus_int("n_max", 300), plus_int("n_min", 150)), $urandom,
                   $urandom_range(1));
        apply_split(job, splits[$urandom_range(2)]);
        if (posted > 1) begin
          if ($urandom_range(1) == 0) kind = $urandom_range(SHARE_OVER_GROUPS, SHARE_PAGE_COORD);
          else kind = $urandom_range(SHARE_OLDER_PAGES, SHARE_NONE);
          if (kind == SHARE_OVER_GROUPS && jobs[$].mode == MODE_FPS) kind = SHARE_OVER_SAMPLES;
          share_regions(job, jobs, kind);
        end
        if (kind != SHARE_CHAIN) pick_start(job);
        else job.start = $urandom_range(job.n - 1);
        job.m = 1 + $urandom_range(plus_int("max_m", 16) - 1);
        if (kind == SHARE_CHAIN) begin
          if (job.m > job.n) job.m = job.n;
        end else if (job.m > ref_admitted_count()) begin
          job.m = ref_admitted_count();
        end
        job.mode = $urandom_range(2);
        job.k = 1 + $urandom_range(plus_int("max_k", 32) - 1);
        job.radius2 = 1 << $urandom_range(10, 22);
        job.tag = 32'h4F00_0000 + posted;
        $display("mix job %0d: sharing %0d, n=%0d m=%0d format=%0d mode=%0d k=%0d", posted, kind,
                 job.n, job.m, job.format, job.mode, job.k);
        flight_copy_outputs(job);
        serials.push_back(job_serial);
        kinds.push_back(kind);
        post_desc(job);
        note_ends(job);
        jobs.push_back(job);
        posted++;
        if ($urandom_range(3) != 0 || posted - cpls.size() == ring - 1 || posted == total)
          ring_doorbell();
      end
      begin
        cpl_t cpl;
        int done = cpls.size();
        wait_record(cpl);
        if (cpl.status < 0) return;
        check(cpl.tag == jobs[done].tag,
              $sformatf("record %0d has tag %h, expected %h in ring order", done, cpl.tag,
                        jobs[done].tag));
        cpls.push_back(cpl);
      end
    end

    // outputs are checked once nothing runs, because a later job may write its pages over them
    for (int j = 0; j < total; j++) begin
      job_t later[$];
      flight_job_t view = logged(jobs[j]);
      for (int after = j + 1; after < total; after++) later.push_back(jobs[after]);
      overlap_check_job(jobs[j], serials[j], cpls[j], later);
      if (view.held) held++;
      if (view.first_overlap_read != 0) overlapped++;
      $display("mix record %0d: sharing %0d, status %0d, %s", j, kinds[j], cpls[j].status,
               view.held ? $sformatf("held (%s)", flight_pair_list(view.pairs)) :
               (view.first_overlap_read != 0) ? "overlapped" : "alone");
    end
    $display("mix: %0d jobs held by the region rule, %0d overlapped", held, overlapped);
    check(held >= total / 4 && overlapped >= total / 4,
          $sformatf("only %0d jobs held and %0d overlapped of %0d", held, overlapped, total));
    expect_idle_status();
    overlap_idle_check();
  endtask

  // nothing outside the register block and the Q-Channel logic moves once the stream is over
  task automatic overlap_idle_check();
    job_t job;
    cpl_t cpl;
    int serial;
    int toggles, busy_toggles;
    string file = plus_string("vcd", "build/overlap_idle.vcd");
    string exclude = "u_regs,u_pwr";
    longint unsigned idle_from, idle_to, busy_from, busy_to;
    u_dram.full_speed();
    reg_write(REG_IRQ_ENABLE, 0);
    wait_cycles(500);
    $dumpfile(file);
    $dumpvars(0, u_dut);
    wait_cycles(2);
    idle_from = longint'($time);
    wait_cycles(plus_int("idle_cycles", 2000));
    idle_to = longint'($time);
    $dumpoff;

    job = default_job(plus_int("jobs", 40) + 1);
    load_scene(job, SCENE_STREET, 1000, $urandom, FMT_FP32);
    pick_start(job);
    job.m = 40;
    serial = job_serial;
    submit(job);
    wait_cycles(200);
    $dumpon;
    wait_cycles(2);
    busy_from = longint'($time);
    wait_cycles(500);
    busy_to = longint'($time);
    $dumpoff;
    $dumpflush;

    toggles = tb_vcd_toggles(file, idle_from, idle_to, exclude, ".tb_top.u_dut.clk_i", 1);
    check(toggles == 0, $sformatf("%0d value changes outside the register block and Q-Channel logic while idle after the stream",
                                  toggles));
    check(tb_vcd_enables_found() > 0, "no SRAM enable found in the dump");
    check(tb_vcd_enables_high() == 0,
          $sformatf("%0d SRAM enables high while idle after the stream", tb_vcd_enables_high()));
    busy_toggles = tb_vcd_toggles(file, busy_from, busy_to, exclude, ".tb_top.u_dut.clk_i", 0);
    check(busy_toggles > 1000, $sformatf("only %0d value changes counted over a running job",
                                         busy_toggles));
    $display("idle window after the stream: %0d toggles, %0d SRAM enables; running window %0d toggles",
             toggles, tb_vcd_enables_found(), busy_toggles);
    reg_write(REG_IRQ_ENABLE, 32'hf);
    wait_record(cpl);
    check_job(job, serial, cpl);
  endtask

  // two street frames of 120,000 points to 30,000 samples behind one doorbell
  task automatic test_two_frames();
    job_t jobs[2];
    int serials[2];
    cpl_t cpl;
    int unsigned perf[16];
    flight_job_t first, second;
    longint unsigned spent;
    longint unsigned first_limit = plus_int("first_limit", 9_000_000);
    overlap_begin(4);
    u_dram.full_speed();
    for (int j = 0; j < 2; j++) begin
      jobs[j] = default_job(j);
      load_scene(jobs[j], SCENE_STREET, plus_int("n", 120000), plus_int("scene_seed", 1) + j,
                 FMT_FP32);
      jobs[j].start = plus_int("start", 0);
      jobs[j].m = plus_int("m", 30000);
      jobs[j].tag = 32'h2F2A_0000 + j;
      serials[j] = job_serial;
      post_desc(jobs[j]);
    end
    ring_doorbell();

    record_with_perf(cpl, perf);
    first = logged(jobs[0]);
    $display("frame 0: record response %0d cycles after the doorbell, sampling %0d cycles",
             first.record_b - doorbell_cycle, perf[PERF_CYC_SAMPLE]);
    check(first.record_b - doorbell_cycle <= first_limit,
          $sformatf("target missed: first record %0d cycles after the doorbell, limit %0d",
                    first.record_b - doorbell_cycle, first_limit));
    check_job(jobs[0], serials[0], cpl);

    record_with_perf(cpl, perf);
    second = logged(jobs[1]);
    spent = longint'(perf[PERF_CYC_SAMPLE]) + perf[PERF_CYC_GROUP] + perf[PERF_CYC_DONE];
    $display("frame 1: record response %0d cycles after the first, its sampling, grouping and finish %0d, build %0d",
             second.record_b - first.record_b, spent, perf[PERF_CYC_BUILD]);
    check(second.record_b - first.record_b <= spent + RECORD_SLACK,
          $sformatf("target missed: second record %0d cycles after the first, limit %0d",
                    second.record_b - first.record_b, spent + RECORD_SLACK));
    check_job(jobs[1], serials[1], cpl);
    expect_overlapped(jobs[0], jobs[1], "second frame");
  endtask

  task automatic run_overlap_test(string name, output bit found);
    found = 1;
    case (name)
      "overlap_stream": test_overlap_stream();
      "region_rule": test_region_rule();
      "region_top": test_region_top();
      "chain_scratch": test_chain_scratch();
      "readback_under_build": test_readback_under_build();
      "mix_overlap": test_mix_overlap();
      "two_frames": test_two_frames();
      default: found = 0;
    endcase
  endtask
