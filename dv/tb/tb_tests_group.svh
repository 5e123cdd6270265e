  // grouping tests

  import "DPI-C" function int unsigned ref_knn_median_dist2();
  import "DPI-C" function void ref_ball_count_stats(int unsigned radius2, int unsigned k,
                                                    output int unsigned median,
                                                    output int unsigned short_rows);

  localparam int PHASE_IDLE = 0;
  localparam int PHASE_SAMPLE = 3;
  localparam int PHASE_GROUP = 4;

  // read beats and the record response at the memory port
  longint unsigned port_read_beats = 0;
  longint unsigned record_cycle = 0;
  int records_counted = 0;

  // sampled on the falling edge, where the handshake of the next rising edge has settled
  always @(negedge clk) begin
    if (rst_n && m_axi_rvalid === 1'b1 && m_axi_rready === 1'b1) port_read_beats++;
    if (u_dram.cpl_writes != records_counted) begin
      records_counted = u_dram.cpl_writes;
      record_cycle = cycle;
    end
  end

  // phase as STATUS shows it

  typedef struct {
    longint unsigned issue;
    longint unsigned resp;
    longint unsigned beats_issue;
    longint unsigned beats_resp;
    int phase;
  } phase_look_t;

  phase_look_t look_first[8];
  phase_look_t look_last[8];
  phase_look_t look_before[8];
  phase_look_t look_after[8];
  bit look_seen[8];

  task automatic look_phase(output phase_look_t look);
    logic [31:0] value;
    look.issue = cycle;
    look.beats_issue = port_read_beats;
    reg_read(REG_STATUS, value);
    look.resp = cycle;
    look.beats_resp = port_read_beats;
    look.phase = value[6:4];
  endtask

  bit stopped_in_grouping = 0;

  // polls STATUS from the doorbell until the job has left its last phase, or
  // until the grouping phase has certainly lasted longer than stop_after cycles
  task automatic watch_phases(int gap, longint unsigned progress_every,
                              longint unsigned stop_after = 0);
    phase_look_t previous, current;
    bit started = 0;
    longint unsigned next_report = cycle + progress_every;
    foreach (look_seen[p]) look_seen[p] = 0;
    previous = '{default: 0};
    previous.issue = cycle;
    previous.resp = cycle;
    previous.beats_issue = port_read_beats;
    previous.beats_resp = port_read_beats;
    forever begin
      look_phase(current);
      if (current.phase != PHASE_IDLE) started = 1;
      if (!look_seen[current.phase]) begin
        look_seen[current.phase] = 1;
        look_first[current.phase] = current;
        look_before[current.phase] = previous;
      end
      if (previous.phase != current.phase) begin
        look_after[previous.phase] = current;
        $display("cycle %0d: phase %0d", current.resp, current.phase);
      end
      look_last[current.phase] = current;
      previous = current;
      if (started && current.phase == PHASE_IDLE) break;
      if (stop_after != 0 && current.phase == PHASE_GROUP &&
          current.issue > look_first[PHASE_GROUP].resp + stop_after) begin
        stopped_in_grouping = 1;
        break;
      end
      // the counters show only finished jobs, so progress is the iteration and the port's beats
      if (cycle >= next_report) begin
        logic [31:0] iteration;
        reg_read(REG_ITERATION, iteration);
        $display("cycle %0d: phase %0d, iteration %0d, %0d read beats at the port", cycle,
                 current.phase, iteration, port_read_beats);
        next_report += progress_every;
      end
      wait_cycles(gap);
    end
  endtask

  // a phase's cycles and read beats lie between the looks inside it and the looks around it
  task automatic phase_bounds(int phase, output longint unsigned cycles_low,
                              output longint unsigned cycles_high,
                              output longint unsigned beats_low,
                              output longint unsigned beats_high);
    phase_look_t first = look_first[phase];
    phase_look_t last = look_last[phase];
    phase_look_t preceding = look_before[phase];
    phase_look_t following = look_after[phase];
    check(look_seen[phase] && following.issue > last.issue,
          $sformatf("phase %0d was never seen begin and end in STATUS", phase));
    cycles_low = (last.issue > first.resp) ? last.issue - first.resp : 0;
    cycles_high = following.resp - preceding.issue;
    beats_low = (last.beats_issue > first.beats_resp) ? last.beats_issue - first.beats_resp : 0;
    beats_high = following.beats_resp - preceding.beats_issue;
  endtask

  function automatic bit in_range(longint unsigned value, longint unsigned low,
                                longint unsigned high);
    return value >= low && value <= high;
  endfunction

  // ball radius from the model: the median over samples of the K-th nearest distance
  task automatic choose_radius(inout job_t job, input bit report = 0);
    int unsigned median_count, short_rows;
    void'(tb_ref_ingest_dram(job.input_addr, job.n, job.format, job.scale, job.ox, job.oy, job.oz));
    check(ref_fps(job.start, job.m) == 0, "the model refuses the job's start and M");
    void'(ref_knn(job.k));
    job.radius2 = ref_knn_median_dist2();
    if (!report) return;
    ref_ball_count_stats(job.radius2, job.k, median_count, short_rows);
    $display("ball radius: r2 %0d, the median distance to neighbour %0d", job.radius2, job.k);
    $display("  median %0d points within r2, %0d of %0d samples have fewer than %0d", median_count,
             short_rows, job.m, job.k);
  endtask

  // grouping throughput on the street scene
  task automatic test_group_perf();
    job_t job;
    cpl_t cpl;
    int serial;
    int unsigned perf[16];
    longint unsigned sample_low, sample_high, sample_beats_low, sample_beats_high;
    longint unsigned group_low, group_high, group_beats_low, group_beats_high;
    longint unsigned front, grouping, port_low, port_high, elapsed;
    longint unsigned group_limit = plus_int("group_limit", 0);

    u_dram.full_speed();
    program_rings(4, 4);
    job = default_job(0);
    load_scene(job, SCENE_STREET, plus_int("n", 120000), plus_int("scene_seed", 1), FMT_FP32);
    apply_split(job, plus_int("split", 773));
    job.start = plus_int("start", 0);
    job.m = plus_int("m", 30000);
    job.k = plus_int("k", 32);
    job.mode = mode_code(plus_string("mode", "knn"));
    job.tag = 32'h6A00_0000 + job.mode;
    check(job.mode == MODE_BALL || job.mode == MODE_KNN, "the run needs a grouping mode");
    if (job.mode == MODE_BALL) choose_radius(job, 1);
    $display("job: n=%0d m=%0d k=%0d mode=%0d split=%0d/%0d/%0d r2=%0d", job.n, job.m, job.k,
             job.mode, job.sx, job.sy, job.sz, job.radius2);

    u_dram.set_probe(0, job.page_coord_addr, job.page_coord_addr + 128 * 16384);
    u_dram.set_probe(1, job.page_dist_addr, job.page_dist_addr + 64 * 16384);
    u_dram.clear_counters();
    serial = job_serial;
    submit(job);
    watch_phases(plus_int("poll", 32), plus_int("progress", 1_000_000),
                 plus_int("stop_at_limit", 0) ? group_limit : 0);

    // a run cut short proves the miss but leaves the tables unchecked
    if (stopped_in_grouping) begin
      fail($sformatf("target missed: grouping still running %0d cycles after STATUS first showed it, limit %0d",
                     cycle - look_first[PHASE_GROUP].resp, group_limit));
      $display("stopped at cycle %0d: sampling shown from %0d to %0d, grouping from %0d", cycle,
               look_first[PHASE_SAMPLE].resp, look_after[PHASE_SAMPLE].resp,
               look_first[PHASE_GROUP].resp);
      return;
    end

    wait_record(cpl);
    elapsed = record_cycle - doorbell_cycle;
    read_perf(perf);
    check_job(job, serial, cpl);

    // sampling ends where the grouping figure begins
    phase_bounds(PHASE_SAMPLE, sample_low, sample_high, sample_beats_low, sample_beats_high);
    phase_bounds(PHASE_GROUP, group_low, group_high, group_beats_low, group_beats_high);
    front = longint'(perf[PERF_CYC_BUILD]) + perf[PERF_CYC_SAMPLE];
    check(cpl.cycles > front, $sformatf("record cycle count %0d is not above build and sampling, %0d",
                                        cpl.cycles, front));
    grouping = (cpl.cycles > front) ? cpl.cycles - front : 0;
    port_low = record_cycle - look_after[PHASE_SAMPLE].resp;
    port_high = record_cycle - look_last[PHASE_SAMPLE].issue;

    $display("grouping performance, %0d points to %0d samples, K = %0d, %s:", job.n, job.m, job.k,
             (job.mode == MODE_BALL) ? "ball query" : "kNN");
    $display("  cycles, doorbell to record response: %0d (record %0d, job counter %0d)", elapsed,
             cpl.cycles, perf[PERF_CYC_JOB]);
    $display("  phase counters: build %0d, sampling %0d, grouping %0d, completion %0d",
             perf[PERF_CYC_BUILD], perf[PERF_CYC_SAMPLE], perf[PERF_CYC_GROUP], perf[PERF_CYC_DONE]);
    $display("  sampling cycles %0d, STATUS shows %0d to %0d", perf[PERF_CYC_SAMPLE], sample_low,
             sample_high);
    $display("  grouping cycles, end of sampling to record: %0d, limit %0d", grouping, group_limit);
    $display("  same at the ports, end of sampling to record response: %0d to %0d", port_low,
             port_high);
    $display("  grouping phase counter %0d, STATUS shows %0d to %0d", perf[PERF_CYC_GROUP], group_low,
             group_high);
    $display("  cycles per query: %0.1f", real'(grouping) / real'(job.m));
    $display("  bytes read in grouping: counter %0d, port %0d to %0d, %0.1f per query",
             perf[PERF_RD_GROUP], 32 * group_beats_low, 32 * group_beats_high,
             real'(perf[PERF_RD_GROUP]) / real'(job.m));
    $display("  bytes read in sampling: counter %0d, port %0d to %0d", perf[PERF_RD_SAMPLE],
             32 * sample_beats_low, 32 * sample_beats_high);
    $display("  bytes written in grouping %0d, group table %0d", perf[PERF_WR_GROUP],
             4 * longint'(job.m) * job.k);
    $display("  page region bytes read over the job %0d, cache hits %0d, misses %0d",
             u_dram.probe_read_bytes[0] + u_dram.probe_read_bytes[1], perf[PERF_HITS],
             perf[PERF_MISSES]);
    $display("  most read bursts outstanding %0d", u_dram.max_reads_open);

    check(perf[PERF_ITERATIONS] == job.m - 1, $sformatf("iteration counter %0d, expected %0d",
                                                          perf[PERF_ITERATIONS], job.m - 1));
    check(longint'(perf[PERF_CYC_JOB]) <= elapsed && longint'(cpl.cycles) <= elapsed,
          $sformatf("cycle counters %0d and %0d exceed the %0d cycles seen at the ports",
                    perf[PERF_CYC_JOB], cpl.cycles, elapsed));
    check(in_range(perf[PERF_CYC_SAMPLE], sample_low, sample_high),
          $sformatf("sampling counter %0d outside the %0d to %0d cycles STATUS showed",
                    perf[PERF_CYC_SAMPLE], sample_low, sample_high));
    check(in_range(perf[PERF_CYC_GROUP], group_low, group_high),
          $sformatf("grouping counter %0d outside the %0d to %0d cycles STATUS showed",
                    perf[PERF_CYC_GROUP], group_low, group_high));
    check(grouping <= port_high,
          $sformatf("grouping figure %0d exceeds the %0d cycles seen at the ports", grouping,
                    port_high));
    check(in_range(perf[PERF_RD_SAMPLE], 32 * sample_beats_low, 32 * sample_beats_high),
          $sformatf("sampling read counter %0d outside the %0d to %0d bytes read at the port",
                    perf[PERF_RD_SAMPLE], 32 * sample_beats_low, 32 * sample_beats_high));
    check(in_range(perf[PERF_RD_GROUP], 32 * group_beats_low, 32 * group_beats_high),
          $sformatf("grouping read counter %0d outside the %0d to %0d bytes read at the port",
                    perf[PERF_RD_GROUP], 32 * group_beats_low, 32 * group_beats_high));
    if (group_limit != 0)
      check(grouping <= group_limit, $sformatf("target missed: %0d grouping cycles, limit %0d",
                                               grouping, group_limit));
  endtask

  // top-level grouping jobs with several queries in flight

  // an M below zero counts on from the distinct points, so that M can exceed them
  task automatic make_group_job(inout job_t job, input int slot, input int kind, input int n,
                                input int m, input int split, input int mode, input int k);
    job = default_job(slot);
    load_scene(job, kind, n, $urandom, $urandom_range(1));
    apply_split(job, split);
    pick_start(job);
    job.m = (m > 0) ? m : ref_distinct_count() - m;
    if (job.m > ref_admitted_count()) job.m = ref_admitted_count();
    job.mode = mode;
    job.k = k;
    job.tag = $urandom;
    if (mode == MODE_BALL) choose_radius(job);
    $display("job %0d: %s n=%0d m=%0d split=%0d/%0d/%0d format=%0d start=%0d mode=%0d k=%0d r2=%0d",
             slot, scene_label(kind), job.n, job.m, job.sx, job.sy, job.sz, job.format,
             job.start, job.mode, job.k, job.radius2);
  endtask

  function automatic string scene_label(int kind);
    case (kind)
      SCENE_STREET: return "street";
      SCENE_ONE_CUBE: return "one_cube";
      SCENE_DUPLICATES: return "duplicates";
      SCENE_UNIFORM: return "uniform";
      default: return "other";
    endcase
  endfunction

  task automatic run_group_job(inout job_t job);
    longint unsigned started = cycle;
    run_job(job);
    $display("job tag %h: %0d cycles at the ports", job.tag, cycle - started);
  endtask

  // every point in one cube, both modes
  task automatic test_group_one_cube();
    job_t job;
    apply_traffic();
    program_rings(8, 8);
    make_group_job(job, 0, SCENE_ONE_CUBE, 1500, 120, 665, MODE_BALL, 32);
    run_group_job(job);
    make_group_job(job, 1, SCENE_ONE_CUBE, 1500, 120, 881, MODE_KNN, 32);
    run_group_job(job);
  endtask

  // a sparse frame, so that a kNN query walks many rings
  task automatic test_group_sparse_knn();
    job_t job;
    apply_traffic();
    program_rings(8, 8);
    make_group_job(job, 0, SCENE_UNIFORM, 1200, 48, 773, MODE_KNN, 32);
    run_group_job(job);
    make_group_job(job, 1, SCENE_UNIFORM, 600, 32, 665, MODE_KNN, 64);
    run_group_job(job);
  endtask

  // K above the distinct count, and M above it as well
  task automatic test_group_dup_k_above();
    job_t job;
    apply_traffic();
    program_rings(8, 8);
    make_group_job(job, 0, SCENE_DUPLICATES, 720, -7, 773, MODE_KNN, 64);
    run_group_job(job);
    make_group_job(job, 1, SCENE_DUPLICATES, 720, -7, 881, MODE_BALL, 64);
    run_group_job(job);
    make_group_job(job, 2, SCENE_DUPLICATES, 960, 40, 665, MODE_BALL, 63);
    job.radius2 = 32'hFFFF_FFFF;
    $display("job 2: r2 of all ones");
    run_group_job(job);
  endtask

  // false when the job ends before it shows the phase
  task automatic wait_phase(job_t job, int phase, output bit reached);
    phase_look_t look;
    wait_job_running(job.tag);
    reached = 0;
    forever begin
      look_phase(look);
      if (look.phase == phase) begin
        reached = 1;
        return;
      end
      if (look.phase == PHASE_IDLE) return;
      wait_cycles(16);
    end
  endtask

  task automatic expect_no_record(int cycles);
    logic [31:0] prod;
    wait_cycles(cycles);
    reg_read(REG_CRING_PROD, prod);
    check(prod[15:0] == cring_cons, "a second record followed the job");
  endtask

  // abort in the grouping phase, then an exact grouping job
  task automatic test_group_abort();
    apply_traffic();
    program_rings(8, 8);
    for (int round = 0; round < 2; round++) begin
      job_t job, next;
      cpl_t cpl;
      int serial;
      bit reached;
      phase_look_t look;
      make_group_job(job, 2 * round, SCENE_STREET, 2500, 200, round ? 665 : 773,
                     round ? MODE_KNN : MODE_BALL, 32);
      serial = job_serial;
      submit(job);
      wait_phase(job, PHASE_GROUP, reached);
      check(reached, "the job never showed the grouping phase");
      wait_cycles($urandom_range(100, 3000));
      look_phase(look);
      reg_write(REG_ABORT, 1);
      $display("abort %0d written at cycle %0d in phase %0d", round, cycle, look.phase);
      check(look.phase == PHASE_GROUP, $sformatf("phase %0d just before the abort", look.phase));
      wait_record(cpl);
      if (cpl.status < 0) return;
      check_job(job, serial, cpl, STS_ABORTED);
      expect_no_record(2000);
      expect_idle_status();
      make_group_job(next, 2 * round + 1, SCENE_STREET, 2000, 100, 773,
                     round ? MODE_BALL : MODE_KNN, 24 + 8 * round);
      run_group_job(next);
    end
  endtask

  // a cache fill fails in the grouping phase, then an exact grouping job
  task automatic test_group_fill_error();
    logic [31:0] info, addr_lo, addr_hi;
    apply_traffic();
    program_rings(8, 8);
    for (int round = 0; round < 2; round++) begin
      job_t job, next;
      cpl_t cpl;
      int serial;
      bit reached;
      int resp = round ? RESP_DECERR : RESP_SLVERR;
      make_group_job(job, 2 * round, SCENE_STREET, 2500, 200, round ? 881 : 773,
                     round ? MODE_BALL : MODE_KNN, 32);
      serial = job_serial;
      submit(job);
      wait_phase(job, PHASE_GROUP, reached);
      check(reached, "the job never showed the grouping phase");
      u_dram.first_error_valid = 0;
      u_dram.add_error(job.page_coord_addr, job.page_coord_addr + 128 * 16384 - 1, 0, 1, 0, CL_FILL,
                       resp, 1);
      $display("fill error %0d armed at cycle %0d", round, cycle);
      wait_record(cpl);
      if (cpl.status < 0) return;
      check(u_dram.first_error_valid && u_dram.first_error_client == CL_FILL,
            "no error response reached a cache fill");
      check_job(job, serial, cpl, STS_BUS, CL_FILL);
      reg_read(REG_BUSERR_INFO, info);
      reg_read(REG_BUSERR_ADDR_LO, addr_lo);
      reg_read(REG_BUSERR_ADDR_HI, addr_hi);
      check(info[0] && info[3:1] == CL_FILL && info[5:4] == resp,
            $sformatf("BUSERR_INFO %h, expected client %0d response %0d", info, CL_FILL, resp));
      check({addr_hi[7:0], addr_lo} == u_dram.first_error_addr[39:0],
            $sformatf("BUSERR_ADDR %h, the failing burst starts at %h", {addr_hi[7:0], addr_lo},
                      u_dram.first_error_addr));
      expect_no_record(2000);
      u_dram.clear_errors();
      make_group_job(next, 2 * round + 1, SCENE_STREET, 2000, 60, 665,
                     round ? MODE_KNN : MODE_BALL, 32);
      run_group_job(next);
      reg_read(REG_BUSERR_INFO, info);
      check(!info[0], $sformatf("BUSERR_INFO %h still valid after a clean job", info));
    end
  endtask

  task automatic run_group_test(string name, output bit found);
    found = 1;
    case (name)
      "group_perf": test_group_perf();
      "group_one_cube": test_group_one_cube();
      "group_sparse_knn": test_group_sparse_knn();
      "group_dup_k_above": test_group_dup_k_above();
      "group_abort": test_group_abort();
      "group_fill_error": test_group_fill_error();
      default: found = 0;
    endcase
  endtask
