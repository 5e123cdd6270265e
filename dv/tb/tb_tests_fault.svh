  // fault and drain tests

  localparam int CAUSE_NONE = 0;
  localparam int CAUSE_ABORT = 1;
  localparam int CAUSE_BUS = 2;
  localparam int CAUSE_OVERFLOW = 3;

  // cycles swept on either side of the first cause cycle that lets the aimed request out
  localparam int DRAIN_BEFORE = 4;
  localparam int DRAIN_AFTER = 3;

  // requests on the memory bus per client, counted from the doorbell of the aimed job
  bit drain_watch = 0;
  bit drain_counting = 0;
  bit drain_fenced = 0;
  longint unsigned drain_origin = 0;
  int drain_count[8];
  longint unsigned drain_seen[8][$];
  longint unsigned drain_low[$];
  longint unsigned drain_high[$];
  bit drain_ar_waiting = 0;
  bit drain_aw_waiting = 0;

  // sweep state
  job_t drain_job;
  int drain_runs = 0;
  bit drain_late_ok = 0;
  int drain_result[longint unsigned];
  longint unsigned drain_reference_seen[$];
  string drain_name = "";

  function automatic string cause_name(int cause);
    case (cause)
      CAUSE_ABORT: return "abort";
      CAUSE_BUS: return "bus error";
      CAUSE_OVERFLOW: return "cube overflow";
      default: return "none";
    endcase
  endfunction

  function automatic bit record_addr(longint unsigned addr);
    return u_dram.cring_high > u_dram.cring_low && addr >= u_dram.cring_low &&
           addr < u_dram.cring_high;
  endfunction

  function automatic bit fenced_addr(longint unsigned addr);
    foreach (drain_low[i]) if (addr >= drain_low[i] && addr < drain_high[i]) return 1;
    return 0;
  endfunction

  function automatic void drain_request(bit write, int client, longint unsigned addr);
    string kind = write ? "write" : "read";
    if (!drain_watch) return;
    if (write && client == CL_OUT && record_addr(addr)) begin
      check(u_dram.reads_open() == 0,
            $sformatf("completion record presented with %0d read bursts open", u_dram.reads_open()));
      check(u_dram.writes_outstanding() == 0,
            $sformatf("completion record presented with %0d write bursts unanswered",
                      u_dram.writes_outstanding()));
      drain_fenced = 1;
      drain_counting = 0;
      return;
    end
    if (!write && client == CL_DESC) begin
      drain_fenced = 0;
      return;
    end
    if (drain_fenced)
      fail($sformatf("client %0d %s at %h after the completion record", client, kind, addr));
    if (write && fenced_addr(addr))
      fail($sformatf("client %0d write at %h into the regions of the failed job", client, addr));
    if (!drain_counting) return;
    drain_count[client]++;
    drain_seen[client].push_back(cycle - drain_origin);
  endfunction

  // sampled on the falling edge, after the memory model has moved
  always @(negedge clk) begin
    if (!rst_n) begin
      drain_ar_waiting = 0;
      drain_aw_waiting = 0;
    end else begin
      if (m_axi_arvalid === 1'b1 && !drain_ar_waiting)
        drain_request(0, int'(m_axi_arid >> (ID_BITS - 3)), longint'(m_axi_araddr));
      if (m_axi_awvalid === 1'b1 && !drain_aw_waiting)
        drain_request(1, int'(m_axi_awid >> (ID_BITS - 3)), longint'(m_axi_awaddr));
      drain_ar_waiting = m_axi_arvalid === 1'b1 && m_axi_arready !== 1'b1;
      drain_aw_waiting = m_axi_awvalid === 1'b1 && m_axi_awready !== 1'b1;
    end
  end

  // 8,192 cubes at 7/7/3, then gap points in the first cube, then a new cube on every record
  task automatic overflow_scene(job_t job, int gap);
    for (int i = 0; i < job.n; i++) begin
      int cube;
      int x, y, z;
      if (i < 8192) cube = i;
      else if (i < 8192 + gap) cube = -1;
      else cube = i - gap;
      if (cube < 0) begin
        x = 37;
        y = 91;
        z = 5;
      end else begin
        x = (cube % 128) * 256 + 17;
        y = ((cube / 128) % 128) * 256 + 33;
        z = (cube / 16384) * 256 + 9;
      end
      dram_write32(job.input_addr + 8 * longint'(i), {y[15:0], x[15:0]});
      dram_write32(job.input_addr + 8 * longint'(i) + 4, {16'd0, z[15:0]});
    end
  endtask

  task automatic overflow_job(int slot);
    drain_job = default_job(slot);
    drain_job.input_addr = job_base(slot);
    drain_job.format = FMT_INT16;
    drain_job.n = 8192 + 256 + 1024;
    drain_job.m = 10;
    drain_job.start = 0;
    drain_job.ox = 0;
    drain_job.oy = 0;
    drain_job.oz = 0;
    overflow_scene(drain_job, 256);
  endtask

  // the aimed job keeps its addresses from run to run, so its traffic repeats cycle for cycle
  task automatic street_job(int slot, int n, int m, int format);
    longint unsigned base = job_base(slot);
    drain_job = default_job(slot);
    drain_job.input_addr = base;
    drain_job.sample_addr = base + SAMPLE_OFFSET + 256;
    drain_job.coord_addr = base + COORD_OFFSET + 256;
    drain_job.group_addr = base + GROUP_OFFSET;
    load_scene(drain_job, SCENE_STREET, n, 7 + slot, format);
    pick_start(drain_job);
    drain_job.m = m;
  endtask

  // a small job with a fresh scene, split and format after each fault
  task automatic drain_exact(int slot);
    job_t job;
    int splits[3] = '{773, 881, 665};
    job = default_job(slot);
    load_scene(job, SCENE_STREET, 300, $urandom, $urandom_range(1));
    apply_split(job, splits[$urandom_range(2)]);
    pick_start(job);
    job.m = 12 + $urandom_range(8);
    job.tag = $urandom;
    run_job(job);
  endtask

  // one run of the aimed job with its cause at cycle c after the doorbell (gap c for overflow),
  // then the checks after its record and an exact job
  task automatic drain_point(int cause, int client, longint unsigned c, output int count);
    job_t job = drain_job;
    cpl_t cpl;
    int serial;
    int expected = -1;
    logic [31:0] info, addr_lo, addr_hi;
    if (drain_result.exists(c)) begin
      count = drain_result[c];
      return;
    end
    drain_runs++;
    job.tag = 32'hD4A1_0000 + drain_runs;
    if (cause == CAUSE_OVERFLOW) overflow_scene(job, int'(c));
    drain_low.delete();
    drain_high.delete();
    u_dram.clear_errors();
    u_dram.first_error_valid = 0;
    for (int i = 0; i < 8; i++) begin
      drain_count[i] = 0;
      drain_seen[i].delete();
    end
    drain_watch = 1;
    // the memory model's read and write turn carries over from job to job, so it starts the
    // same way every run to keep the aimed traffic on the same cycles
    u_dram.prefer_write = 0;
    serial = job_serial;
    post_desc(job);
    drain_counting = 1;
    ring_doorbell();
    drain_origin = doorbell_cycle;
    case (cause)
      CAUSE_BUS: u_dram.add_timed_error(u_dram.cycle + c, (c % 2) ? RESP_DECERR : RESP_SLVERR);
      CAUSE_ABORT: begin
        wait_cycles(int'(c));
        reg_write(REG_ABORT, 1);
      end
      default: ;
    endcase
    wait_record(cpl, 4_000_000);
    count = (cpl.status < 0) ? 0 : drain_count[client];
    drain_result[c] = count;
    if (cpl.status < 0) return;

    // what reached the bus before the cause was raised repeats the run without one
    if (cause == CAUSE_ABORT || cause == CAUSE_BUS) begin
      for (int i = 0; i < drain_seen[client].size(); i++) begin
        if (i >= drain_reference_seen.size() || drain_seen[client][i] >= c) break;
        check(drain_seen[client][i] == drain_reference_seen[i],
              $sformatf("%s: request %0d at %0d, %0d without a cause", drain_name, i + 1,
                        drain_seen[client][i], drain_reference_seen[i]));
      end
    end

    case (cause)
      CAUSE_ABORT: begin
        // only an abort aimed at the last writes may land after the commit
        if (cpl.status == STS_ABORTED || !drain_late_ok) expected = STS_ABORTED;
      end
      CAUSE_BUS: begin
        check(u_dram.first_error_valid || drain_late_ok,
              $sformatf("%s: no error response was handed out from cycle %0d", drain_name, c));
        if (u_dram.first_error_valid) expected = STS_BUS;
      end
      CAUSE_OVERFLOW: begin
        expected = STS_CUBE_OVF;
        check(expected_status(job, serial) == STS_CUBE_OVF,
              $sformatf("%s: the model does not overflow with a gap of %0d", drain_name, c));
      end
      default: ;
    endcase
    check_job(job, serial, cpl, expected, u_dram.first_error_client);
    if (expected == STS_BUS) begin
      reg_read(REG_BUSERR_INFO, info);
      reg_read(REG_BUSERR_ADDR_LO, addr_lo);
      reg_read(REG_BUSERR_ADDR_HI, addr_hi);
      check(info[0] && info[3:1] == u_dram.first_error_client &&
            info[5:4] == u_dram.first_error_resp,
            $sformatf("%s: BUSERR_INFO %h, the error went to client %0d with response %0d",
                      drain_name, info, u_dram.first_error_client, u_dram.first_error_resp));
      check({addr_hi[7:0], addr_lo} == u_dram.first_error_addr[39:0],
            $sformatf("%s: BUSERR_ADDR %h, the failing burst starts at %h", drain_name,
                      {addr_hi[7:0], addr_lo}, u_dram.first_error_addr));
    end
    $display("%s: %s at %0d, status %0d (%s), %0d client %0d requests%s", drain_name,
             cause_name(cause), c, cpl.status, status_name(cpl.status), count, client,
             (cause == CAUSE_BUS && u_dram.first_error_valid) ?
             $sformatf(", error to client %0d", u_dram.first_error_client) : "");

    // the failed job's regions stay untouched through the next job
    if (cause != CAUSE_NONE) begin
      drain_low.push_back(job.page_coord_addr);
      drain_high.push_back(job.page_coord_addr + 128 * 16384);
      drain_low.push_back(job.page_dist_addr);
      drain_high.push_back(job.page_dist_addr + 64 * 16384);
      drain_low.push_back(job.sample_addr);
      drain_high.push_back(job.sample_addr + 4 * longint'(job.m) + 64);
      drain_low.push_back(job.coord_addr);
      drain_high.push_back(job.coord_addr + 8 * longint'(job.m) + 64);
    end
    u_dram.clear_errors();
    drain_exact(job_serial % 2 + 1);
  endtask

  // brackets the first cause cycle that lets request k of the client reach the bus, then
  // runs every cycle around it
  task automatic drain_aim(string name, int cause, int client, int k, longint unsigned low,
                           longint unsigned high, bit late_ok = 0);
    int count_low, count_high, count;
    longint unsigned first;
    drain_name = name;
    drain_late_ok = late_ok;
    drain_result.delete();
    $display("%s: %s aimed at request %0d of client %0d, cause cycles %0d to %0d", name,
             cause_name(cause), k, client, low, high);
    drain_point(cause, client, low, count_low);
    for (int tries = 0; tries < 3 && count_low >= k && low > 0; tries++) begin
      low = (low > 32) ? low - 32 : 0;
      drain_point(cause, client, low, count_low);
    end
    drain_point(cause, client, high, count_high);
    check(count_low < k && count_high >= k,
          $sformatf("%s: request %0d is not bracketed (%0d requests at %0d, %0d at %0d)", name, k,
                    count_low, low, count_high, high));
    if (!(count_low < k && count_high >= k)) return;
    while (high - low > 1) begin
      longint unsigned middle = (low + high) / 2;
      drain_point(cause, client, middle, count);
      if (count >= k) high = middle;
      else low = middle;
    end
    first = high;
    $display("%s: request %0d first reaches the bus with the cause at %0d", name, k, first);
    for (longint unsigned c = (first > DRAIN_BEFORE) ? first - DRAIN_BEFORE : 0;
         c <= first + DRAIN_AFTER; c++)
      drain_point(cause, client, c, count);
  endtask

  // a run without a cause gives the request cycles to aim at
  task automatic drain_reference(int client, output longint unsigned seen[$]);
    int count;
    drain_name = "reference";
    drain_result.delete();
    drain_reference_seen.delete();
    drain_point(CAUSE_NONE, client, 0, count);
    seen = drain_seen[client];
    drain_reference_seen = seen;
    $display("reference: %0d requests of client %0d, first at %0d, last at %0d", seen.size(),
             client, (seen.size() > 0) ? seen[0] : 0, (seen.size() > 0) ? seen[$] : 0);
    check(seen.size() > 1, $sformatf("the aimed job makes %0d requests of client %0d",
                                     seen.size(), client));
  endtask

  // gap sweep of the 8,193rd cube against a request shortly after the one the shortest gap stops
  task automatic drain_overflow(string name, int client, int ahead);
    int count;
    overflow_job(0);
    drain_reference_seen.delete();
    drain_name = name;
    drain_result.delete();
    drain_point(CAUSE_OVERFLOW, client, 0, count);
    drain_aim(name, CAUSE_OVERFLOW, client, count + ahead, 0, 127);
  endtask

  task automatic drain_begin();
    u_dram.full_speed();
    u_host.max_delay = 0;
    program_rings(8, 8);
    reg_write(REG_CHECKPOINT, 0);
  endtask

  task automatic drain_end();
    wait_cycles(200);
    check(u_dram.reads_open() == 0 && u_dram.writes_outstanding() == 0,
          $sformatf("%0d reads and %0d writes open at the end", u_dram.reads_open(),
                    u_dram.writes_outstanding()));
    expect_idle_status();
    drain_watch = 0;
    $display("%0d runs of the aimed job", drain_runs);
  endtask

  task automatic test_drain_ingest();
    longint unsigned seen[$];
    int mid;
    drain_begin();
    street_job(0, 2000, 20, FMT_FP32);
    drain_reference(CL_INGEST, seen);
    mid = seen.size() / 4;
    drain_aim("ingest first", CAUSE_ABORT, CL_INGEST, 1, seen[0] - 24, seen[0] + 1);
    drain_aim("ingest abort", CAUSE_ABORT, CL_INGEST, mid + 1, seen[mid] - 24, seen[mid] + 1);
    drain_aim("ingest error", CAUSE_BUS, CL_INGEST, mid + 1, seen[mid] - 24, seen[mid] + 1);
    drain_overflow("ingest overflow", CL_INGEST, 1);
    drain_end();
  endtask

  task automatic test_drain_build();
    longint unsigned seen[$];
    int mid, last;
    drain_begin();
    street_job(0, 2000, 20, FMT_FP32);
    drain_reference(CL_BUILD, seen);
    mid = seen.size() / 2;
    last = seen.size() - 1;
    drain_aim("build first", CAUSE_ABORT, CL_BUILD, 1, seen[0] - 24, seen[0] + 1);
    drain_aim("build last", CAUSE_ABORT, CL_BUILD, last + 1, seen[last] - 24, seen[last] + 1);
    drain_aim("build error", CAUSE_BUS, CL_BUILD, mid + 1, seen[mid] - 24, seen[mid] + 1);
    // a point adds several build writes, so the aim lies a few points into the gap
    drain_overflow("build overflow", CL_BUILD, 12);
    drain_end();
  endtask

  task automatic test_drain_fill();
    longint unsigned seen[$];
    int mid;
    drain_begin();
    street_job(0, 3000, 40, FMT_FP32);
    drain_reference(CL_FILL, seen);
    mid = (seen.size() > 400) ? 200 : seen.size() / 2;
    drain_aim("fill first", CAUSE_ABORT, CL_FILL, 1, seen[0] - 24, seen[0] + 1);
    drain_aim("fill abort", CAUSE_ABORT, CL_FILL, mid + 1, seen[mid] - 24, seen[mid] + 1);
    drain_aim("fill error", CAUSE_BUS, CL_FILL, mid + 1, seen[mid] - 24, seen[mid] + 1);
    drain_end();
  endtask

  task automatic test_drain_writeback();
    longint unsigned seen[$];
    int mid;
    drain_begin();
    street_job(0, 3000, 40, FMT_INT16);
    drain_reference(CL_WRITEBACK, seen);
    mid = (seen.size() > 200) ? 100 : seen.size() / 2;
    drain_aim("write-back first", CAUSE_ABORT, CL_WRITEBACK, 1, seen[0] - 24, seen[0] + 1);
    drain_aim("write-back error", CAUSE_BUS, CL_WRITEBACK, 1, seen[0] - 24, seen[0] + 1);
    drain_aim("write-back abort", CAUSE_ABORT, CL_WRITEBACK, mid + 1, seen[mid] - 24,
              seen[mid] + 1);
    drain_end();
  endtask

  task automatic test_drain_output();
    longint unsigned seen[$];
    int last;
    drain_begin();
    street_job(0, 400, 33, FMT_FP32);
    drain_reference(CL_OUT, seen);
    last = seen.size() - 1;
    drain_aim("output first", CAUSE_ABORT, CL_OUT, 1, seen[0] - 24, seen[0] + 1);
    drain_aim("output last", CAUSE_ABORT, CL_OUT, last + 1, seen[last] - 24, seen[last] + 1, 1);
    drain_aim("output error", CAUSE_BUS, CL_OUT, last + 1, seen[last] - 24, seen[last] + 1, 1);
    drain_end();
  endtask

  task automatic run_fault_test(string name, output bit found);
    found = 1;
    case (name)
      "drain_ingest": test_drain_ingest();
      "drain_build": test_drain_build();
      "drain_fill": test_drain_fill();
      "drain_writeback": test_drain_writeback();
      "drain_output": test_drain_output();
      default: found = 0;
    endcase
  endtask
