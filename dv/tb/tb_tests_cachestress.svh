  // page cache traffic: fills, dirty evictions and flushes under long stalls

  localparam longint unsigned STRESS_WAIT_LIMIT = 3_000_000;
  localparam int STRESS_REPORTS = 4;

  // port figures of the page cache, kept by a process that the test starts
  longint unsigned stress_fills = 0;
  longint unsigned stress_writebacks = 0;
  longint unsigned stress_writebacks_under_fill = 0;
  longint unsigned stress_fill_beats_under_writeback = 0;
  longint unsigned stress_aimed_r = 0;
  longint unsigned stress_aimed_b = 0;
  longint unsigned stress_writebacks_b_stalled = 0;
  int stress_stray = 0;
  longint unsigned stress_dist_low[$];
  longint unsigned stress_dist_high[$];

  // while armed, a write-back starts a stall of R and of B unless one is running
  localparam int STRESS_R_SHORTEST = 200;
  localparam int STRESS_R_LONGEST = 1500;
  localparam int STRESS_B_SHORTEST = 300;
  localparam int STRESS_B_LONGEST = 2500;
  bit stress_armed = 0;

  function automatic int stress_client(logic [ID_BITS-1:0] id);
    return int'(id >> (ID_BITS - 3));
  endfunction

  // sampled at the falling edge, where the handshakes of the next rising edge are already set up
  task automatic stress_watch();
    forever begin
      @(negedge clk);
      if (rst_n !== 1'b1) continue;
      if (m_axi_arvalid === 1'b1 && m_axi_arready === 1'b1 && stress_client(m_axi_arid) == CL_FILL)
        stress_fills++;
      if (m_axi_rvalid === 1'b1 && m_axi_rready === 1'b1 && stress_client(m_axi_rid) == CL_FILL &&
          port_writes_open[CL_WRITEBACK] > 0)
        stress_fill_beats_under_writeback++;
      if (m_axi_awvalid === 1'b1 && m_axi_awready === 1'b1 &&
          stress_client(m_axi_awid) == CL_WRITEBACK) begin
        longint unsigned addr = longint'(m_axi_awaddr);
        bit known = 0;
        stress_writebacks++;
        if (port_reads_open[CL_FILL] > 0) stress_writebacks_under_fill++;
        if (u_dram.stalled(MPORT_B)) stress_writebacks_b_stalled++;
        foreach (stress_dist_low[i])
          if (addr >= stress_dist_low[i] && addr < stress_dist_high[i]) known = 1;
        if (!known) begin
          stress_stray++;
          if (stress_stray <= STRESS_REPORTS)
            fail($sformatf("write-back at %h outside the page distance regions of the jobs", addr));
        end
        if (stress_armed) begin
          if (!u_dram.stalled(MPORT_R)) begin
            u_dram.stall_left[MPORT_R] = $urandom_range(STRESS_R_LONGEST, STRESS_R_SHORTEST);
            stress_aimed_r++;
          end
          if (!u_dram.stalled(MPORT_B)) begin
            u_dram.stall_left[MPORT_B] = $urandom_range(STRESS_B_LONGEST, STRESS_B_SHORTEST);
            stress_aimed_b++;
          end
        end
      end
    end
  endtask

  task automatic stress_begin();
    mport_begin();
    stress_dist_low.delete();
    stress_dist_high.delete();
    fork
      stress_watch();
    join_none
  endtask

  // street job on many small cubes, so that its pages outnumber the cache lines many times
  task automatic stress_job(output job_t job, input int slot, input int n, input int m,
                            input int split, input int mode, input int k);
    int unsigned cubes, pages;
    make_group_job(job, slot, SCENE_STREET, n, m, split, mode, k);
    job.tag = 32'h5CA0_0000 + slot;
    void'(tb_ref_layout(job.sx, job.sy, job.sz, cubes, pages));
    $display("job tag %h: %0d cubes and %0d pages for 64 cache lines", job.tag, cubes, pages);
    check(pages >= 3 * 64, $sformatf("job tag %h has only %0d pages", job.tag, pages));
  endtask

  function automatic void stress_watch_region(job_t job);
    stress_dist_low.push_back(job.page_dist_addr);
    stress_dist_high.push_back(job.page_dist_addr + PAGE_DIST_BYTES);
  endfunction

  // polls ITERATION until the job is the oldest running one and has at most the given iterations left
  task automatic stress_near_end(job_t job, int left, int gap);
    logic [31:0] tag, value;
    longint unsigned start = cycle;
    do begin
      wait_cycles(gap);
      reg_read(REG_JOB_TAG, tag);
      reg_read(REG_ITERATION, value);
    end while ((tag != job.tag || value + left < job.m) && cycle - start < STRESS_WAIT_LIMIT);
    check(tag == job.tag && value + left >= job.m,
          $sformatf("job tag %h: JOB_TAG %h and ITERATION %0d after %0d cycles", job.tag, tag, value,
                    cycle - start));
  endtask

  // every distance record in the page distance region against the model after c centers
  task automatic stress_check_distances(job_t job, int c, string label);
    int unsigned cubes, pages;
    bit seen[int];
    int found = 0;
    int bad = 0;
    void'(tb_ref_ingest_dram(job.input_addr, job.n, job.format, job.scale, job.ox, job.oy, job.oz));
    void'(tb_ref_layout(job.sx, job.sy, job.sz, cubes, pages));
    void'(ref_fps(job.start, job.m));
    ref_biased_prepare(c);
    for (int page = 0; page < int'(pages); page++) begin
      for (int slot = 0; slot < 16; slot++) begin
        logic [63:0] word = dram_read64(job.page_coord_addr + 128 * longint'(page) + 8 * slot);
        int unsigned index = word[57:41];
        int unsigned distance;
        // slots beyond a tail page's fill hold no point of this job
        if (word[63:58] != 0 || index >= job.n || !ref_admitted(index) || seen.exists(index) ||
            word[14:0] != ref_coord(index, 0) || word[29:15] != ref_coord(index, 1) ||
            word[40:30] != ref_coord(index, 2))
          continue;
        seen[index] = 1;
        found++;
        distance = dram_read32(job.page_dist_addr + 64 * longint'(page) + 4 * slot);
        if (distance != ref_biased(index)) begin
          bad++;
          if (bad <= mismatch_limit)
            fail($sformatf("%s: D of point %0d (page %0d slot %0d) is %h, model %h", label, index,
                           page, slot, distance, ref_biased(index)));
        end
      end
    end
    check(found == int'(ref_admitted_count()),
          $sformatf("%s: %0d of %0d admitted points found in the first %0d pages", label, found,
                    ref_admitted_count(), pages));
    check(bad == 0, $sformatf("%s: %0d of %0d distance records differ from the model", label, bad,
                              found));
    $display("%s: %0d distance records in %0d pages equal the model after %0d centers", label, found,
             pages, c);
  endtask

  // the checkpoint at the last iteration flushes the dirty lines, with R and B stalled over it
  task automatic stress_flush(job_t job, int next_checkpoint, string label);
    longint unsigned r_stall, b_stall, aimed_r, aimed_b, flush_from, flush_stalled, armed_at;
    longint unsigned flush, stalled;
    int open_writebacks, open_fills;
    stress_near_end(job, 8, 200);
    stress_near_end(job, 2, 10);
    r_stall = u_dram.stall_cycles[MPORT_R];
    b_stall = u_dram.stall_cycles[MPORT_B];
    aimed_r = stress_aimed_r;
    aimed_b = stress_aimed_b;
    armed_at = cycle;
    stress_armed = 1;
    stress_near_end(job, 1, 4);
    flush_from = stress_writebacks;
    flush_stalled = stress_writebacks_b_stalled;
    open_fills = port_reads_open[CL_FILL];
    wait_paused(job.m - 1, STRESS_WAIT_LIMIT);
    stress_armed = 0;
    open_writebacks = port_writes_open[CL_WRITEBACK];
    flush = stress_writebacks - flush_from;
    stalled = stress_writebacks_b_stalled - flush_stalled;
    $display("%s: armed at cycle %0d, paused at %0d, %0d R and %0d B stalls started, %0d R and %0d B stall cycles, %0d fills open at the last iteration, %0d write-backs after it, %0d of them under a B stall",
             label, armed_at, cycle, stress_aimed_r - aimed_r, stress_aimed_b - aimed_b,
             u_dram.stall_cycles[MPORT_R] - r_stall, u_dram.stall_cycles[MPORT_B] - b_stall,
             open_fills, flush, stalled);
    check(flush > 0 && stalled > 0 && stress_aimed_r > aimed_r,
          $sformatf("%s: the stalls missed the write-backs of the flush", label));
    // only the sample slot writes back, so a write-back still open was issued before the pause
    check(open_writebacks == 0,
          $sformatf("%s: paused with %0d write-backs unanswered", label, open_writebacks));
    stress_check_distances(job, job.m - 1, label);
    reg_write(REG_CHECKPOINT, next_checkpoint);
    reg_write(REG_RESUME, 1);
  endtask

  task automatic stress_record(job_t job, int serial, longint unsigned rung, string label);
    cpl_t cpl;
    wait_record(cpl);
    if (cpl.status < 0) return;
    check(cpl.tag == job.tag, $sformatf("%s: record has tag %h, expected %h", label, cpl.tag,
                                        job.tag));
    check(cpl.cycles > 0 && longint'(cpl.cycles) <= cycle - rung,
          $sformatf("%s: record counts %0d cycles, %0d passed since the doorbell", label, cpl.cycles,
                    cycle - rung));
    check_job(job, serial, cpl);
  endtask

  // the monitors of the memory port and of two jobs in flight saw the whole run
  task automatic stress_monitors_on(int records, int since_reset);
    check(u_dram.check_protocol, "the memory model's protocol checks were switched off");
    check(port_records == longint'(records),
          $sformatf("the memory port monitor saw %0d records of %0d", port_records, records));
    check(flight_records == since_reset,
          $sformatf("the monitor of two jobs in flight saw %0d records of %0d", flight_records,
                    since_reset));
    check(u_dram.protocol_errors == 0 && port_errors == 0,
          $sformatf("%0d protocol errors in the memory model and %0d at the port",
                    u_dram.protocol_errors, port_errors));
  endtask

  function automatic void stress_report(string label);
    $display("%s: %0d fills, %0d write-backs, %0d of them issued with a fill open, %0d fill beats taken with a write-back open, %0d page distance reads slowed",
             label, stress_fills, stress_writebacks, stress_writebacks_under_fill,
             stress_fill_beats_under_writeback, u_dram.slow_read_bursts[0] + u_dram.slow_read_bursts[1]);
  endfunction

  // two cache-heavy jobs, each flushed at a checkpoint at its last iteration
  task automatic test_cachestress();
    int extra = plus_int("slow_extra", 150);
    bit share = plus_int("share", 0) != 0;
    bit late = plus_int("late", 0) != 0;
    job_t first, second;
    int first_serial, second_serial;
    longint unsigned first_rung, second_rung;
    flight_job_t early, behind;
    stress_begin();
    stress_job(first, 0, plus_int("n", 1200), plus_int("m", 70), plus_int("split", 881),
               plus_int("mode", MODE_FPS), plus_int("k", 16));
    stress_job(second, 1, plus_int("n2", 900), plus_int("m2", 40), plus_int("split2", 773),
               plus_int("mode2", MODE_FPS), plus_int("k2", 8));
    // the second job reuses the first one's scratch, so the region rule holds it until that record
    if (share) begin
      second.page_coord_addr = first.page_coord_addr;
      second.page_dist_addr = first.page_dist_addr;
    end
    stress_watch_region(first);
    stress_watch_region(second);
    u_dram.set_slow_range(0, first.page_dist_addr, PAGE_DIST_BYTES, extra);
    if (!share) u_dram.set_slow_range(1, second.page_dist_addr, PAGE_DIST_BYTES, extra);

    reg_write(REG_CHECKPOINT, 32'h8000_0000 | (first.m - 1));
    first_serial = job_serial;
    post_desc(first);
    if (late) begin
      ring_doorbell();
      first_rung = doorbell_cycle;
      stress_near_end(first, 8, 200);
    end
    second_serial = job_serial;
    post_desc(second);
    ring_doorbell();
    second_rung = doorbell_cycle;
    if (!late) first_rung = doorbell_cycle;
    $display("second job rung at cycle %0d", second_rung);

    stress_flush(first, 32'h8000_0000 | (second.m - 1), "first job");
    stress_record(first, first_serial, first_rung, "first job");
    stress_flush(second, 0, "second job");
    stress_record(second, second_serial, second_rung, "second job");

    early = logged(first);
    behind = logged(second);
    $display("second job: first input read at %0d, first record response at %0d, held %0d",
             behind.first_input_read, early.record_b, behind.held);
    if (share)
      check(behind.held && behind.first_request > early.record_b,
            "the second job was not held by the region rule until the first record");
    else
      check(behind.first_input_read != 0 && behind.first_input_read < early.record_aw,
            "the second job read no input before the first record");
    check(u_dram.slow_read_bursts[0] > 0, "no page distance read was slowed");
    check(stress_writebacks_under_fill > 0 && stress_fill_beats_under_writeback > 0,
          "write-backs and fills never crossed");
    stress_report("cache stress");
    mport_report();
    stress_monitors_on(2, 2);
    expect_idle_status();
  endtask

  // reset while write-backs wait for their responses, among evictions and in a flush
  task automatic test_cachestress_reset();
    int records = 0;
    stress_begin();
    for (int round = 0; round < 2; round++) begin
      job_t job, behind;
      bit flush = round == 1;
      logic [31:0] value;
      longint unsigned requests;
      int guard = 0;
      string label = flush ? "reset in the flush of the last iteration" : "reset among evictions";
      program_rings(8, 8);
      stress_job(job, 2 * round, plus_int("n", 1000), plus_int("m", 40), 881, MODE_FPS, 16);
      stress_watch_region(job);
      reg_write(REG_CHECKPOINT, flush ? 32'h8000_0000 | (job.m - 1) : 0);
      post_desc(job);
      if (flush) begin
        make_group_job(behind, 2 * round + 1, SCENE_STREET, 600, 12, 773, MODE_KNN, 8);
        stress_watch_region(behind);
        post_desc(behind);
      end
      ring_doorbell();

      // the write-backs issued next wait for their responses
      if (flush) begin
        longint unsigned flush_from;
        stress_near_end(job, 2, 10);
        stress_armed = 1;
        stress_near_end(job, 1, 4);
        flush_from = stress_writebacks;
        while (guard++ < 20_000 && (stress_writebacks == flush_from ||
                                    port_writes_open[CL_WRITEBACK] == 0))
          @(negedge clk);
      end else begin
        stress_near_end(job, job.m - 3, 100);
        u_dram.stall_left[MPORT_B] = 20_000;
        while (guard++ < 20_000 && (port_writes_open[CL_WRITEBACK] < 2 ||
                                    port_reads_open[CL_FILL] == 0))
          @(negedge clk);
      end
      wait_cycles($urandom_range(20));
      reg_read(REG_STATUS, value);
      $display("%s: cycle %0d, STATUS %h, %0d write-backs, %0d fills and %0d input reads open",
               label, cycle, value, port_writes_open[CL_WRITEBACK], port_reads_open[CL_FILL],
               port_reads_open[CL_INGEST]);
      check(port_writes_open[CL_WRITEBACK] > 0 && (flush || port_reads_open[CL_FILL] > 0),
            $sformatf("%s: the write-backs were answered before the reset", label));
      check(value[ST_ACTIVE] && !value[ST_PAUSED], $sformatf("%s: STATUS %h before the reset", label,
                                                            value));
      apply_reset(2 + $urandom_range(8));
      stress_armed = 0;
      u_dram.clear_stalls();
      u_dram.full_speed();
      requests = request_count;

      // the ports after the release, then an idle block
      if (flush) begin
        first_write(1 + $urandom_range(SLAVE_CLOSED_EDGES - 1), REG_CRING_BASE_LO, 32'h0004_1A20,
                    label);
        reg_expect(REG_CRING_BASE_LO, 32'h0004_1A20, {label, ": CRING_BASE_LO written first"});
        reg_write(REG_CRING_BASE_LO, 0);
      end else begin
        first_read(1 + $urandom_range(SLAVE_CLOSED_EDGES - 1), REG_ID, value, label);
        check(value == ID_VALUE, $sformatf("%s: ID reads %h first", label, value));
      end
      expect_reset_state(label);
      check(irq === 1'b0, {label, ": interrupt high after the reset"});
      check(qacceptn === 1'b1 && qdeny === 1'b0, {label, ": Q-Channel not in run after the reset"});
      wait_cycles(500);
      check(qactive === 1'b0, {label, ": QACTIVE high with nothing to do after the reset"});
      check(request_count == requests,
            $sformatf("%s: %0d memory requests after the reset with no doorbell", label,
                      request_count - requests));

      // the same job on the scratch whose write-backs were cut off
      mport_traffic();
      program_rings(8, 8);
      job.tag = job.tag ^ 32'h0000_0100;
      $display("%s: exact job at cycle %0d", label, cycle);
      run_job(job);
      records++;
      check(flight_records == 1,
            $sformatf("%s: %0d records seen since the reset, expected one", label, flight_records));
    end
    stress_report("cache stress reset");
    stress_monitors_on(records, 1);
    expect_idle_status();
  endtask

  task automatic run_cachestress_test(string name, output bit found);
    found = 1;
    case (name)
      "cachestress": test_cachestress();
      "cachestress_reset": test_cachestress_reset();
      default: found = 0;
    endcase
  endtask
