  localparam int STREAM_EDGE_SLACK = 16;
  localparam longint unsigned PAGE_COORD_BYTES = 128 * 16384;
  localparam longint unsigned PAGE_DIST_BYTES = 64 * 16384;

  // street job of a chosen mode and format in its own 4 GiB slot
  task automatic stream_job(output job_t job, input int slot, input int n, input int m,
                            input int split, input int mode, input int format, input int k);
    job = default_job(slot);
    load_scene(job, SCENE_STREET, n, $urandom, format);
    apply_split(job, split);
    pick_start(job);
    job.m = (m < int'(ref_admitted_count())) ? m : int'(ref_admitted_count());
    job.mode = mode;
    job.k = k;
    if (mode == MODE_BALL) choose_radius(job);
    $display("job %0d: n=%0d m=%0d split=%0d/%0d/%0d format=%0d start=%0d mode=%0d k=%0d r2=%0d", slot,
             job.n, job.m, job.sx, job.sy, job.sz, job.format, job.start, job.mode, job.k,
             job.radius2);
  endtask

  // records in ring order, exact and within the stream bound
  task automatic stream_records(job_t jobs[$], int serials[$], string label,
                                output longint unsigned gaps[$], output longint unsigned spent[$]);
    cpl_t cpl;
    int unsigned perf[16];
    gaps.delete();
    spent.delete();
    for (int j = 0; j < jobs.size(); j++) begin
      flight_job_t previous, current;
      longint unsigned own, gap;
      record_with_perf(cpl, perf);
      check(cpl.tag == jobs[j].tag, $sformatf("%s: record %0d has tag %h, expected %h", label, j,
                                              cpl.tag, jobs[j].tag));
      check_job(jobs[j], serials[j], cpl);
      check(perf[PERF_CYC_JOB] == perf[PERF_CYC_BUILD] + perf[PERF_CYC_SAMPLE] +
                                  perf[PERF_CYC_GROUP] + perf[PERF_CYC_DONE],
            $sformatf("%s: job %0d counted %0d cycles, its phases %0d + %0d + %0d + %0d", label, j,
                      perf[PERF_CYC_JOB], perf[PERF_CYC_BUILD], perf[PERF_CYC_SAMPLE],
                      perf[PERF_CYC_GROUP], perf[PERF_CYC_DONE]));
      current = logged(jobs[j]);
      own = longint'(perf[PERF_CYC_SAMPLE]) + perf[PERF_CYC_GROUP] + perf[PERF_CYC_DONE];
      gap = (j == 0) ? current.record_b - doorbell_cycle : current.record_b - logged(jobs[j - 1]).record_b;
      $display("%s job %0d: mode %0d format %0d n %0d m %0d, build %0d sampling %0d grouping %0d finish %0d, record %0d cycles after the previous",
               label, j, jobs[j].mode, jobs[j].format, jobs[j].n, jobs[j].m, perf[PERF_CYC_BUILD],
               perf[PERF_CYC_SAMPLE], perf[PERF_CYC_GROUP], perf[PERF_CYC_DONE], gap);
      gaps.push_back(gap);
      spent.push_back(own);
      if (j == 0) continue;

      // the job samples only after the previous record's response, so its phases fit in the gap
      previous = logged(jobs[j - 1]);
      check(current.record_b > previous.record_b,
            $sformatf("%s: record of job %0d at cycle %0d, previous at %0d", label, j,
                      current.record_b, previous.record_b));
      check(own <= gap + STREAM_EDGE_SLACK,
            $sformatf("%s: job %0d counted %0d cycles of sampling, grouping and finish in a gap of %0d",
                      label, j, own, gap));
      check(gap <= own + RECORD_SLACK,
            $sformatf("%s: record of job %0d %0d cycles after the previous one, its own sampling, grouping and finish took %0d",
                      label, j, gap, own));
    end
    expect_idle_status();
  endtask

  // every mode in both formats behind one doorbell
  task automatic test_stream_modes();
    int total = plus_int("jobs", 6);
    int splits[3] = '{773, 881, 665};
    job_t jobs[$];
    int serials[$];
    longint unsigned gaps[$], spent[$];
    check(total >= 6 && total <= 15, $sformatf("%0d jobs asked for, 6 to 15 fit the ring", total));
    overlap_begin(16);
    for (int j = 0; j < total; j++) begin
      job_t job;
      int mode = j % 3;
      int format = (j / 3) % 2;
      stream_job(job, j, plus_int("n_min", 500) + $urandom_range(plus_int("n_spread", 1000)),
                 plus_int("m_min", 40) + $urandom_range(plus_int("m_spread", 80)), splits[(j + j / 3) % 3],
                 mode, format, 4 + $urandom_range(plus_int("k_spread", 12)));
      job.tag = 32'h57A0_0000 + j;
      serials.push_back(job_serial);
      post_desc(job);
      jobs.push_back(job);
    end
    ring_doorbell();
    stream_records(jobs, serials, "stream", gaps, spent);
  endtask

  // a long job, a short one and another long one, so that the third build must hide under the short job
  task automatic test_stream_short_between();
    job_t jobs[$];
    int serials[$];
    job_t job;
    longint unsigned gaps[$], spent[$];
    flight_job_t first, third;
    overlap_begin(8);
    stream_job(job, 0, plus_int("n_a", 3000), plus_int("m_a", 300), 773, MODE_FPS, FMT_FP32, 16);
    jobs.push_back(job);
    stream_job(job, 1, plus_int("n_b", 1000), plus_int("m_b", 250), 881,
               mode_code(plus_string("mode_b", "ball")), FMT_INT16, 8);
    jobs.push_back(job);
    stream_job(job, 2, plus_int("n_c", 3000), plus_int("m_c", 300), 665,
               mode_code(plus_string("mode_c", "fps")), FMT_FP32, 16);
    jobs.push_back(job);
    foreach (jobs[j]) begin
      jobs[j].tag = 32'h19AB_C000 + j;
      serials.push_back(job_serial);
      post_desc(jobs[j]);
    end
    ring_doorbell();
    stream_records(jobs, serials, "short between", gaps, spent);

    // the build of the third job overlaps the short one, not the long one before it
    first = logged(jobs[0]);
    third = logged(jobs[2]);
    $display("short between: third job's first input read at cycle %0d, first record presented at %0d, margin %0d of %0d",
             third.first_input_read, first.record_aw, longint'(spent[2]) + RECORD_SLACK - longint'(gaps[2]),
             RECORD_SLACK);
  endtask

  // page-region read bursts at the port, and those issued with no other one open
  longint unsigned watch_low[2];
  longint unsigned watch_high[2];
  int watch_bursts = 0;
  int watch_alone = 0;
  int watch_open = 0;
  bit watch_inside[int][$];

  function automatic bit watched(longint unsigned addr);
    for (int i = 0; i < 2; i++)
      if (addr >= watch_low[i] && addr < watch_high[i]) return 1;
    return 0;
  endfunction

  // started by the test, because a static process here would shift the random streams of every test
  task automatic watch_port();
    forever begin
      @(posedge clk);
      if (rst_n && m_axi_arvalid && m_axi_arready) begin
        bit in_pages;
        in_pages = watched(longint'(m_axi_araddr));
        watch_inside[int'(m_axi_arid)].push_back(in_pages);
        if (in_pages) begin
          if (watch_open == 0) watch_alone++;
          watch_bursts++;
          watch_open++;
        end
      end
      if (rst_n && m_axi_rvalid && m_axi_rready && m_axi_rlast &&
          watch_inside.exists(int'(m_axi_rid)) && watch_inside[int'(m_axi_rid)].size() > 0) begin
        if (watch_inside[int'(m_axi_rid)].pop_front()) watch_open--;
      end
      if (!rst_n) begin
        watch_inside.delete();
        watch_open = 0;
      end
    end
  endtask

  task automatic watch_pages(job_t job);
    watch_low[0] = job.page_coord_addr;
    watch_high[0] = job.page_coord_addr + PAGE_COORD_BYTES;
    watch_low[1] = job.page_dist_addr;
    watch_high[1] = job.page_dist_addr + PAGE_DIST_BYTES;
    watch_bursts = 0;
    watch_alone = 0;
  endtask

  task automatic slow_run(inout job_t job, output cpl_t cpl, output int unsigned perf[16]);
    int serial = job_serial;
    submit(job);
    wait_record(cpl);
    read_perf(perf);
    check_job(job, serial, cpl);
  endtask

  // the same job with its page regions at the plain latency and then slowed
  task automatic test_slow_pages();
    int extra = plus_int("slow_extra", 300);
    int modes[2] = '{MODE_FPS, MODE_KNN};
    overlap_begin(4);
    fork
      watch_port();
    join_none
    foreach (modes[i]) begin
      job_t job;
      cpl_t plain_cpl, slow_cpl;
      int unsigned plain_perf[16], slow_perf[16];
      int plain_alone, plain_bursts;
      longint unsigned growth, margin;
      stream_job(job, i, plus_int("n", 1500), plus_int("m", 150), 773, modes[i], i % 2, 16);
      job.tag = 32'h510E_0000 + 2 * i;
      watch_pages(job);
      slow_run(job, plain_cpl, plain_perf);
      plain_alone = watch_alone;
      plain_bursts = watch_bursts;

      u_dram.set_slow_range(0, job.page_coord_addr, PAGE_COORD_BYTES, extra);
      u_dram.set_slow_range(1, job.page_dist_addr, PAGE_DIST_BYTES, extra);
      job.tag++;
      watch_pages(job);
      slow_run(job, slow_cpl, slow_perf);
      check(u_dram.slow_read_bursts[0] > 0 && u_dram.slow_read_bursts[1] > 0,
            $sformatf("slow pages: %0d and %0d reads reached the slowed regions", u_dram.slow_read_bursts[0],
                      u_dram.slow_read_bursts[1]));
      check(u_dram.slow_read_bursts[0] + u_dram.slow_read_bursts[1] == longint'(watch_bursts),
            $sformatf("slow pages: %0d page-region reads at the port, %0d slowed", watch_bursts,
                      u_dram.slow_read_bursts[0] + u_dram.slow_read_bursts[1]));
      u_dram.clear_slow_ranges();

      growth = (slow_cpl.cycles > plain_cpl.cycles) ? slow_cpl.cycles - plain_cpl.cycles : 0;
      // a page read issued with none open starts a round trip that the next result waits on, so each
      // such read of the plain run costs the slowed run about the extra cycles, half of them counted
      margin = longint'(extra) * plain_alone / 2;
      $display("slow pages mode %0d: %0d cycles plain, %0d slowed by %0d, growth %0d; %0d page reads, %0d alone (plain), %0d reads, %0d alone (slowed)",
               modes[i], plain_cpl.cycles, slow_cpl.cycles, extra, growth, plain_bursts, plain_alone,
               watch_bursts, watch_alone);
      $display("  sampling %0d and %0d cycles, grouping %0d and %0d, misses %0d and %0d",
               plain_perf[PERF_CYC_SAMPLE], slow_perf[PERF_CYC_SAMPLE], plain_perf[PERF_CYC_GROUP],
               slow_perf[PERF_CYC_GROUP], plain_perf[PERF_MISSES], slow_perf[PERF_MISSES]);
      check(slow_cpl.cycles >= plain_cpl.cycles + margin,
            $sformatf("slow pages mode %0d: %0d cycles slowed, %0d plain, expected at least %0d more",
                      modes[i], slow_cpl.cycles, plain_cpl.cycles, margin));
    end
  endtask

  task automatic run_stream_test(string name, output bit found);
    found = 1;
    case (name)
      "stream_modes": test_stream_modes();
      "stream_short_between": test_stream_short_between();
      "slow_pages": test_slow_pages();
      default: found = 0;
    endcase
  endtask
