  // many memory clients at once under independent backpressure on every channel

  `include "tb_mport_monitor.svh"

  localparam longint unsigned MPORT_WAIT_LIMIT = 2_000_000;

  // channel numbers of the memory model's stalls
  localparam int MPORT_AR = 0;
  localparam int MPORT_AW = 1;
  localparam int MPORT_W = 2;
  localparam int MPORT_R = 3;
  localparam int MPORT_B = 4;

  // ready and valid of each channel, reordering and long stalls of the named channels
  task automatic mport_traffic();
    string stalls = plus_string("stall", "");
    string item = "";
    u_dram.ar_ready_pct = plus_int("ar_ready", 100);
    u_dram.aw_ready_pct = plus_int("aw_ready", 100);
    u_dram.w_ready_pct = plus_int("w_ready", 100);
    u_dram.r_valid_pct = plus_int("r_valid", 100);
    u_dram.b_valid_pct = plus_int("b_valid", 100);
    u_dram.reorder = plus_int("shuffle", 0) != 0;
    u_dram.interleave = plus_int("shuffle", 0) != 0;
    u_dram.b_delay_min = 1;
    u_dram.b_delay_max = plus_int("b_delay", 1);
    u_dram.clear_stalls();
    for (int i = 0; i <= stalls.len(); i++) begin
      if (i == stalls.len() || stalls[i] == ",") begin
        int channel = -1;
        case (item)
          "ar": channel = MPORT_AR;
          "aw": channel = MPORT_AW;
          "w": channel = MPORT_W;
          "r": channel = MPORT_R;
          "b": channel = MPORT_B;
          default: check(item.len() == 0, $sformatf("unknown channel %s in +stall", item));
        endcase
        if (channel >= 0)
          u_dram.set_stall(channel, plus_int("stall_permille", 1), plus_int("stall_min", 100),
                           plus_int("stall_max", 2000));
        item = "";
      end else begin
        item = {item, string'(stalls[i])};
      end
    end
    u_host.max_delay = plus_int("host_delay", 0);
    $display("traffic: ready ar %0d aw %0d w %0d, valid r %0d b %0d, b delay up to %0d, shuffle %0d, stalls '%s'",
             u_dram.ar_ready_pct, u_dram.aw_ready_pct, u_dram.w_ready_pct, u_dram.r_valid_pct,
             u_dram.b_valid_pct, u_dram.b_delay_max, u_dram.reorder, stalls);
  endtask

  task automatic mport_begin();
    mport_traffic();
    program_rings(16, 16);
    u_dram.clear_counters();
  endtask

  task automatic mport_report();
    $display("bursts per client, reads %0d %0d %0d %0d %0d %0d %0d, writes %0d %0d %0d %0d %0d %0d %0d",
             u_dram.read_bursts[0], u_dram.read_bursts[1], u_dram.read_bursts[2],
             u_dram.read_bursts[3], u_dram.read_bursts[4], u_dram.read_bursts[5],
             u_dram.read_bursts[6], u_dram.write_bursts[0], u_dram.write_bursts[1],
             u_dram.write_bursts[2], u_dram.write_bursts[3], u_dram.write_bursts[4],
             u_dram.write_bursts[5], u_dram.write_bursts[6]);
    $display("stall cycles ar %0d aw %0d w %0d r %0d b %0d, %0d interleaved beats, %0d reordered bursts, at most %0d reads and %0d writes open",
             u_dram.stall_cycles[0], u_dram.stall_cycles[1], u_dram.stall_cycles[2],
             u_dram.stall_cycles[3], u_dram.stall_cycles[4], u_dram.interleaved_beats,
             u_dram.reordered_bursts, u_dram.max_reads_open, u_dram.max_writes_open);
  endtask

  task automatic mport_job(output job_t job, input int slot, input int n, input int m,
                           input int mode, input int k);
    int splits[3] = '{773, 881, 665};
    make_group_job(job, slot, SCENE_STREET, n, m, splits[$urandom_range(2)], mode, k);
  endtask

  // waits until the job has read its input, so that its build runs
  task automatic mport_wait_build(job_t job, string label);
    longint unsigned start = cycle;
    while (logged(job).first_input_read == 0 && cycle - start < MPORT_WAIT_LIMIT) @(posedge clk);
    check(logged(job).first_input_read != 0,
          $sformatf("%s: job tag %h read no input within %0d cycles", label, job.tag,
                    MPORT_WAIT_LIMIT));
  endtask

  task automatic mport_expect_no_record(int cycles, string label);
    logic [31:0] prod;
    wait_cycles(cycles);
    reg_read(REG_CRING_PROD, prod);
    check(prod[15:0] == cring_cons, $sformatf("%s: a record followed the last job", label));
  endtask

  // grouping jobs read back their centers while the next job builds
  task automatic test_mport_stream();
    int sizes[6][4] = '{'{MODE_BALL, 600, 8, 16}, '{MODE_FPS, 6000, 16, 0},
                        '{MODE_KNN, 1500, 24, 16}, '{MODE_BALL, 2500, 32, 32},
                        '{MODE_KNN, 600, 8, 8}, '{MODE_FPS, 5000, 12, 0}};
    job_t jobs[$];
    int serials[$];
    int overlapped = 0;
    longint unsigned shared = 0;
    cpl_t cpl;
    mport_begin();
    for (int j = 0; j < 6; j++) begin
      job_t job;
      mport_job(job, j, sizes[j][1], sizes[j][2], sizes[j][0], sizes[j][3] > 0 ? sizes[j][3] : 16);
      job.tag = 32'h3A00_0000 + j;
      serials.push_back(job_serial);
      post_desc(job);
      jobs.push_back(job);
    end
    ring_doorbell();

    foreach (jobs[j]) begin
      wait_record(cpl);
      if (cpl.status < 0) return;
      check(cpl.tag == jobs[j].tag, $sformatf("record %0d has tag %h, expected %h", j, cpl.tag,
                                              jobs[j].tag));
      check_job(jobs[j], serials[j], cpl);
    end
    for (int j = 1; j < jobs.size(); j++) begin
      flight_job_t earlier = logged(jobs[j - 1]);
      flight_job_t later = logged(jobs[j]);
      if (later.first_input_read != 0 && later.first_input_read < earlier.record_aw) overlapped++;
      shared += later.shared_cycles;
    end
    mport_report();
    $display("stream: %0d of 5 builds under the previous job, %0d cycles with a readback and an input read open",
             overlapped, shared);
    check(overlapped >= 3, $sformatf("only %0d of 5 builds ran under the previous job", overlapped));
    check(shared > 0, "no readback was open together with an input read");
    for (int client = CL_DESC; client <= CL_READBACK; client++) begin
      longint unsigned bursts = port_read_client(client) ? u_dram.read_bursts[client] :
                                u_dram.write_bursts[client];
      check(bursts > 0, $sformatf("client %0d made no request", client));
    end
    expect_idle_status();
  endtask

  // debug reads of distance records in a pause while the next job builds
  task automatic test_mport_checkpoint_debug();
    job_t paused, building, last;
    int paused_serial, building_serial;
    int c = plus_int("checkpoint", 3 + $urandom_range(6));
    longint unsigned debug_before, ingest_before, build_before;
    cpl_t cpl;
    mport_begin();
    debug_slot_reads = plus_int("debug_reads", 200);
    mport_job(paused, 0, 1500, 30, MODE_KNN, 16);
    mport_job(building, 1, 10000, 8, MODE_FPS, 16);
    paused.tag = 32'h3B00_0000;
    building.tag = 32'h3B00_0001;
    reg_write(REG_CHECKPOINT, 32'h8000_0000 | c);
    paused_serial = job_serial;
    post_desc(paused);
    building_serial = job_serial;
    post_desc(building);
    ring_doorbell();
    wait_paused(c, MPORT_WAIT_LIMIT);
    mport_wait_build(building, "pause");
    debug_before = u_dram.read_bursts[CL_DESC];
    ingest_before = u_dram.read_bursts[CL_INGEST];
    build_before = u_dram.write_bursts[CL_BUILD];
    check_invariants(paused, c);
    $display("pause at %0d: %0d debug reads, %0d input reads and %0d build writes of the next job meanwhile",
             c, u_dram.read_bursts[CL_DESC] - debug_before,
             u_dram.read_bursts[CL_INGEST] - ingest_before,
             u_dram.write_bursts[CL_BUILD] - build_before);
    check(u_dram.read_bursts[CL_DESC] - debug_before >= debug_slot_reads,
          $sformatf("%0d memory reads of the debug window, expected at least %0d",
                    u_dram.read_bursts[CL_DESC] - debug_before, debug_slot_reads));
    check(u_dram.read_bursts[CL_INGEST] > ingest_before || u_dram.write_bursts[CL_BUILD] > build_before,
          "the next job made no request while the debug window was read");
    reg_write(REG_CHECKPOINT, 0);
    reg_write(REG_RESUME, 1);
    wait_record(cpl);
    if (cpl.status < 0) return;
    check_job(paused, paused_serial, cpl);
    wait_record(cpl);
    if (cpl.status < 0) return;
    check_job(building, building_serial, cpl);
    mport_job(last, 2, 800, 20, MODE_BALL, 16);
    run_job(last);
    mport_report();
    expect_idle_status();
  endtask

  // regions a client of the failing job addresses, as one range
  function automatic void mport_error_range(job_t job, int client, output longint unsigned low,
                                            output longint unsigned high);
    case (client)
      CL_INGEST: begin
        low = job.input_addr;
        high = job.input_addr + longint'(job.n) * (job.format == FMT_INT16 ? 8 : 16) + 31;
      end
      CL_BUILD, CL_FILL: begin
        low = job.page_coord_addr;
        high = job.page_dist_addr + 64 * longint'(hfps_pkg::MaxPages) - 1;
      end
      CL_WRITEBACK: begin
        low = job.page_dist_addr;
        high = job.page_dist_addr + 64 * longint'(hfps_pkg::MaxPages) - 1;
      end
      CL_READBACK: begin
        low = job.coord_addr;
        high = job.coord_addr + 8 * longint'(job.m) + 31;
      end
      default: begin
        low = job.sample_addr;
        high = job.group_addr + 4 * longint'(job.m) * job.k - 1;
      end
    endcase
  endfunction

  // one error response of a client of either job while both jobs move data
  task automatic test_mport_bus_error();
    int client = plus_int("client", CL_FILL);
    int resp = plus_int("resp", RESP_SLVERR);
    bit build_side = client inside {CL_INGEST, CL_BUILD};
    job_t sampling, building, failing;
    int sampling_serial, building_serial;
    longint unsigned low, high, armed;
    cpl_t cpl;
    mport_begin();
    if (client == CL_READBACK) mport_job(sampling, 0, 600, 8, MODE_BALL, 16);
    else if (client == CL_WRITEBACK) mport_job(sampling, 0, 4000, 60, MODE_FPS, 16);
    else mport_job(sampling, 0, 2000, 40, MODE_BALL, 16);
    mport_job(building, 1, 10000, 8, MODE_KNN, 8);
    sampling.tag = 32'h3C00_0000 + client;
    building.tag = 32'h3C10_0000 + client;
    failing = build_side ? building : sampling;
    mport_error_range(failing, client, low, high);
    sampling_serial = job_serial;
    post_desc(sampling);
    building_serial = job_serial;
    post_desc(building);
    ring_doorbell();
    mport_wait_build(building, "bus error");
    if (client inside {CL_INGEST, CL_BUILD, CL_FILL, CL_WRITEBACK})
      wait_cycles($urandom_range(plus_int("error_delay", 1500)));
    armed = cycle;
    u_dram.first_error_valid = 0;
    u_dram.add_error(low, high, armed, client != CL_BUILD && client != CL_WRITEBACK && client != CL_OUT,
                     client inside {CL_BUILD, CL_WRITEBACK, CL_OUT}, client, resp, 1);
    $display("client %0d error armed at cycle %0d for job tag %h, %h to %h", client, armed,
             failing.tag, low, high);
    wait_record(cpl);
    if (cpl.status < 0) return;
    $display("first error response at %h on client %0d", u_dram.first_error_addr,
             u_dram.first_error_client);
    if (build_side) check_job(sampling, sampling_serial, cpl);
    else check_job(sampling, sampling_serial, cpl, STS_BUS, client);
    wait_record(cpl);
    if (cpl.status < 0) return;
    if (build_side) check_job(building, building_serial, cpl, STS_BUS, client);
    else check_job(building, building_serial, cpl);
    u_dram.clear_errors();
    mport_expect_no_record(1000, "bus error");
    good_job(2, "after the bus error");
    mport_report();
    expect_idle_status();
  endtask

  // aborts with two jobs moving data, each followed by an exact job
  task automatic test_mport_abort();
    int rounds = plus_int("rounds", 3);
    for (int round = 0; round < rounds; round++) begin
      job_t sampling, building;
      int sampling_serial, building_serial;
      logic [31:0] value, status;
      cpl_t cpl;
      if (round == 0) mport_begin();
      mport_job(sampling, 3 * round, 1500, 40, (round % 2) ? MODE_BALL : MODE_KNN, 16);
      mport_job(building, 3 * round + 1, 8000, 16, MODE_FPS, 16);
      sampling.tag = 32'h3D00_0000 + round;
      building.tag = 32'h3D10_0000 + round;
      sampling_serial = job_serial;
      post_desc(sampling);
      building_serial = job_serial;
      post_desc(building);
      ring_doorbell();
      mport_wait_build(building, "abort");

      // odd rounds abort once the earlier job has sampled a few points
      if (round % 2) begin
        int guard = 0;
        do begin
          reg_read(REG_ITERATION, value);
          guard++;
        end while (value < 3 && guard < 100000);
      end else begin
        wait_cycles($urandom_range(plus_int("abort_delay", 3000)));
      end
      reg_read(REG_ITERATION, value);
      reg_read(REG_STATUS, status);
      $display("abort %0d written at cycle %0d, iteration %0d, STATUS %h", round, cycle, value,
               status);
      reg_write(REG_ABORT, 1);
      wait_record(cpl);
      if (cpl.status < 0) return;
      $display("abort %0d: first record status %0d", round, cpl.status);
      if (cpl.status == STS_ABORTED) check_job(sampling, sampling_serial, cpl, STS_ABORTED);
      else check_job(sampling, sampling_serial, cpl);
      wait_record(cpl);
      if (cpl.status < 0) return;
      check_job(building, building_serial, cpl, STS_ABORTED);
      mport_expect_no_record(1000, $sformatf("abort %0d", round));
      good_job(3 * round + 2, $sformatf("after abort %0d", round));
    end
    mport_report();
    expect_idle_status();
  endtask

  task automatic run_mport_test(string name, output bit found);
    found = 1;
    case (name)
      "mport_stream": test_mport_stream();
      "mport_checkpoint_debug": test_mport_checkpoint_debug();
      "mport_bus_error": test_mport_bus_error();
      "mport_abort": test_mport_abort();
      default: found = 0;
    endcase
  endtask
