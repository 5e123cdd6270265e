  // faults of one slot while the other slot runs

  // polls STATUS until the build slot and the oldest job show the phases (-1 for any)
  task automatic slot_wait_phases(int build_phase, int oldest_phase, bit both_held,
                                  longint unsigned limit, output bit reached,
                                  output logic [31:0] value);
    longint unsigned start = cycle;
    reached = 0;
    while (cycle - start < limit) begin
      slot_yield();
      reg_read(REG_STATUS, value);
      if ((build_phase < 0 || slot_build_phase(value) == build_phase) &&
          (oldest_phase < 0 || slot_oldest_phase(value) == oldest_phase) &&
          (!both_held || (value[ST_BUILD_BUSY] && value[ST_SAMPLE_BUSY]))) begin
        reached = 1;
        return;
      end
    end
  endtask

  task automatic slot_wait_requests(int index, int client, longint unsigned limit);
    longint unsigned start = cycle;
    while (slot_ledger[index].first_request[client] == 0 && cycle - start < limit) @(posedge clk);
    check(slot_ledger[index].first_request[client] != 0,
          $sformatf("%s: no client %0d request within %0d cycles", slot_ledger[index].label, client,
                    limit));
  endtask

  function automatic longint unsigned slot_job_requests(int index);
    longint unsigned total = 0;
    for (int client = 1; client < 8; client++) total += slot_ledger[index].requests[client];
    return total;
  endfunction

  // a job in the build slot fails while the earlier job samples
  task automatic slot_build_case(string name);
    job_t first, failing, next;
    int first_index, failing_index, next_index;
    int expected = SLOT_MODEL;
    int client = -1;
    bit early = 0;
    bit model_knows = 1;
    int resp = RESP_SLVERR;
    bit reached;
    logic [31:0] value;
    string label = {"build-slot fault ", name};
    $display("%s at cycle %0d", label, cycle);
    u_dram.clear_errors();

    // the overflow job reads about 8,500 points before it fails, and the earlier job outlasts that
    if (name == "cube_overflow") slot_job(first, 2000, 50);
    else slot_job(first, 800, 24);
    if (name == "cube_overflow") begin
      slot_overflow_job(failing);
      expected = STS_CUBE_OVF;
    end else if (name == "dropped_start") begin
      slot_job(failing, 600, 10, MODE_FPS, 16, FMT_FP32, SCENE_DROPS);
      failing.start = 0;
      while (ref_admitted(failing.start)) failing.start++;
      expected = STS_NOT_ENOUGH;
    end else if (name == "few_points") begin
      slot_job(failing, 600, 10, MODE_FPS, 16, FMT_FP32, SCENE_DROPS);
      failing.m = ref_admitted_count() + 1;
      expected = STS_NOT_ENOUGH;
    end else begin
      slot_job(failing, 600, 20);
    end
    slot_job(next, 300, 8, MODE_KNN, 4);

    case (name)
      "desc_error": begin
        failing.mode = 3;
        expected = STS_DESC;
        early = 1;
      end
      // the page coordinate region would end 1 MiB above the address space
      "desc_region": begin
        failing.page_coord_addr = 40'hFF_FFF0_0000;
        expected = STS_DESC;
        early = 1;
        model_knows = 0;
      end
      "fetch_error": begin
        expected = STS_BUS;
        client = CL_DESC;
        early = 1;
        model_knows = 0;
      end
      "ingest_slverr", "ingest_decerr": begin
        resp = (name == "ingest_slverr") ? RESP_SLVERR : RESP_DECERR;
        expected = STS_BUS;
        client = CL_INGEST;
        model_knows = 0;
        u_dram.add_error(failing.input_addr + slot_input_bytes(failing) / 3,
                         failing.input_addr + slot_input_bytes(failing) - 1, 0, 1, 0, CL_INGEST,
                         resp, 1);
      end
      "build_slverr", "build_decerr": begin
        resp = (name == "build_slverr") ? RESP_SLVERR : RESP_DECERR;
        expected = STS_BUS;
        client = CL_BUILD;
        model_knows = 0;
        u_dram.add_error(failing.page_coord_addr, failing.page_dist_addr + 64 * PAGES - 1, 0, 0, 1,
                         CL_BUILD, resp, 1);
      end
      "cube_overflow", "dropped_start", "few_points": ;
      default: fail($sformatf("unknown build-slot case %s", name));
    endcase

    slot_post(first, {label, ": earlier job"}, first_index);
    if (name == "fetch_error") slot_arm_fetch_error(resp);
    slot_post(failing, {label, ": failing job"}, failing_index, expected, client, SLOT_NONE, early);
    slot_post(next, {label, ": next job"}, next_index);
    if (model_knows)
      check(expected_status(failing, slot_ledger[failing_index].serial) == expected,
            $sformatf("%s: the model gives status %0d, the case needs %0d", label,
                      expected_status(failing, slot_ledger[failing_index].serial), expected));
    ring_doorbell();

    // the failed job waits in the build slot while the earlier one samples
    slot_wait_phases(SLOT_PHASE_WAIT, SLOT_PHASE_SAMPLE, 1, 2_000_000, reached, value);
    check(reached, $sformatf("%s: the failed job was never seen waiting in the build slot while the earlier job sampled",
                             label));
    if (reached) begin
      check(!value[ST_REGION_WAIT] && value[ST_ACTIVE],
            $sformatf("%s: STATUS %h with disjoint jobs", label, value));
      reg_expect(REG_JOB_TAG, first.tag, {label, ": JOB_TAG while both slots hold jobs"});
      reg_expect(REG_BUILD_TAG, (name == "fetch_error") ? 0 : failing.tag,
                 {label, ": BUILD_TAG while the failed job waits"});
    end

    slot_next_record(first_index);
    slot_next_record(failing_index);
    slot_next_record(next_index);

    // the fault came while the earlier job was in flight, and its record followed
    begin
      slot_entry_t earlier = slot_ledger[first_index];
      slot_entry_t failed = slot_ledger[failing_index];
      check(failed.fetched && failed.fetch_cycle < earlier.record_cycle,
            $sformatf("%s: the failing job was fetched at %0d, after the earlier record at %0d",
                      label, failed.fetch_cycle, earlier.record_cycle));
      check(failed.record_cycle > earlier.record_cycle,
            $sformatf("%s: the failed job's record came first", label));
      if (client == CL_INGEST || client == CL_BUILD)
        check(failed.err_valid && failed.err_cycle < earlier.record_cycle,
              $sformatf("%s: the error response at %0d came after the earlier record at %0d", label,
                        failed.err_cycle, earlier.record_cycle));
      if (early)
        check(slot_job_requests(failing_index) == 0,
              $sformatf("%s: %0d memory requests of a job that failed its fetch or check", label,
                        slot_job_requests(failing_index)));
      else
        check(failed.last_request[CL_INGEST] != 0 &&
              failed.last_request[CL_INGEST] < earlier.record_cycle,
              $sformatf("%s: the failed job read its input until %0d, the earlier record came at %0d",
                        label, failed.last_request[CL_INGEST], earlier.record_cycle));
      $display("%s: earlier record at %0d, failed record at %0d, %0d cycles later", label,
               earlier.record_cycle, failed.record_cycle, failed.record_cycle - earlier.record_cycle);
    end
    if (name == "fetch_error") begin
      reg_read(REG_IRQ_STATUS, value);
      check(value[IRQ_DESC_ERR], $sformatf("%s: IRQ_STATUS %h lacks the fetch error bit", label,
                                           value));
      reg_write(REG_IRQ_STATUS, 32'h8);
    end
    u_dram.clear_errors();
  endtask

  task automatic test_slot_build_faults();
    string names[] = '{"desc_error", "desc_region", "fetch_error", "ingest_slverr",
                       "ingest_decerr", "build_slverr", "build_decerr", "cube_overflow",
                       "dropped_start", "few_points"};
    int ran = 0;
    slot_begin();
    foreach (names[i]) begin
      if (!slot_case_on(names[i])) continue;
      slot_build_case(names[i]);
      ran++;
    end
    check(ran > 0, "no build-slot case selected");
    expect_idle_status();
  endtask

  // a job in the sample slot fails while the next job builds
  task automatic slot_sample_case(int client, int resp);
    job_t first, second;
    int first_index, second_index;
    string label = $sformatf("sample-slot fault on client %0d, response %0d", client, resp);
    $display("%s at cycle %0d", label, cycle);
    u_dram.clear_errors();
    // a short sample list closes its output streams and starts grouping while the build runs
    if (client == CL_READBACK) slot_job(first, 1000, 8, MODE_BALL, 8);
    else slot_job(first, 1000, (client == CL_OUT) ? 10 : 100);
    // only the build of the second job matters here, so it takes a single sample
    slot_job(second, 16000, 1, MODE_FPS, 16, FMT_INT16);
    slot_post(first, {label, ": failing job"}, first_index, STS_BUS, client);
    slot_post(second, {label, ": building job"}, second_index);
    ring_doorbell();

    // armed once the next job's build has begun
    slot_wait_requests(second_index, CL_INGEST, 400_000);
    case (client)
      CL_FILL:
      u_dram.add_error(first.page_coord_addr, first.page_dist_addr + 64 * PAGES - 1, 0, 1, 0,
                       CL_FILL, resp, 1);
      CL_WRITEBACK:
      u_dram.add_error(first.page_coord_addr, first.page_dist_addr + 64 * PAGES - 1, 0, 0, 1,
                       CL_WRITEBACK, resp, 1);
      CL_OUT:
      u_dram.add_error(first.sample_addr, first.coord_addr + 8 * longint'(first.m) - 1, 0, 0, 1,
                       CL_OUT, resp, 1);
      CL_READBACK:
      u_dram.add_error(first.coord_addr, first.coord_addr + 8 * longint'(first.m) - 1, 0, 1, 0,
                       CL_READBACK, resp, 1);
      default: fail($sformatf("no sample-slot case for client %0d", client));
    endcase

    slot_next_record(first_index);
    slot_next_record(second_index);

    // the build went on across the fault
    begin
      slot_entry_t failed = slot_ledger[first_index];
      slot_entry_t building = slot_ledger[second_index];
      longint unsigned last_build = (building.last_request[CL_INGEST] > building.last_request[CL_BUILD]) ?
          building.last_request[CL_INGEST] : building.last_request[CL_BUILD];
      check(failed.err_valid && failed.err_client == client && failed.err_resp == resp,
            $sformatf("%s: the first error of the failing job went to client %0d with response %0d",
                      label, failed.err_client, failed.err_resp));
      check(building.first_request[CL_INGEST] != 0 &&
            building.first_request[CL_INGEST] < failed.err_cycle && last_build > failed.err_cycle,
            $sformatf("%s: the next job built from %0d to %0d, the fault came at %0d", label,
                      building.first_request[CL_INGEST], last_build, failed.err_cycle));
      $display("%s: error at %0d, build traffic of the next job from %0d to %0d", label,
               failed.err_cycle, building.first_request[CL_INGEST], last_build);
    end
    u_dram.clear_errors();
  endtask

  task automatic test_slot_sample_faults();
    string names[] = '{"fill_slverr", "fill_decerr", "writeback_slverr", "writeback_decerr",
                       "output_slverr", "output_decerr", "readback_slverr", "readback_decerr"};
    int clients[] = '{CL_FILL, CL_FILL, CL_WRITEBACK, CL_WRITEBACK, CL_OUT, CL_OUT,
                      CL_READBACK, CL_READBACK};
    int ran = 0;
    slot_begin();
    foreach (names[i]) begin
      if (!slot_case_on(names[i])) continue;
      slot_sample_case(clients[i], (i % 2) ? RESP_DECERR : RESP_SLVERR);
      ran++;
    end
    check(ran > 0, "no sample-slot case selected");
    expect_idle_status();
  endtask

  function automatic bit slot_input_pending(job_t job);
    longint unsigned last_beat = (job.input_addr + slot_input_bytes(job) - 1) & ~longint'(31);
    return slot_watched_reach < last_beat;
  endfunction

  // bus errors in both slots within a few cycles of each other
  task automatic slot_both_case(int round);
    job_t first, second, next;
    int first_index, second_index, next_index;
    int sample_client = (round == 2) ? CL_READBACK : CL_FILL;
    int build_client = (round == 1) ? CL_BUILD : CL_INGEST;
    int sample_resp = (round == 1) ? RESP_DECERR : RESP_SLVERR;
    int build_resp = (round == 0) ? RESP_DECERR : RESP_SLVERR;
    longint unsigned gap;
    string label = $sformatf("faults in both slots, clients %0d and %0d", sample_client,
                             build_client);
    $display("%s at cycle %0d", label, cycle);
    u_dram.clear_errors();
    if (round == 2) slot_job(first, 1000, 2, MODE_BALL, 8);
    else slot_job(first, 1500, 100);
    slot_job(second, 16000, 6, MODE_FPS, 16, FMT_INT16);
    slot_job(next, 800, 30, MODE_BALL, 8);
    slot_post(first, {label, ": sample-slot job"}, first_index, STS_BUS, sample_client);
    slot_post(second, {label, ": build-slot job"}, second_index, STS_BUS, build_client);
    slot_post(next, {label, ": next job"}, next_index);
    slot_watched_ingest.delete();
    slot_watched_reach = 0;
    slot_watched = second_index;

    // The readback job pauses after its single iteration and resumes only once the build job has
    // begun its input reads. The 16,000 records take at least 16,000 cycles at one record per
    // cycle, while the resumed job only closes its sampling before the readback.
    if (round == 2) begin
      u_dram.add_error(first.coord_addr, first.coord_addr + 8 * longint'(first.m) - 1, 0, 1, 0,
                       CL_READBACK, sample_resp, 1);
      reg_write(REG_CHECKPOINT, 32'h8000_0000 | 1);
    end
    ring_doorbell();

    // both rules are armed in one cycle, so the next request of each client fails
    if (round == 2) begin
      wait_paused(1, timeout_cycles);
      reg_write(REG_CHECKPOINT, 0);
      slot_wait_requests(second_index, CL_INGEST, 400_000);
      reg_write(REG_RESUME, 1);
      slot_wait_requests(first_index, CL_READBACK, 1_000_000);
    end else begin
      slot_wait_requests(second_index, CL_INGEST, 400_000);
      slot_wait_requests(first_index, CL_FILL, 400_000);
      wait_cycles($urandom_range(200));
      u_dram.add_error(first.page_coord_addr, first.page_dist_addr + 64 * PAGES - 1, 0, 1, 0,
                       CL_FILL, sample_resp, 1);
    end
    if (build_client == CL_INGEST)
      u_dram.add_error(second.input_addr, second.input_addr + slot_input_bytes(second) - 1, 0, 1,
                       0, CL_INGEST, build_resp, 1);
    else
      u_dram.add_error(second.page_coord_addr, second.page_dist_addr + 64 * PAGES - 1, 0, 0, 1,
                       CL_BUILD, build_resp, 1);

    // the build job must still have input to request when its rule is armed
    check(slot_ledger[second_index].first_request[CL_INGEST] != 0 && slot_input_pending(second),
          $sformatf("%s: cannot set up the faults, the build-slot job had requested its input up to %h of %h when the rules were armed at %0d",
                    label, slot_watched_reach, second.input_addr + slot_input_bytes(second), cycle));
    slot_watched = -1;

    slot_next_record(first_index);
    slot_next_record(second_index);
    slot_next_record(next_index);
    begin
      slot_entry_t sampled = slot_ledger[first_index];
      slot_entry_t built = slot_ledger[second_index];
      check(sampled.err_valid && built.err_valid,
            $sformatf("%s: error responses seen %0d and %0d", label, sampled.err_valid,
                      built.err_valid));
      gap = (sampled.err_cycle > built.err_cycle) ? sampled.err_cycle - built.err_cycle :
          built.err_cycle - sampled.err_cycle;
      check(gap <= 1000, $sformatf("%s: the two error responses came %0d cycles apart", label, gap));
      $display("%s: errors at %0d and %0d, %0d cycles apart", label, sampled.err_cycle,
               built.err_cycle, gap);
    end
    u_dram.clear_errors();
  endtask

  task automatic test_slot_both_faults();
    slot_begin();
    for (int round = 0; round < 3; round++) slot_both_case(round);
    expect_idle_status();
  endtask
