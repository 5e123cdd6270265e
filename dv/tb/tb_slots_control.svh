  // aborts, resets, quiescence requests, pauses and halts with two jobs in flight

  function automatic string slot_phase_name(int phase);
    case (phase)
      SLOT_PHASE_CLEAR: return "clear";
      SLOT_PHASE_BUILD: return "build";
      SLOT_PHASE_SAMPLE: return "sampling";
      SLOT_PHASE_GROUP: return "grouping";
      SLOT_PHASE_FINISH: return "finish";
      SLOT_PHASE_DRAIN: return "drain";
      SLOT_PHASE_WAIT: return "wait";
      default: return "idle";
    endcase
  endfunction

  // a clean pair of jobs in flight after each round
  task automatic slot_exact_pair(string label);
    job_t first, second;
    int first_index, second_index;
    u_dram.clear_errors();
    slot_traffic(1, 1);
    reg_write(REG_CHECKPOINT, 0);
    slot_job(first, 400, 8, MODE_KNN, 4);
    slot_job(second, 300, 6);
    slot_post(first, {label, ": exact job"}, first_index);
    slot_post(second, {label, ": exact job in the build slot"}, second_index);
    ring_doorbell();
    slot_next_record(first_index);
    slot_next_record(second_index);
  endtask

  // abort with the build slot in build_phase and the sample slot in sample_phase; the sample
  // slot's clear shows as the build code in STATUS bits 6:4
  task automatic slot_abort_pair(int build_phase, int sample_phase);
    job_t first, second;
    int first_index, second_index;
    bit reached;
    logic [31:0] value;
    string label = $sformatf("abort with the build slot in %s and the sample slot in %s",
                             slot_phase_name(build_phase),
                             (sample_phase == SLOT_PHASE_BUILD) ? "clear" : slot_phase_name(sample_phase));
    $display("%s at cycle %0d", label, cycle);

    // the sample slot's clear is short, so the next job's fetch is sped up to reach it
    u_dram.latency = (sample_phase == SLOT_PHASE_BUILD) ? 10 : 100;
    slot_job(first, 1000, 40, MODE_BALL, 16);
    if (build_phase == SLOT_PHASE_WAIT) slot_job(second, 64, 8);
    else slot_job(second, 6000, 10, MODE_FPS, 16, FMT_INT16);
    slot_post(first, {label, ": sample-slot job"}, first_index, STS_ABORTED, -1,
              (sample_phase == SLOT_PHASE_FINISH) ? SLOT_MODEL : SLOT_NONE);
    if (sample_phase == SLOT_PHASE_BUILD) begin
      slot_post(second, {label, ": build-slot job"}, second_index, STS_ABORTED);
      ring_doorbell();
    end else begin
      ring_doorbell();
      slot_post(second, {label, ": build-slot job"}, second_index, STS_ABORTED);
      if (sample_phase == SLOT_PHASE_FINISH) begin
        slot_wait_phases(-1, SLOT_PHASE_GROUP, 0, 2_000_000, reached, value);
        if (build_phase == SLOT_PHASE_WAIT) begin
          ring_doorbell();
          slot_wait_phases(SLOT_PHASE_WAIT, SLOT_PHASE_GROUP, 1, 400_000, reached, value);
        end
        // the finish phase waits on write responses, so slow ones hold it open
        slot_traffic(4000, 4000);
        slot_wait_phases(-1, SLOT_PHASE_FINISH, 0, 2_000_000, reached, value);
        if (build_phase != SLOT_PHASE_WAIT) ring_doorbell();
      end else begin
        slot_wait_phases(-1, sample_phase, 0, 2_000_000, reached, value);
        ring_doorbell();
      end
    end

    slot_wait_phases(build_phase, sample_phase, 1, 400_000, reached, value);
    check(reached, $sformatf("%s: the pair of phases was never seen (STATUS %h)", label, value));
    if (reached) begin
      reg_write(REG_ABORT, 1);
      $display("%s: abort written at cycle %0d, STATUS %h before it", label, cycle, value);
    end else begin
      // without the abort both jobs run to their own end
      slot_ledger[first_index].expected = SLOT_MODEL;
      slot_ledger[second_index].expected = SLOT_MODEL;
      slot_ledger[first_index].alternative = SLOT_NONE;
    end
    slot_next_record(first_index);
    slot_traffic(1, 1);
    slot_next_record(second_index);
    u_dram.latency = 100;
    expect_no_record(1000);
    slot_exact_pair(label);
  endtask

  // an abort passes over a job held by the region rule, and keeps a fault that came first
  task automatic slot_abort_special(string name);
    job_t first, second;
    int first_index, second_index;
    bit reached;
    logic [31:0] value;
    string label = {"abort with ", name};
    $display("%s at cycle %0d", label, cycle);
    slot_job(first, 1000, 30, MODE_BALL, 16);
    slot_job(second, 500, 8);
    slot_post(first, {label, ": sample-slot job"}, first_index, STS_ABORTED);
    if (name == "region_wait") begin
      // the page distance region starts in the sample list of the running job
      second.page_dist_addr = first.sample_addr & ~longint'(40'hFFF);
      slot_post(second, {label, ": held job"}, second_index);
    end else begin
      u_dram.add_error(second.input_addr + slot_input_bytes(second) / 2,
                       second.input_addr + slot_input_bytes(second) - 1, 0, 1, 0, CL_INGEST,
                       RESP_DECERR, 1);
      slot_post(second, {label, ": failed job"}, second_index, STS_BUS, CL_INGEST);
    end
    ring_doorbell();
    slot_wait_phases(SLOT_PHASE_WAIT, SLOT_PHASE_SAMPLE, 1, 2_000_000, reached, value);
    check(reached, $sformatf("%s: the build slot never waited while the other job sampled", label));
    if (name == "region_wait") begin
      check(value[ST_REGION_WAIT], $sformatf("%s: STATUS %h without the region wait", label,
                                                  value));
      check(slot_job_requests(second_index) == 0,
            $sformatf("%s: %0d requests of the held job", label, slot_job_requests(second_index)));
    end else begin
      check(!value[ST_REGION_WAIT] && slot_ledger[second_index].err_valid,
            $sformatf("%s: STATUS %h, error seen %0d", label, value,
                      slot_ledger[second_index].err_valid));
    end
    reg_write(REG_ABORT, 1);
    slot_next_record(first_index);
    slot_next_record(second_index);
    if (name == "region_wait")
      check(slot_ledger[second_index].first_request[CL_INGEST] >
            slot_ledger[first_index].record_cycle,
            $sformatf("%s: the held job read its input at %0d, before the earlier record at %0d",
                      label, slot_ledger[second_index].first_request[CL_INGEST],
                      slot_ledger[first_index].record_cycle));
    expect_no_record(1000);
    u_dram.clear_errors();
    slot_exact_pair(label);
  endtask

  task automatic test_slot_abort_pairs();
    int build_phases[] = '{SLOT_PHASE_CLEAR, SLOT_PHASE_BUILD, SLOT_PHASE_WAIT};
    int sample_phases[] = '{SLOT_PHASE_BUILD, SLOT_PHASE_SAMPLE, SLOT_PHASE_GROUP,
                            SLOT_PHASE_FINISH};
    string sample_names[] = '{"clear", "sampling", "grouping", "finish"};
    int ran = 0;
    slot_begin();
    foreach (sample_phases[s])
      foreach (build_phases[b]) begin
        string name = $sformatf("%s_%s", slot_phase_name(build_phases[b]), sample_names[s]);
        if (!slot_case_on(name)) continue;
        // a job enters the build slot only after the handoff that starts the sample slot's clear, and
        // its own bitmap clear outlasts that clear, so it cannot build or wait during it
        if (sample_phases[s] == SLOT_PHASE_BUILD && build_phases[b] != SLOT_PHASE_CLEAR) begin
          $display("%s: unreachable pair, not run", name);
          continue;
        end
        slot_abort_pair(build_phases[b], sample_phases[s]);
        ran++;
      end
    if (slot_case_on("region_wait")) begin
      slot_abort_special("region_wait");
      ran++;
    end
    if (slot_case_on("fault_first")) begin
      slot_abort_special("fault_first");
      ran++;
    end
    check(ran > 0, "no abort case selected");
    expect_idle_status();
  endtask

  // reset in the middle of an overlap
  task automatic slot_reset_point(int point);
    job_t first, second;
    int first_index, second_index;
    bit reached;
    logic [31:0] value;
    longint unsigned requests;
    string names[] = '{"sampling and building", "sampling and waiting", "grouping and building",
                       "paused and building", "sampling and region wait",
                       "record response and waiting"};
    string label = {"reset while ", names[point]};
    $display("%s at cycle %0d", label, cycle);
    if (point == 2) slot_job(first, 1000, 40, MODE_BALL, 16);
    else slot_job(first, 1000, (point == 5) ? 20 : 60);
    if (point == 1 || point == 5) slot_job(second, 200, 10);
    else slot_job(second, 16000, 6, MODE_FPS, 16, FMT_INT16);
    if (point == 4) second.page_coord_addr = first.coord_addr & ~longint'(40'hFFF);
    reg_write(REG_CHECKPOINT, (point == 3) ? 32'h8000_0000 | 3 : 0);
    slot_post(first, {label, ": first job"}, first_index);
    if (point == 2) begin
      ring_doorbell();
      slot_wait_phases(-1, SLOT_PHASE_GROUP, 0, 2_000_000, reached, value);
      slot_post(second, {label, ": second job"}, second_index);
      ring_doorbell();
    end else begin
      slot_post(second, {label, ": second job"}, second_index);
      ring_doorbell();
    end
    case (point)
      0, 2: slot_wait_phases(SLOT_PHASE_BUILD, (point == 2) ? SLOT_PHASE_GROUP : SLOT_PHASE_SAMPLE,
                             1, 2_000_000, reached, value);
      1: slot_wait_phases(SLOT_PHASE_WAIT, SLOT_PHASE_SAMPLE, 1, 2_000_000, reached, value);
      3: begin
        wait_paused(3, timeout_cycles);
        reg_read(REG_STATUS, value);
        reached = value[ST_PAUSED] && value[ST_BUILD_BUSY] &&
                  slot_build_phase(value) inside {SLOT_PHASE_CLEAR, SLOT_PHASE_BUILD};
      end
      4: begin
        slot_wait_phases(SLOT_PHASE_WAIT, SLOT_PHASE_SAMPLE, 1, 2_000_000, reached, value);
        reached = reached && value[ST_REGION_WAIT];
      end
      // the record's address has gone out and its response is held back
      default: begin
        longint unsigned record_aw;
        int guard = 0;
        slot_wait_phases(SLOT_PHASE_WAIT, SLOT_PHASE_SAMPLE, 1, 2_000_000, reached, value);
        // slow write responses stretch every iteration, so they start only near the last one
        while (reached && guard++ < 100_000) begin
          slot_yield();
          reg_read(REG_ITERATION, value);
          if (value >= first.m - 3) break;
        end
        guard = 0;
        slot_traffic(5000, 5000);
        if (reached) slot_wait_phases(SLOT_PHASE_WAIT, SLOT_PHASE_FINISH, 1, 2_000_000, reached, value);
        record_aw = record_aw_count;
        while (reached && record_aw_count == record_aw && guard++ < 20000) @(posedge clk);
        reached = reached && record_aw_count != record_aw;
      end
    endcase
    check(reached, $sformatf("%s: the point was never reached (STATUS %h)", label, value));
    if (point != 5) wait_cycles($urandom_range(300));
    slot_wait_snapshots();
    reg_read(REG_STATUS, value);
    $display("%s: reset at cycle %0d, STATUS %h", label, cycle, value);
    check(value[ST_ACTIVE] && value[ST_BUILD_BUSY],
          $sformatf("%s: STATUS %h just before the reset", label, value));

    apply_reset(2 + $urandom_range(8));
    slot_abandon();
    slot_paused = 0;
    requests = request_count;
    u_dram.full_speed();
    u_dram.clear_errors();
    if (point % 2 == 0) begin
      first_write(1 + point / 2 % SLAVE_CLOSED_EDGES, REG_CRING_BASE_LO, 32'h0003_5A60, label);
      reg_expect(REG_CRING_BASE_LO, 32'h0003_5A60, {label, ": CRING_BASE_LO written in the first cycle"});
      reg_write(REG_CRING_BASE_LO, 0);
    end else begin
      first_read(1 + point / 2 % SLAVE_CLOSED_EDGES, REG_ID, value, label);
      check(value == ID_VALUE, $sformatf("%s: ID reads %h in the first cycle", label, value));
    end
    slot_expect_reset_state(label);
    check(irq === 1'b0, {label, ": interrupt high after reset"});
    check(qacceptn === 1'b1 && qdeny === 1'b0, {label, ": Q-Channel not in run after reset"});
    wait_cycles(500);
    check(request_count == requests,
          $sformatf("%s: %0d memory requests after the reset with no doorbell", label,
                    request_count - requests));
    slot_rings();
    slot_exact_pair({"after the ", label});
  endtask

  task automatic test_slot_reset_overlap();
    int points = 6;
    slot_begin();
    for (int point = 0; point < points; point++)
      if (slot_case_on($sformatf("%0d", point))) slot_reset_point(point);
    expect_idle_status();
  endtask

  // quiescence requests at random points of overlaps are denied
  task automatic test_slot_qchan();
    int denied = 0;
    int requests = 0;
    bit accepted;
    logic [31:0] value;
    slot_begin();
    for (int round = 0; round < 3; round++) begin
      job_t jobs[3];
      int indices[3];
      int base_records = u_dram.cpl_writes - cpl_writes_at_reset;
      string label = $sformatf("quiescence round %0d", round);
      slot_job(jobs[0], 800, 24, (round == 1) ? MODE_BALL : MODE_FPS, 16);
      slot_job(jobs[1], (round == 0) ? 4000 : 400, 10, MODE_FPS, 16, FMT_INT16);
      slot_job(jobs[2], 400, 8, MODE_KNN, 4);
      // the last round holds the second job under the region rule
      if (round == 2) jobs[1].input_addr = jobs[0].coord_addr;
      if (round == 2) begin
        jobs[1].format = FMT_INT16;
        jobs[1].n = jobs[0].m;
        jobs[1].m = 10;
        jobs[1].start = 0;
        jobs[1].ox = jobs[0].ox;
        jobs[1].oy = jobs[0].oy;
        jobs[1].oz = jobs[0].oz;
      end
      for (int j = 0; j < 3; j++) slot_post(jobs[j], $sformatf("%s job %0d", label, j), indices[j]);
      ring_doorbell();
      while (u_dram.cpl_writes - cpl_writes_at_reset < base_records + 3) begin
        bit busy_before, busy_after;
        wait_cycles($urandom_range(20, 1500));
        if (u_dram.cpl_writes - cpl_writes_at_reset >= base_records + 3) break;
        reg_read(REG_STATUS, value);
        busy_before = u_dram.cpl_writes - cpl_writes_at_reset < jobs_rung;
        u_qch.request(accepted);
        busy_after = u_dram.cpl_writes - cpl_writes_at_reset < jobs_rung;
        requests++;
        if (!accepted) denied++;
        if (busy_before && busy_after)
          check(!accepted, $sformatf("%s: quiescence accepted at cycle %0d with jobs in flight (STATUS %h)",
                                     label, cycle, value));
        if (accepted) u_qch.leave();
      end
      for (int j = 0; j < 3; j++) slot_next_record(indices[j]);
    end
    check(denied > 0, "no quiescence request was denied");
    $display("%0d quiescence requests, %0d denied", requests, denied);
    wait_cycles(100);
    slot_wait_snapshots();
    u_qch.request(accepted);
    check(accepted, "quiescence request denied with both slots empty");
    if (accepted) u_qch.leave();
    expect_idle_status();
  endtask

  // a debug page distance read fails while the sample slot's job is paused
  task automatic slot_debug_error(string label);
    logic [95:0] data;
    logic [31:0] status, prod, value;
    bit ok;
    reg_read(REG_CRING_PROD, prod);
    u_dram.add_error(0, '1, 0, 1, 0, CL_DESC, ($urandom_range(1)) ? RESP_SLVERR : RESP_DECERR, 1);
    dbg_read(DBG_DIST, 16 * $urandom_range(3) + $urandom_range(15), data, ok);
    reg_read(REG_DBG_STATUS, status);
    u_dram.clear_errors();
    check(!ok && status[3:0] == 4'b1000,
          $sformatf("%s: DBG_STATUS %h after a failed page distance read", label, status));
    wait_cycles(200);
    reg_expect(REG_CRING_PROD, prod, {label, ": CRING_PROD after the failed debug read"});
    reg_read(REG_STATUS, value);
    check(value[ST_ACTIVE] && value[ST_PAUSED] && value[ST_SAMPLE_BUSY],
          $sformatf("%s: STATUS %h after the failed debug read", label, value));
    dbg_expect(DBG_LEVEL0, 0, data);
  endtask

  // waits for the build slot's job to finish its build while the other job stays paused
  task automatic slot_wait_built(string label);
    logic [31:0] value;
    bit reached;
    slot_wait_phases(SLOT_PHASE_WAIT, -1, 1, 1_000_000, reached, value);
    check(reached && value[ST_PAUSED],
          $sformatf("%s: the build did not finish during the pause (STATUS %h)", label, value));
  endtask

  task automatic test_slot_checkpoint();
    job_t first, second, third;
    int first_index, second_index, third_index;
    logic [31:0] value;
    slot_begin();

    // paused while the next job builds; the window shows the paused job's bank
    slot_job(first, 500, 12);
    slot_job(second, 16000, 1, MODE_FPS, 16, FMT_INT16);
    reg_write(REG_CHECKPOINT, 32'h8000_0000 | 3);
    slot_post(first, "paused job", first_index);
    slot_post(second, "job building during the pause", second_index);
    ring_doorbell();
    wait_paused(3, timeout_cycles);
    slot_paused = 1;
    reg_read(REG_STATUS, value);
    check(value[ST_BUILD_BUSY] && value[ST_SAMPLE_BUSY] &&
          slot_build_phase(value) inside {SLOT_PHASE_CLEAR, SLOT_PHASE_BUILD} &&
          slot_oldest_phase(value) == SLOT_PHASE_SAMPLE,
          $sformatf("STATUS %h at the pause with the next job building", value));
    reg_expect(REG_JOB_TAG, first.tag, "JOB_TAG at the pause");
    reg_expect(REG_BUILD_TAG, second.tag, "BUILD_TAG at the pause");
    check_invariants(first, 3);
    slot_debug_error("pause with a build");
    slot_wait_built("pause with a build");
    check_invariants(first, 3);
    reg_write(REG_CHECKPOINT, 0);
    slot_paused = 0;
    reg_write(REG_RESUME, 1);
    slot_next_record(first_index);
    slot_next_record(second_index);

    // both jobs pause in turn, each showing its own bank, with a third job building
    slot_job(first, 400, 10);
    slot_job(second, 300, 10);
    slot_job(third, 16000, 1, MODE_FPS, 16, FMT_INT16);
    reg_write(REG_CHECKPOINT, 32'h8000_0000 | 3);
    slot_post(first, "first paused job", first_index);
    slot_post(second, "second paused job", second_index);
    slot_post(third, "job building during the second pause", third_index);
    ring_doorbell();
    wait_paused(3, timeout_cycles);
    slot_paused = 1;
    reg_expect(REG_JOB_TAG, first.tag, "JOB_TAG at the first pause");
    slot_wait_built("first pause");
    check_invariants(first, 3);
    slot_paused = 0;
    reg_write(REG_RESUME, 1);
    begin
      int guard = 0;
      do begin
        wait_cycles(64);
        reg_read(REG_JOB_TAG, value);
        guard++;
      end while (value != second.tag && guard < 20000);
    end
    wait_paused(3, timeout_cycles);
    slot_paused = 1;
    reg_expect(REG_JOB_TAG, second.tag, "JOB_TAG at the second pause");
    reg_read(REG_STATUS, value);
    check(value[ST_BUILD_BUSY] && slot_build_phase(value) inside {SLOT_PHASE_CLEAR, SLOT_PHASE_BUILD},
          $sformatf("STATUS %h at the second pause, the third job should build", value));
    reg_expect(REG_BUILD_TAG, third.tag, "BUILD_TAG at the second pause");
    check_invariants(second, 3);
    slot_debug_error("second pause");
    reg_write(REG_CHECKPOINT, 0);
    slot_paused = 0;
    reg_write(REG_RESUME, 1);
    slot_next_record(first_index);
    slot_next_record(second_index);
    slot_next_record(third_index);
    expect_idle_status();
  endtask

  // a record write fails while the next job holds the build slot
  task automatic slot_cpl_error_case(string name);
    job_t first, second;
    int first_index, second_index;
    int resp = (name == "building" || name == "region") ? RESP_SLVERR : RESP_DECERR;
    longint unsigned slot_addr = cring_base + 32 * longint'(cring_cons);
    longint unsigned halt_requests, resume_cycle;
    logic [31:0] value, dring_cons;
    bit reached;
    string label = {"failed record with the build slot ", name};
    $display("%s at cycle %0d", label, cycle);
    u_dram.clear_errors();
    slot_job(first, 800, (name == "building") ? 20 : 16);
    if (name == "building") slot_job(second, 16000, 1, MODE_FPS, 16, FMT_INT16);
    else slot_job(second, 400, 8, MODE_BALL, 4);
    dram_fill(slot_addr, 32, POISON);
    u_dram.add_error(slot_addr, slot_addr + 31, 0, 0, 1, CL_OUT, resp, 1);
    slot_post(first, {label, ": job of the failed record"}, first_index);
    if (name == "region") begin
      second.page_dist_addr = first.sample_addr & ~longint'(40'hFFF);
      slot_post(second, {label, ": held job"}, second_index);
    end else if (name == "failed") begin
      u_dram.add_error(second.input_addr, second.input_addr + slot_input_bytes(second) - 1, 0, 1, 0,
                       CL_INGEST, RESP_SLVERR, 1);
      slot_post(second, {label, ": failed job"}, second_index, STS_BUS, CL_INGEST);
    end else begin
      slot_post(second, {label, ": second job"}, second_index);
    end
    ring_doorbell();

    if (name != "building") begin
      slot_wait_phases(SLOT_PHASE_WAIT, SLOT_PHASE_SAMPLE, 1, 2_000_000, reached, value);
      check(reached, $sformatf("%s: the second job never waited in the build slot", label));
    end
    wait_halted();
    slot_check_failed_record(first_index, resp);
    reg_read(REG_IRQ_STATUS, value);
    check(value[IRQ_CPL_ERR], $sformatf("%s: IRQ_STATUS %h lacks the record error bit", label, value));
    if (name == "building")
      check(slot_ledger[second_index].first_request[CL_INGEST] != 0 &&
            slot_ledger[second_index].first_request[CL_INGEST] < slot_ledger[first_index].record_cycle,
            $sformatf("%s: the second job had not begun its build before the failed record", label));

    // the build slot's job is stopped or keeps waiting, with every burst answered; responses
    // taken during the record's hold come late, so the check waits past it
    slot_wait_snapshots();
    wait_cycles(SLOT_HOLD_CYCLES + 500);
    check(u_dram.reads_open() == 0 && u_dram.writes_outstanding() == 0,
          $sformatf("%s: %0d reads and %0d writes open with the queue halted", label,
                    u_dram.reads_open(), u_dram.writes_outstanding()));
    halt_requests = slot_job_requests(second_index);
    reg_read(REG_DRING_CONS, dring_cons);
    wait_cycles(3000);
    check(slot_job_requests(second_index) == halt_requests,
          $sformatf("%s: %0d requests of the second job while the queue is halted", label,
                    slot_job_requests(second_index) - halt_requests));
    reg_expect(REG_DRING_CONS, dring_cons, {label, ": DRING_CONS while halted"});
    reg_read(REG_STATUS, value);
    check(value[ST_HALTED] && value[ST_BUILD_BUSY] && !value[ST_SAMPLE_BUSY] &&
          slot_build_phase(value) == SLOT_PHASE_WAIT &&
          value[ST_REGION_WAIT] == (name == "region"),
          $sformatf("%s: STATUS %h while halted", label, value));
    reg_expect(REG_BUILD_TAG, second.tag, {label, ": BUILD_TAG while halted"});
    reg_expect(REG_CRING_PROD, cring_cons, {label, ": CRING_PROD after the failed record"});

    // resume: a stopped build starts again from its descriptor, the others continue
    if (name == "building") begin
      slot_ledger[second_index].restarted = 1;
      slot_watched_ingest.delete();
      slot_watched = second_index;
    end
    resume_cycle = cycle;
    reg_write(REG_IRQ_STATUS, 32'h2);
    slot_next_record(second_index);
    slot_watched = -1;
    check(slot_ledger[second_index].record_addr == slot_addr,
          $sformatf("%s: the next record went to %h, the failed record's slot is %h", label,
                    slot_ledger[second_index].record_addr, slot_addr));
    case (name)
      "building":
      check(slot_watched_ingest.size() > 0 && slot_watched_ingest[0] == (second.input_addr & ~longint'(31)),
            $sformatf("%s: the first input read after the resume is at %h, the input starts at %h",
                      label, (slot_watched_ingest.size() > 0) ? slot_watched_ingest[0] : 0,
                      second.input_addr));
      "waiting", "failed":
      check(slot_ledger[second_index].last_request[CL_INGEST] < resume_cycle &&
            slot_ledger[second_index].last_request[CL_BUILD] < resume_cycle,
            $sformatf("%s: the second job read or built again after the resume", label));
      default:
      check(slot_ledger[second_index].first_request[CL_INGEST] > resume_cycle,
            $sformatf("%s: the held job read its input at %0d, before the resume at %0d", label,
                      slot_ledger[second_index].first_request[CL_INGEST], resume_cycle));
    endcase
    reg_read(REG_STATUS, value);
    check(!value[ST_HALTED], $sformatf("%s: STATUS %h still halted", label, value));
    u_dram.clear_errors();
  endtask

  task automatic test_slot_cpl_error();
    string names[] = '{"building", "waiting", "region", "failed"};
    slot_begin();
    foreach (names[i]) if (slot_case_on(names[i])) slot_cpl_error_case(names[i]);
    slot_exact_pair("after the failed records");
    expect_idle_status();
  endtask
