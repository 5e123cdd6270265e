  // grouping under query pressure

  localparam int AXIS_BITS[3] = '{15, 15, 11};

  // rings around the center's cube that a search must visit before no point outside them can be
  // closer than the given squared distance, or until they cover the grid
  function automatic int rings_needed(job_t job, int unsigned center, longint unsigned dist2);
    int split[3] = '{job.sx, job.sy, job.sz};
    for (int ring = 0; ring < 256; ring++) begin
      longint unsigned bound = 0;
      bit covered = 1;
      for (int axis = 0; axis < 3; axis++) begin
        int shift = AXIS_BITS[axis] - split[axis];
        longint position = longint'(ref_coord(center, axis));
        longint low = (position >> shift) - ring;
        longint high = (position >> shift) + ring;
        if (low > 0) begin
          longint unsigned gap = position - (low << shift) + 1;
          if (covered || gap < bound) bound = gap;
          covered = 0;
        end
        if (high < (longint'(1) << split[axis]) - 1) begin
          longint unsigned gap = ((high + 1) << shift) - position;
          if (covered || gap < bound) bound = gap;
          covered = 0;
        end
      end
      if (covered || bound * bound > dist2) return ring;
    end
    return 256;
  endfunction

  typedef struct {
    int median;
    int most;
    int several;
  } ring_profile_t;

  // the rings each query of the job needs by the model's rows: to its K-th neighbour in kNN, and
  // to the whole ball in ball query
  task automatic ring_profile(job_t job, output ring_profile_t profile);
    int rings[$];
    void'(tb_ref_ingest_dram(job.input_addr, job.n, job.format, job.scale, job.ox, job.oy, job.oz));
    void'(ref_fps(job.start, job.m));
    if (job.mode == MODE_KNN) void'(ref_knn(job.k));
    for (int j = 0; j < job.m; j++) begin
      int unsigned center = ref_sample(j);
      longint unsigned reach = (job.mode == MODE_KNN) ? ref_dist2(center, ref_group(j, job.k - 1)) :
          longint'(job.radius2);
      rings.push_back(rings_needed(job, center, reach));
    end
    rings.sort();
    profile.median = rings[rings.size() / 2];
    profile.most = rings[rings.size() - 1];
    profile.several = 0;
    foreach (rings[j]) if (rings[j] >= 2) profile.several++;
    $display("job tag %h: rings per query by the model, median %0d, most %0d, %0d of %0d need two or more",
             job.tag, profile.median, profile.most, profile.several, job.m);
  endtask

  // a dense scene at a split whose cubes are thin in z, so that a query spans several rings
  task automatic pressure_job(inout job_t job, input int slot, input int kind, input int n,
                              input int m, input int split, input int mode, input int k,
                              input int min_several_pct);
    ring_profile_t profile;
    make_group_job(job, slot, kind, n, m, split, mode, k);
    ring_profile(job, profile);
    check(100 * profile.several >= min_several_pct * job.m,
          $sformatf("job tag %h: only %0d of %0d queries need two rings or more, the test wants %0d %%",
                    job.tag, profile.several, job.m, min_several_pct));
  endtask

  task automatic pressure_traffic();
    int r_stall = plus_int("r_stall", 0);
    apply_traffic();
    u_dram.clear_stalls();
    if (r_stall > 0) u_dram.set_stall(MPORT_R, r_stall, 20, 400);
    $display("traffic: ready %0d %%, valid %0d %%, shuffle %0d, R stalls %0d per mille",
             u_dram.ar_ready_pct, u_dram.r_valid_pct, u_dram.reorder, r_stall);
  endtask

  // one job at a time, so that the record's cycle count is the job's own; with +late_traffic the
  // memory is throttled from the first record on, so that the later jobs group under backpressure
  task automatic run_pressure(job_t jobs[$]);
    int late_traffic = plus_int("late_traffic", 100);
    foreach (jobs[i]) begin
      cpl_t cpl;
      int unsigned perf[16];
      logic [31:0] prod_before, prod_after;
      int serial = job_serial;
      longint unsigned rung;
      string grouping = "unknown";
      submit(jobs[i]);
      rung = cycle;
      wait_record(cpl);
      if (cpl.status < 0) return;

      // the counters belong to this record only while no later record has been written
      reg_read(REG_CRING_PROD, prod_before);
      read_perf(perf);
      reg_read(REG_CRING_PROD, prod_after);
      if (prod_before == prod_after && prod_before[15:0] == cring_cons)
        grouping = $sformatf("%0.1f", real'(perf[PERF_CYC_GROUP]) / real'(jobs[i].m));

      check(cpl.cycles > 0 && longint'(cpl.cycles) <= cycle - rung,
            $sformatf("job tag %h: record cycle count %0d outside the %0d cycles since the doorbell",
                      jobs[i].tag, cpl.cycles, cycle - rung));
      check_job(jobs[i], serial, cpl);
      $display("job tag %h: mode %0d, K %0d, M %0d, %0d cycles in the record, %0.1f per query, grouping %s per query",
               jobs[i].tag, jobs[i].mode, jobs[i].k, jobs[i].m, cpl.cycles,
               real'(cpl.cycles) / real'(jobs[i].m), grouping);
      if (i == 0 && late_traffic < 100) begin
        u_dram.set_traffic(late_traffic, late_traffic, 1, 16);
        $display("traffic from cycle %0d: ready and valid %0d %%, shuffle 1", cycle, late_traffic);
      end
    end
    expect_idle_status();
  endtask

  // kNN at high and low K with several rings per query
  task automatic test_qpress_knn();
    job_t jobs[$];
    job_t job;
    pressure_traffic();
    program_rings(8, 8);
    pressure_job(job, 0, SCENE_ONE_CUBE, plus_int("n_high", 1200), plus_int("m_high", 72), 548,
                 MODE_KNN, plus_int("k_high", 64), 50);
    jobs.push_back(job);
    pressure_job(job, 1, SCENE_ONE_CUBE, plus_int("n_low", 800), plus_int("m_low", 96), 548,
                 MODE_KNN, plus_int("k_low", 4), 25);
    jobs.push_back(job);
    run_pressure(jobs);
  endtask

  // ball query whose radius reaches several rings
  task automatic test_qpress_ball();
    job_t jobs[$];
    job_t job;
    int n = plus_int("n", 1200);
    int m = plus_int("m", 80);
    int widen = plus_int("widen", 4);
    pressure_traffic();
    program_rings(8, 8);
    for (int slot = 0; slot < 2; slot++) begin
      int unsigned median_count, short_rows;
      ring_profile_t profile;
      make_group_job(job, slot, SCENE_ONE_CUBE, n, m, slot ? 728 : 548, MODE_BALL,
                     slot ? plus_int("k_low", 16) : 64);
      job.radius2 = job.radius2 * widen;
      ring_profile(job, profile);
      ref_ball_count_stats(job.radius2, job.k, median_count, short_rows);
      $display("job tag %h: r2 %0d, median %0d points within it, %0d rows short of K", job.tag,
               job.radius2, median_count, short_rows);
      check(2 * profile.several >= job.m,
            $sformatf("job tag %h: only %0d of %0d balls reach two rings", job.tag, profile.several,
                      job.m));
      jobs.push_back(job);
    end
    run_pressure(jobs);
  endtask

  // M of one and M of N on small scenes, in both grouping modes
  task automatic test_qpress_edges();
    job_t jobs[$];
    job_t job;
    pressure_traffic();
    program_rings(8, 8);
    make_group_job(job, 0, SCENE_STREET, 40, 1, 773, MODE_KNN, 16);
    jobs.push_back(job);
    make_group_job(job, 1, SCENE_ONE_CUBE, 32, 32, 881, MODE_KNN, 32);
    jobs.push_back(job);
    make_group_job(job, 2, SCENE_ONE_CUBE, 24, 1, 548, MODE_BALL, 8);
    job.radius2 = 4 * job.radius2;
    jobs.push_back(job);
    make_group_job(job, 3, SCENE_STREET, 40, 40, 665, MODE_BALL, 8);
    jobs.push_back(job);
    foreach (jobs[i]) begin
      void'(tb_ref_ingest_dram(jobs[i].input_addr, jobs[i].n, jobs[i].format, jobs[i].scale,
                               jobs[i].ox, jobs[i].oy, jobs[i].oz));
      check(jobs[i].m == 1 || jobs[i].m == ref_admitted_count(),
            $sformatf("job tag %h: M %0d is neither 1 nor the %0d admitted points", jobs[i].tag,
                      jobs[i].m, ref_admitted_count()));
    end
    run_pressure(jobs);
  endtask

  task automatic run_qpress_test(string name, output bit found);
    found = 1;
    case (name)
      "qpress_knn": test_qpress_knn();
      "qpress_ball": test_qpress_ball();
      "qpress_edges": test_qpress_edges();
      default: found = 0;
    endcase
  endtask
