  `include "tb_invariants.svh"

  // plusargs shared by the tests

  function automatic int plus_int(string name, int default_value);
    int value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return default_value;
  endfunction

  function automatic string plus_string(string name, string default_value);
    string value;
    if ($value$plusargs({name, "=%s"}, value)) return value;
    return default_value;
  endfunction

  function automatic int scene_kind(string name);
    case (name)
      "street": return SCENE_STREET;
      "one_cube": return SCENE_ONE_CUBE;
      "duplicates": return SCENE_DUPLICATES;
      "limits": return SCENE_LIMITS;
      "radius_edge": return SCENE_RADIUS_EDGE;
      "uniform": return SCENE_UNIFORM;
      "drops": return SCENE_DROPS;
      default: return -1;
    endcase
  endfunction

  function automatic int mode_code(string name);
    case (name)
      "fps": return MODE_FPS;
      "ball": return MODE_BALL;
      "knn": return MODE_KNN;
      default: return -1;
    endcase
  endfunction

  // split as three digits, 773 for 7/7/3
  task automatic apply_split(inout job_t job, input int digits);
    job.sx = digits / 100;
    job.sy = (digits / 10) % 10;
    job.sz = digits % 10;
  endtask

  task automatic apply_traffic();
    int pct = plus_int("traffic", 100);
    int shuffle = plus_int("shuffle", 0);
    if (pct < 100 || shuffle) u_dram.set_traffic(pct, pct, shuffle[0], 16);
    else u_dram.full_speed();
    u_host.max_delay = plus_int("host_delay", 0);
  endtask

  task automatic choose_start(inout job_t job, input string how);
    if (how == "random") pick_start(job);
    else if (how != "hint") job.start = how.atoi();
  endtask

  // a job described by plusargs, built on a fresh scene
  task automatic build_job(inout job_t job, input int slot, input int unsigned scene_seed);
    int kind = scene_kind(plus_string("scene", "street"));
    int n = plus_int("n", 1000);
    string m_arg = plus_string("m", "100");
    check(kind >= 0, "unknown scene name");
    job = default_job(slot);
    load_scene(job, kind, n, scene_seed, plus_int("fmt", FMT_FP32));
    apply_split(job, plus_int("split", 773));
    job.mode = mode_code(plus_string("mode", "fps"));
    job.k = plus_int("k", 16);
    if ($test$plusargs("radius2")) job.radius2 = plus_int("radius2", 0);
    choose_start(job, plus_string("start", "random"));
    void'(tb_ref_ingest_dram(job.input_addr, job.n, job.format, job.scale, job.ox, job.oy, job.oz));
    if (m_arg == "n") job.m = ref_admitted_count();
    else if (m_arg == "distinct") job.m = ref_distinct_count() + 7;
    else job.m = m_arg.atoi();
    if (job.m > job.n) job.m = job.n;
    job.tag = $urandom;
  endtask

  // checkpoint list as comma-separated iteration numbers, "last" for M - 1
  task automatic parse_checkpoints(string text, int m, output int points[$]);
    string item = "";
    points.delete();
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == ",") begin
        if (item == "last") points.push_back(m - 1);
        else if (item.len() > 0) points.push_back(item.atoi());
        item = "";
      end else begin
        item = {item, string'(text[i])};
      end
    end
  endtask

  task automatic wait_paused(int c, longint unsigned limit);
    logic [31:0] status;
    longint unsigned start = cycle;
    do begin
      for (int i = 0; i < 64 && irq !== 1'b1; i++) @(posedge clk);
      reg_read(REG_IRQ_STATUS, status);
    end while (!status[IRQ_PAUSED] && cycle - start < limit);
    check(status[IRQ_PAUSED], $sformatf("the job did not pause at iteration %0d", c));
    reg_read(REG_STATUS, status);
    check(status[ST_PAUSED] && status[ST_ACTIVE],
          $sformatf("STATUS %h while paused at iteration %0d", status, c));
  endtask

  // a debug read while the job runs unpaused is refused and leaves the job alone
  task automatic check_refused(job_t job);
    logic [95:0] data;
    logic [31:0] status, debug_status;
    bit ok;
    wait_job_running(job.tag);
    dbg_read(DBG_LEVEL0, 0, data, ok);
    reg_read(REG_DBG_STATUS, debug_status);
    reg_read(REG_STATUS, status);
    if (status[ST_ACTIVE])
      check(!ok && debug_status[2], $sformatf("debug read served while the job runs (DBG_STATUS %h)",
                                              debug_status));
  endtask

  // FPS or grouping jobs on generated scenes, optionally paused at checkpoints
  task automatic test_fps();
    int jobs = plus_int("jobs", 1);
    int checkpoints[$];
    apply_traffic();
    program_rings(8, 8);
    for (int j = 0; j < jobs; j++) begin
      job_t job;
      cpl_t cpl;
      int serial;
      longint unsigned started;
      build_job(job, j, $urandom);
      parse_checkpoints(plus_string("checkpoints", ""), job.m, checkpoints);
      $display("job %0d: %s n=%0d m=%0d split=%0d/%0d/%0d format=%0d start=%0d mode=%0d k=%0d",
               j, plus_string("scene", "street"), job.n, job.m, job.sx, job.sy, job.sz, job.format,
               job.start, job.mode, job.k);
      serial = job_serial;
      if (checkpoints.size() > 0)
        reg_write(REG_CHECKPOINT, 32'h8000_0000 | checkpoints[0]);
      else
        reg_write(REG_CHECKPOINT, 0);
      submit(job);
      started = cycle;
      if (checkpoints.size() == 0 && plus_int("refused", 1)) check_refused(job);
      foreach (checkpoints[i]) begin
        wait_paused(checkpoints[i], timeout_cycles);
        check_invariants(job, checkpoints[i]);
        if (i + 1 < checkpoints.size()) reg_write(REG_CHECKPOINT, 32'h8000_0000 | checkpoints[i + 1]);
        else reg_write(REG_CHECKPOINT, 0);
        reg_write(REG_RESUME, 1);
      end
      wait_record(cpl);
      if (cpl.status < 0) return;
      check_job(job, serial, cpl);
      expect_idle_status();
      reg_expect(REG_JOB_TAG, job.tag, "JOB_TAG");
      if (cpl.status <= STS_OK_DROPS) begin
        logic [31:0] value;
        reg_expect(REG_ITERATION, job.m - 1, "ITERATION");
        reg_read(REG_PERF + 4 * PERF_ITERATIONS, value);
        check(value == job.m - 1, $sformatf("iteration counter %0d, expected %0d", value, job.m - 1));
      end
      $display("job %0d: %0d cycles", j, cpl.cycles);
    end
  endtask

  // reset values, access rules and an access in the first cycle after reset
  task automatic test_regs();
    logic [31:0] value;
    logic [11:0] unlisted[6] = '{12'h008, 12'h02C, 12'h0FC, 12'h140, 12'h800, 12'hFFC};
    logic [11:0] rw_offset[$];
    logic [31:0] rw_mask[$];
    string rw_name[$];

    reg_expect(REG_ID, ID_VALUE, "ID");
    reg_expect(REG_VERSION, VERSION_VALUE, "VERSION");
    for (int i = 0; i < 16; i++) reg_expect(REG_PERF + 12'(4 * i), 0, $sformatf("PERF[%0d]", i));
    reg_expect(REG_DRING_BASE_LO, 0, "DRING_BASE_LO");
    reg_expect(REG_DRING_BASE_HI, 0, "DRING_BASE_HI");
    reg_expect(REG_CRING_BASE_LO, 0, "CRING_BASE_LO");
    reg_expect(REG_CRING_BASE_HI, 0, "CRING_BASE_HI");
    reg_expect(REG_CRING_SIZE, 0, "CRING_SIZE");
    reg_expect(REG_CPL_ERR_TAG, 0, "CPL_ERR_TAG");
    reg_expect(REG_CPL_ERR_STATUS, 0, "CPL_ERR_STATUS");
    reg_expect(REG_BUSERR_ADDR_LO, 0, "BUSERR_ADDR_LO");
    reg_expect(REG_BUSERR_ADDR_HI, 0, "BUSERR_ADDR_HI");
    reg_expect(REG_DBG_CTRL, 0, "DBG_CTRL");
    reg_expect(REG_DBG_ADDR, 0, "DBG_ADDR");
    reg_expect(REG_DBG_DATA0, 0, "DBG_DATA0");
    reg_expect(REG_DRING_SIZE, 0, "DRING_SIZE");
    reg_expect(REG_DRING_PROD, 0, "DRING_PROD");
    reg_expect(REG_DRING_CONS, 0, "DRING_CONS");
    reg_expect(REG_CRING_PROD, 0, "CRING_PROD");
    reg_expect(REG_CRING_CONS, 0, "CRING_CONS");
    reg_expect(REG_IRQ_STATUS, 0, "IRQ_STATUS");
    reg_expect(REG_IRQ_ENABLE, 0, "IRQ_ENABLE");
    reg_expect(REG_STATUS, 0, "STATUS");
    reg_expect(REG_CHECKPOINT, 0, "CHECKPOINT");
    reg_expect(REG_BUSERR_INFO, 0, "BUSERR_INFO");
    reg_expect(REG_JOB_TAG, 0, "JOB_TAG");
    reg_expect(REG_ITERATION, 0, "ITERATION");
    reg_expect(REG_BUILD_TAG, 0, "BUILD_TAG");
    reg_expect(REG_DBG_STATUS, 0, "DBG_STATUS");
    check(irq === 1'b0, "interrupt high after reset");
    check(qacceptn === 1'b1 && qdeny === 1'b0, "Q-Channel not in the run state after reset");

    // read and write masks
    rw_offset.push_back(REG_DRING_BASE_LO);
    rw_mask.push_back(32'hffff_ffc0);
    rw_name.push_back("DRING_BASE_LO");
    rw_offset.push_back(REG_DRING_BASE_HI);
    rw_mask.push_back(32'h0000_00ff);
    rw_name.push_back("DRING_BASE_HI");
    rw_offset.push_back(REG_DRING_SIZE);
    rw_mask.push_back(32'h0001_ffff);
    rw_name.push_back("DRING_SIZE");
    rw_offset.push_back(REG_CRING_BASE_LO);
    rw_mask.push_back(32'hffff_ffe0);
    rw_name.push_back("CRING_BASE_LO");
    rw_offset.push_back(REG_CRING_BASE_HI);
    rw_mask.push_back(32'h0000_00ff);
    rw_name.push_back("CRING_BASE_HI");
    rw_offset.push_back(REG_CRING_SIZE);
    rw_mask.push_back(32'h0001_ffff);
    rw_name.push_back("CRING_SIZE");
    rw_offset.push_back(REG_IRQ_ENABLE);
    rw_mask.push_back(32'h0000_000f);
    rw_name.push_back("IRQ_ENABLE");
    rw_offset.push_back(REG_CHECKPOINT);
    rw_mask.push_back(32'h8003_ffff);
    rw_name.push_back("CHECKPOINT");
    rw_offset.push_back(REG_DBG_ADDR);
    rw_mask.push_back(32'h000f_ffff);
    rw_name.push_back("DBG_ADDR");
    foreach (rw_offset[i]) begin
      logic [31:0] pattern = $urandom;
      reg_write(rw_offset[i], pattern);
      reg_expect(rw_offset[i], pattern & rw_mask[i], rw_name[i]);
      reg_write(rw_offset[i], ~pattern);
      reg_expect(rw_offset[i], ~pattern & rw_mask[i], rw_name[i]);
    end

    // byte strobes
    reg_write(REG_DRING_BASE_LO, 32'h1234_5640);
    u_host.write32(REG_DRING_BASE_LO, 32'hAABB_CCDD, 4'b0010);
    reg_expect(REG_DRING_BASE_LO, 32'h1234_CC40, "DRING_BASE_LO after a one-byte write");
    u_host.write32(REG_DRING_BASE_LO, 32'hAABB_CCDD, 4'b1000);
    reg_expect(REG_DRING_BASE_LO, 32'hAA34_CC40, "DRING_BASE_LO after a top-byte write");

    // read-only, write-only and unlisted offsets
    reg_write(REG_ID, 32'h0);
    reg_expect(REG_ID, ID_VALUE, "ID after a write");
    reg_write(REG_DRING_CONS, 32'h5);
    reg_expect(REG_DRING_CONS, 0, "DRING_CONS after a write");
    reg_write(REG_CRING_PROD, 32'h5);
    reg_expect(REG_CRING_PROD, 0, "CRING_PROD after a write");
    reg_write(REG_ABORT, 1);
    reg_expect(REG_ABORT, 0, "ABORT");
    reg_write(REG_RESUME, 1);
    reg_expect(REG_RESUME, 0, "RESUME");
    reg_expect(REG_STATUS, 0, "STATUS after abort and resume while idle");
    foreach (unlisted[i]) begin
      logic [11:0] offset = unlisted[i];
      reg_write(offset, 32'hFFFF_FFFF);
      reg_expect(offset, 0, $sformatf("unlisted offset %h", offset));
    end

    // debug selects 12 to 15 answer at once with zero data
    for (int select = 12; select < 16; select++) begin
      logic [95:0] data;
      reg_write(REG_DBG_DATA0, 32'h0);
      dbg_expect(select, $urandom_range(1000), data);
      check(data[31:0] == 0, $sformatf("debug select %0d returns %h", select, data[31:0]));
    end

    // the register state is lost in reset, and accesses presented early wait for the first cycle
    reg_write(REG_IRQ_ENABLE, 32'hf);
    apply_reset(5);
    first_read(SLAVE_CLOSED_EDGES - 1, REG_IRQ_ENABLE, value, "regs");
    check(value == 0, $sformatf("IRQ_ENABLE reads %h right after reset", value));
    apply_reset(3);
    first_write(SLAVE_CLOSED_EDGES, REG_DRING_BASE_LO, 32'h0000_1240, "regs");
    reg_expect(REG_DRING_BASE_LO, 32'h0000_1240, "DRING_BASE_LO written in the first cycle");
    apply_reset(4);
    first_read(1, REG_ID, value, "regs");
    check(value == ID_VALUE, $sformatf("ID reads %h in the first cycle after reset", value));
    apply_reset(1);
    first_write(1, REG_DRING_BASE_LO, 32'h0000_2480, "regs");
    reg_expect(REG_DRING_BASE_LO, 32'h0000_2480, "DRING_BASE_LO written before the first cycle");
  endtask

  // a small job on a fresh slot, for the exact run after a fault
  task automatic good_job(int slot, string label);
    job_t job;
    job = default_job(slot);
    load_scene(job, SCENE_STREET, 1200, $urandom, $urandom_range(1));
    apply_split(job, 773);
    pick_start(job);
    job.m = 60 + $urandom_range(60);
    job.tag = $urandom;
    $display("%s: exact job, start %0d, m %0d", label, job.start, job.m);
    run_job(job);
  endtask

  // a bus error on one client ends the job; the next job is exact
  task automatic test_bus_error();
    int client = plus_int("client", CL_INGEST);
    int resp = plus_int("resp", RESP_SLVERR);
    int rounds = plus_int("rounds", 1);
    logic [31:0] info, addr_lo, addr_hi, value;
    apply_traffic();
    program_rings(8, 8);
    for (int round = 0; round < rounds; round++) begin
      job_t job;
      cpl_t cpl;
      int serial;
      build_job(job, 2 * round, $urandom);
      u_dram.first_error_valid = 0;
      case (client)
        CL_DESC:
          u_dram.add_error(dring_base + 64 * longint'(dring_prod),
                           dring_base + 64 * longint'(dring_prod) + 63, 0, 1, 0, CL_DESC, resp, 1);
        CL_INGEST:
          u_dram.add_error(job.input_addr + 16 * $urandom_range(job.n - 1),
                           job.input_addr + 16 * longint'(job.n), 0, 1, 0, CL_INGEST, resp, 2);
        CL_BUILD:
          u_dram.add_error(job.page_coord_addr, job.page_dist_addr + 64 * 16384, 0, 0, 1, CL_BUILD,
                           resp, 1);
        CL_FILL:
          u_dram.add_error(job.page_coord_addr, job.page_dist_addr + 64 * 16384,
                           cycle + 2000 + $urandom_range(60000), 1, 0, CL_FILL, resp, 1);
        CL_WRITEBACK:
          u_dram.add_error(job.page_dist_addr, job.page_dist_addr + 64 * 16384,
                           cycle + $urandom_range(4000), 0, 1, CL_WRITEBACK, resp, 1);
        CL_OUT:
          u_dram.add_error(job.sample_addr, job.sample_addr + 4 * longint'(job.m), 0, 0, 1, CL_OUT,
                           resp, 1);
        default: fail($sformatf("no bus error case for client %0d", client));
      endcase
      serial = job_serial;
      submit(job);
      wait_record(cpl);
      if (cpl.status < 0) return;
      check(u_dram.first_error_valid, $sformatf("no error response reached client %0d", client));
      check_job(job, serial, cpl, STS_BUS, client);
      reg_read(REG_BUSERR_INFO, info);
      reg_read(REG_BUSERR_ADDR_LO, addr_lo);
      reg_read(REG_BUSERR_ADDR_HI, addr_hi);
      if (client == CL_DESC) begin
        reg_read(REG_IRQ_STATUS, value);
        check(value[IRQ_DESC_ERR], $sformatf("IRQ_STATUS %h lacks the fetch error bit", value));
        reg_read(REG_DRING_CONS, value);
        check(value == dring_prod, $sformatf("DRING_CONS %0d after a failed fetch, expected %0d",
                                             value, dring_prod));
        reg_write(REG_IRQ_STATUS, 32'h8);
        reg_read(REG_IRQ_STATUS, value);
        check(!value[IRQ_DESC_ERR], "fetch error bit not cleared by writing one");
      end else if (client == CL_INGEST) begin
        check(info[0] && info[3:1] == client && info[5:4] == resp,
              $sformatf("BUSERR_INFO %h, expected client %0d response %0d", info, client, resp));
        check({addr_hi[7:0], addr_lo} == u_dram.first_error_addr[39:0],
              $sformatf("BUSERR_ADDR %h, the first failing burst starts at %h",
                        {addr_hi[7:0], addr_lo}, u_dram.first_error_addr));
      end else begin
        check(info[0] && info[3:1] == client && info[5:4] == resp,
              $sformatf("BUSERR_INFO %h, expected client %0d response %0d", info, client, resp));
        check({addr_hi[7:0], addr_lo} == u_dram.first_error_addr[39:0],
              $sformatf("BUSERR_ADDR %h, the failing burst starts at %h", {addr_hi[7:0], addr_lo},
                        u_dram.first_error_addr));
      end
      u_dram.clear_errors();
      good_job(2 * round + 1, $sformatf("after the bus error on client %0d", client));
      reg_read(REG_BUSERR_INFO, info);
      check(!info[0], $sformatf("BUSERR_INFO %h still valid after a clean job", info));
      if (client == CL_DESC) check_debug_error();
    end
  endtask

  // a failed page distance read through the debug window sets only its error bit
  task automatic check_debug_error();
    logic [95:0] data;
    logic [31:0] data_before, data_after, status;
    bit ok;
    dbg_expect(DBG_DIST, 0, data);
    reg_read(REG_DBG_DATA0, data_before);
    u_dram.add_error(0, '1, 0, 1, 0, CL_DESC, RESP_SLVERR, 1);
    dbg_read(DBG_DIST, 1, data, ok);
    reg_read(REG_DBG_STATUS, status);
    reg_read(REG_DBG_DATA0, data_after);
    check(!ok && status[3], $sformatf("debug read with SLVERR gives DBG_STATUS %h", status));
    check(data_after == data_before, $sformatf("debug data changed from %h to %h by a failed read", data_before,
                                     data_after));
    u_dram.clear_errors();
    dbg_expect(DBG_DIST, 2, data);
  endtask

  // the completion record's write fails: the queue halts until the host clears the flag
  task automatic test_cpl_error();
    job_t first, second;
    cpl_t cpl;
    logic [31:0] value;
    int serial_first, serial_second;
    longint unsigned slot_addr;
    apply_traffic();
    program_rings(8, 8);
    first = default_job(0);
    load_scene(first, SCENE_STREET, 1000, $urandom, FMT_FP32);
    pick_start(first);
    first.m = 50;
    first.tag = 32'hC0DE_0001;
    second = default_job(1);
    load_scene(second, SCENE_STREET, 1100, $urandom, FMT_INT16);
    pick_start(second);
    second.m = 70;
    second.tag = 32'hC0DE_0002;
    slot_addr = cring_base;
    dram_fill(slot_addr, 32, POISON);
    u_dram.add_error(slot_addr, slot_addr + 31, 0, 0, 1, CL_OUT, RESP_SLVERR, 1);
    serial_first = job_serial;
    submit(first);
    serial_second = job_serial;
    post_desc(second);
    ring_doorbell();
    begin
      int guard = 0;
      do begin
        wait_cycles(64);
        reg_read(REG_IRQ_STATUS, value);
        guard++;
      end while (!value[IRQ_CPL_ERR] && guard < 20000);
    end
    check(value[IRQ_CPL_ERR], "completion write error not flagged in IRQ_STATUS");
    check(irq === 1'b1, "interrupt low with the completion write error flagged");
    reg_expect(REG_CPL_ERR_TAG, first.tag, "CPL_ERR_TAG");
    reg_read(REG_CPL_ERR_STATUS, value);
    check(value[7:0] == expected_status(first, serial_first),
          $sformatf("CPL_ERR_STATUS %h", value));
    reg_read(REG_STATUS, value);
    check(value[ST_HALTED], $sformatf("STATUS %h does not show the halted queue", value));
    reg_expect(REG_CRING_PROD, 0, "CRING_PROD after the failed record");
    // the second job was fetched once the first left the build slot, and waits there for the resume
    wait_cycles(3000);
    reg_expect(REG_DRING_CONS, 2, "DRING_CONS while the queue is halted");
    reg_expect(REG_BUILD_TAG, second.tag, "BUILD_TAG while the queue is halted");
    reg_read(REG_STATUS, value);
    check(value[ST_BUILD_BUSY] && !value[ST_SAMPLE_BUSY],
          $sformatf("STATUS %h while halted, expected the next job in the build slot alone", value));
    check_samples(first, "job before the failed record");
    u_dram.clear_errors();
    reg_write(REG_IRQ_STATUS, 32'h2);
    wait_record(cpl);
    check(cpl.tag == second.tag, $sformatf("record in slot 0 has tag %h, expected the next job's",
                                          cpl.tag));
    check_job(second, serial_second, cpl);
    reg_read(REG_STATUS, value);
    check(!value[ST_HALTED], $sformatf("STATUS %h still halted", value));
  endtask

  // field out of range: descriptor status and no memory access but the fetch and record
  task automatic test_desc_errors();
    job_t job;
    cpl_t cpl;
    int cases = 17;
    apply_traffic();
    program_rings(4, 4);
    for (int c = 0; c < cases; c++) begin
      longint unsigned reads_before[8], writes_before[8];
      int serial;
      job = default_job(0);
      load_scene(job, SCENE_STREET, 1000, 77, FMT_FP32);
      job.m = 20;
      job.start = 3;
      job.mode = MODE_FPS;
      case (c)
        0: job.mode = 3;
        1: begin job.sx = 8; job.sy = 8; job.sz = 2; end
        2: begin job.sx = 9; job.sy = 7; job.sz = 1; end
        3: begin job.sx = 0; job.sy = 9; job.sz = 8; end
        4: job.n = 0;
        5: job.n = 131073;
        6: job.m = 0;
        7: job.m = job.n + 1;
        8: job.start = job.n;
        9: begin job.mode = MODE_BALL; job.k = 0; end
        10: begin job.mode = MODE_KNN; job.k = 65; end
        11: job.ox = 1;
        12: job.oy = 16;
        13: job.oz = 30721;
        14: job.page_dist_addr = job.page_dist_addr + 256;
        15: job.page_coord_addr = 40'hFF_FFF0_0000;
        16: begin
          // 260 bytes of group table from 256 below the top, so 4 bytes past it
          job.mode = MODE_KNN;
          job.k = 5;
          job.m = 13;
          job.group_addr = 40'hFF_FFFF_FF00;
        end
      endcase
      for (int i = 0; i < 8; i++) begin
        reads_before[i] = u_dram.read_beats[i];
        writes_before[i] = u_dram.write_beats[i];
      end
      serial = job_serial;
      submit(job);
      wait_record(cpl);
      if (cpl.status < 0) return;
      check(tb_ref_desc_valid(desc_copy_addr(serial)) == 0,
            $sformatf("descriptor case %0d is valid in the model", c));
      check_job(job, serial, cpl, STS_DESC);
      for (int i = 0; i < 8; i++) begin
        longint unsigned reads = u_dram.read_beats[i] - reads_before[i];
        longint unsigned writes = u_dram.write_beats[i] - writes_before[i];
        check(reads == ((i == CL_DESC) ? 2 : 0) && writes == ((i == CL_OUT) ? 1 : 0),
              $sformatf("descriptor case %0d: client %0d read %0d and wrote %0d beats", c, i, reads,
                        writes));
      end
    end
    good_job(1, "after the descriptor errors");

    // a group table that ends exactly at the top of the address space is valid
    job = default_job(2);
    load_scene(job, SCENE_STREET, 1000, $urandom, FMT_FP32);
    pick_start(job);
    job.mode = MODE_KNN;
    job.k = 4;
    job.m = 16;
    job.group_addr = 40'hFF_FFFF_FF00;
    job.tag = $urandom;
    run_job(job);
  endtask

  // too few points, dropped start, cube overflow
  task automatic test_faults();
    job_t job;
    cpl_t cpl;
    apply_traffic();
    program_rings(8, 8);

    job = default_job(0);
    load_scene(job, SCENE_UNIFORM, 10000, $urandom, FMT_INT16);
    job.m = 10;
    job.start = 0;
    run_job(job, STS_CUBE_OVF);
    good_job(1, "after the cube overflow");

    job = default_job(2);
    load_scene(job, SCENE_DROPS, 1500, $urandom, FMT_FP32);
    void'(tb_ref_ingest_dram(job.input_addr, job.n, job.format, job.scale, job.ox, job.oy, job.oz));
    job.start = 0;
    while (ref_admitted(job.start)) job.start++;
    job.m = 10;
    $display("dropped start point %0d", job.start);
    run_job(job, STS_NOT_ENOUGH);
    good_job(3, "after the dropped start point");

    job = default_job(4);
    load_scene(job, SCENE_DROPS, 1500, $urandom, FMT_FP32);
    pick_start(job);
    job.m = ref_admitted_count() + 1;
    run_job(job, STS_NOT_ENOUGH);

    job = default_job(5);
    load_scene(job, SCENE_DROPS, 1500, $urandom, FMT_FP32);
    pick_start(job);
    job.m = ref_admitted_count();
    if (job.m > 300) job.m = 300;
    run_job(job, STS_OK_DROPS);
  endtask

  // the descriptor has been fetched and the job of this tag runs
  task automatic wait_job_running(int unsigned tag);
    logic [31:0] status, running_tag;
    int guard = 0;
    do begin
      reg_read(REG_STATUS, status);
      reg_read(REG_JOB_TAG, running_tag);
      guard++;
    end while (!(status[ST_ACTIVE] && running_tag == tag) && guard < 100000);
    check(status[ST_ACTIVE] && running_tag == tag, $sformatf("job %h never seen running", tag));
  endtask

  // abort in each phase, while idle and near the end
  task automatic test_abort();
    logic [31:0] value;
    apply_traffic();
    program_rings(8, 8);
    for (int round = 0; round < 5; round++) begin
      job_t job;
      cpl_t cpl;
      int serial;
      logic [31:0] prod_before;
      job = default_job(2 * round);
      load_scene(job, SCENE_STREET, 2000, $urandom, FMT_FP32);
      pick_start(job);
      job.m = 200;
      job.tag = 32'hAB00_0000 + round;
      serial = job_serial;
      reg_write(REG_CHECKPOINT, (round == 4) ? 32'h8000_0000 | 50 : 0);
      submit(job);
      case (round)
        0: begin
          wait_job_running(job.tag);
          wait_cycles($urandom_range(300));
        end
        1: begin
          int guard = 0;
          wait_job_running(job.tag);
          do begin
            reg_read(REG_ITERATION, value);
            guard++;
          end while (value < 20 && guard < 100000);
        end
        2: wait_cycles($urandom_range(3000));
        3: wait_cycles(10);
        default: wait_paused(50, timeout_cycles);
      endcase
      reg_read(REG_ITERATION, value);
      $display("abort %0d written at cycle %0d, %0d cycles after the doorbell, iteration %0d", round,
               cycle, cycle - doorbell_cycle, value);
      reg_write(REG_ABORT, 1);
      wait_record(cpl);
      $display("abort %0d: record status %0d after %0d job cycles", round, cpl.status, cpl.cycles);
      if (cpl.status < 0) return;
      if (round < 2 || round == 4) check_job(job, serial, cpl, STS_ABORTED);
      else if (cpl.status == STS_ABORTED) check_job(job, serial, cpl, STS_ABORTED);
      else check_job(job, serial, cpl);
      wait_cycles(2000);
      reg_read(REG_CRING_PROD, prod_before);
      check(prod_before[15:0] == cring_cons, "a second record followed the aborted job");

      // abort while idle has no effect
      reg_write(REG_ABORT, 1);
      wait_cycles(500);
      reg_read(REG_CRING_PROD, value);
      check(value == prod_before, "abort while idle wrote a record");
      expect_idle_status();
      reg_write(REG_CHECKPOINT, 0);
      good_job(2 * round + 1, $sformatf("after abort %0d", round));
    end
  endtask

  // any split with each axis 1 to 8, a scale of 6 to 8 for fp32 records
  // with the origin scaled to match, and an origin shifted by up to 1/8 of
  // the box, which crops the points pushed outside it
  task automatic vary_job(inout job_t job);
    int axes[3];
    int rest, low, high;
    axes[0] = $urandom_range(8, 1);
    rest = 17 - axes[0];
    low = (rest - 8 > 1) ? rest - 8 : 1;
    high = (rest - 1 < 8) ? rest - 1 : 8;
    axes[1] = $urandom_range(high, low);
    axes[2] = rest - axes[1];
    job.sx = axes[0];
    job.sy = axes[1];
    job.sz = axes[2];
    if (job.format == FMT_FP32) begin
      int scale = $urandom_range(8, 6);
      job.ox = job.ox >>> (8 - scale);
      job.oy = job.oy >>> (8 - scale);
      job.oz = job.oz >>> (8 - scale);
      job.scale = scale;
    end
    if ($urandom_range(2) == 0) begin
      job.ox = job.ox + $urandom_range(4096);
      if (job.ox > 0) job.ox = 0;
      job.oz = job.oz - $urandom_range(256);
    end
  endtask

  // random jobs through the rings, checked in order
  task automatic test_mix();
    int total = plus_int("jobs", 40);
    int grouping = plus_int("grouping", 0);
    int ring = plus_int("ring", 8);
    job_t jobs[$];
    int serials[$];
    int posted = 0;
    int done = 0;
    apply_traffic();
    program_rings(ring, ring);
    while (done < total) begin
      // keep up to ring - 1 descriptors queued
      while (posted < total && posted - done < ring - 1) begin
        job_t job;
        int kind;
        int splits[3] = '{773, 881, 665};
        job = default_job(posted);
        kind = ($urandom_range(9) == 0) ? SCENE_DROPS : SCENE_STREET;
        load_scene(job, kind, $urandom_range(plus_int("n_max", 1500), plus_int("n_min", 1000)),
                   $urandom, $urandom_range(1));
        apply_split(job, splits[$urandom_range(2)]);
        if (plus_int("corners", 0)) vary_job(job);
        pick_start(job);
        job.m = 1 + $urandom_range(plus_int("max_m", 40) - 1);
        if (job.m > ref_admitted_count()) job.m = ref_admitted_count();
        job.tag = 32'h4D00_0000 + posted;
        if (grouping) begin
          job.mode = $urandom_range(plus_int("knn", 1) ? 2 : 1);
          job.k = 1 + $urandom_range(plus_int("max_k", 64) - 1);
          job.radius2 = 1 << $urandom_range(10, 22);
        end
        serials.push_back(job_serial);
        $display("mix job %0d: n=%0d m=%0d split=%0d/%0d/%0d format=%0d scale=%0d origin=%0d,%0d,%0d start=%0d mode=%0d k=%0d r2=%0d",
                 posted, job.n, job.m, job.sx, job.sy, job.sz, job.format, job.scale, job.ox, job.oy,
                 job.oz, job.start, job.mode, job.k, job.radius2);
        post_desc(job);
        jobs.push_back(job);
        posted++;
        if ($urandom_range(2) == 0 || posted - done == ring - 1 || posted == total) ring_doorbell();
      end
      begin
        cpl_t cpl;
        wait_record(cpl);
        if (cpl.status < 0) return;
        check(cpl.tag == jobs[0].tag, $sformatf("record %0d has tag %h, expected %h in ring order",
                                                done, cpl.tag, jobs[0].tag));
        check_job(jobs[0], serials[0], cpl);
        $display("mix record %0d: status %0d, %0d cycles, at cycle %0d", done, cpl.status, cpl.cycles,
                 cycle);
        void'(jobs.pop_front());
        void'(serials.pop_front());
        done++;
      end
    end
    expect_idle_status();
  endtask

  // a full completion ring stops the fetch until the host frees a slot
  task automatic test_cring_full();
    job_t jobs[3];
    int serials[3];
    cpl_t cpl;
    logic [31:0] value;
    longint unsigned desc_reads;
    apply_traffic();
    program_rings(8, 2);
    for (int j = 0; j < 3; j++) begin
      jobs[j] = default_job(j);
      load_scene(jobs[j], SCENE_STREET, 1000, $urandom, FMT_FP32);
      pick_start(jobs[j]);
      jobs[j].m = 40;
      jobs[j].tag = 32'hF000_0000 + j;
      serials[j] = job_serial;
      post_desc(jobs[j]);
    end
    ring_doorbell();
    wait_record(cpl, 0, 0);
    check_job(jobs[0], serials[0], cpl);
    desc_reads = u_dram.read_bursts[CL_DESC];
    wait_cycles(5000);
    reg_read(REG_DRING_CONS, value);
    check(value == 1, $sformatf("DRING_CONS %0d with the completion ring full", value));
    check(u_dram.read_bursts[CL_DESC] == desc_reads, "descriptor fetched with the completion ring full");
    cring_cons = (cring_cons + 1) % cring_size;
    reg_write(REG_CRING_CONS, cring_cons);
    for (int j = 1; j < 3; j++) begin
      wait_record(cpl);
      check(cpl.tag == jobs[j].tag, $sformatf("record tag %h, expected %h", cpl.tag, jobs[j].tag));
      check_job(jobs[j], serials[j], cpl);
    end
    reg_read(REG_IRQ_STATUS, value);
    check(!value[IRQ_CPL], $sformatf("IRQ_STATUS %h with every record read", value));
    wait_cycles(4);
    check(irq === 1'b0, "interrupt high with every record read");
  endtask

  // quiescence requests: denied during a job, accepted when idle, woken by a doorbell
  task automatic test_qchan();
    job_t job;
    cpl_t cpl;
    int serial;
    bit accepted;
    int denied = 0;
    logic [31:0] value;
    apply_traffic();
    program_rings(8, 8);

    // idle: accepted, then back to run
    u_qch.wake_on_active = 0;
    u_qch.request(accepted);
    check(accepted, "quiescence request denied while idle");
    wait_cycles(50);
    u_qch.leave();
    reg_read(REG_STATUS, value);
    check(!value[ST_QUIESCENT], $sformatf("STATUS %h after leaving the stopped state", value));
    u_qch.wake_on_active = 1;

    // requests at random points of a job, grouping included, are denied
    job = default_job(0);
    load_scene(job, SCENE_STREET, 1500, $urandom, FMT_FP32);
    pick_start(job);
    job.m = 150;
    job.mode = MODE_BALL;
    job.k = 16;
    serial = job_serial;
    submit(job);
    for (int i = 0; i < plus_int("requests", 16); i++) begin
      wait_cycles($urandom_range(40, 2500));
      if (u_dram.cpl_writes - cpl_writes_at_reset >= jobs_rung) break;
      u_qch.request(accepted);
      if (!accepted) denied++;
      else u_qch.leave();
    end
    check(denied > 0, "no quiescence request was denied during the job");
    wait_record(cpl);
    check_job(job, serial, cpl);

    // idle again: accept, stop the clock, then a doorbell wakes the block
    wait_cycles(20);
    u_qch.request(accepted);
    check(accepted, "quiescence request denied after the job");
    if (accepted) begin
      u_qch.stop_clock();
      wait_cycles(300);
      job = default_job(1);
      load_scene(job, SCENE_STREET, 1000, $urandom, FMT_INT16);
      pick_start(job);
      job.m = 64;
      serial = job_serial;
      post_desc(job);
      fork
        ring_doorbell();
        begin
          wait (s_axil_awvalid === 1'b1);
          @(negedge clk);
          check(qactive === 1'b1, "QACTIVE low with a register write waiting while stopped");
        end
      join
      check(u_qch.wakes > 0, "the controller never saw QACTIVE");
      wait_record(cpl);
      check_job(job, serial, cpl);
    end

    // doorbells around the request, at several offsets
    for (int offset = 0; offset < 6; offset++) begin
      job = default_job(2 + offset);
      load_scene(job, SCENE_STREET, 1000, $urandom, FMT_FP32);
      pick_start(job);
      job.m = 30;
      serial = job_serial;
      post_desc(job);
      fork
        begin
          wait_cycles(offset);
          ring_doorbell();
        end
        begin
          u_qch.request(accepted);
        end
      join
      if (accepted) u_qch.leave();
      wait_record(cpl);
      check_job(job, serial, cpl);
    end
  endtask

  // nothing outside the register block and the Q-Channel logic moves while idle
  task automatic test_idle_toggle();
    job_t job;
    cpl_t cpl;
    int serial;
    int toggles, busy_toggles;
    string file = plus_string("vcd", "build/idle_toggle.vcd");
    string exclude = plus_string("exclude", "u_regs,u_pwr");
    longint unsigned idle_from, idle_to, busy_from, busy_to;
    int idle_cycles = plus_int("idle_cycles", 2000);
    program_rings(8, 8);
    good_job(0, "before the idle window");
    u_dram.full_speed();
    reg_write(REG_IRQ_ENABLE, 0);
    wait_cycles(500);

    // idle window
    $dumpfile(file);
    $dumpvars(0, u_dut);
    wait_cycles(2);
    idle_from = longint'($time);
    wait_cycles(idle_cycles);
    idle_to = longint'($time);
    $dumpoff;

    // the same dump over a running job, so that the count is shown to see activity
    job = default_job(1);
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
    check(toggles >= 0, $sformatf("the dump %s could not be read", file));
    check(toggles == 0, $sformatf("%0d value changes outside the register block and Q-Channel logic while idle",
                                  toggles));
    check(tb_vcd_enables_found() > 0, "no SRAM enable found in the dump");
    check(tb_vcd_enables_high() == 0,
          $sformatf("%0d SRAM enables high while idle", tb_vcd_enables_high()));
    $display("idle window of %0d cycles: %0d toggles, %0d SRAM enables, %0d high", idle_cycles,
             toggles, tb_vcd_enables_found(), tb_vcd_enables_high());
    busy_toggles = tb_vcd_toggles(file, busy_from, busy_to, exclude, ".tb_top.u_dut.clk_i", 0);
    check(busy_toggles > 1000, $sformatf("only %0d value changes counted over a running job",
                                         busy_toggles));
    $display("running window of 500 cycles: %0d toggles", busy_toggles);

    wait_record(cpl);
    check_job(job, serial, cpl);
  endtask

  // reset in the middle of a job, then an access in the first cycle and an exact job
  task automatic test_reset_mid();
    logic [31:0] value;
    apply_traffic();
    program_rings(8, 8);
    for (int round = 0; round < plus_int("rounds", 5); round++) begin
      job_t job;
      job = default_job(2 * round);
      load_scene(job, SCENE_STREET, 2000, $urandom, FMT_FP32);
      pick_start(job);
      job.m = 200;
      reg_write(REG_CHECKPOINT, (round == 3) ? 32'h8000_0000 | 30 : 0);
      submit(job);
      case (round)
        3: wait_paused(30, timeout_cycles);
        4: begin
          // a page distance read through the memory master is in flight
          cpl_t cpl;
          wait_record(cpl);
          reg_write(REG_DBG_ADDR, 16 * 3 + 5);
          reg_write(REG_DBG_CTRL, DBG_DIST);
          wait_cycles($urandom_range(60));
        end
        default: wait_cycles(100 + $urandom_range(round == 0 ? 500 : 20000));
      endcase
      reg_read(REG_STATUS, value);
      $display("reset %0d at cycle %0d, STATUS %h", round, cycle, value);
      if (round < 4) check(value[ST_ACTIVE], $sformatf("no job running before reset %0d", round));
      apply_reset(3 + $urandom_range(10));
      first_read(1 + round % SLAVE_CLOSED_EDGES, REG_ID, value, $sformatf("reset %0d", round));
      check(value == ID_VALUE, $sformatf("ID reads %h in the first cycle after reset", value));
      reg_expect(REG_DRING_CONS, 0, "DRING_CONS after reset");
      reg_expect(REG_CRING_PROD, 0, "CRING_PROD after reset");
      reg_expect(REG_STATUS, 0, "STATUS after reset");
      program_rings(8, 8);
      good_job(2 * round + 1, $sformatf("after reset %0d", round));
    end
  endtask

  // chained jobs read the previous job's sample coordinates without the host
  task automatic test_chain();
    job_t jobs[3];
    int serials[3];
    int sizes[3];
    cpl_t cpl;
    sizes[0] = plus_int("n", 3000);
    sizes[1] = plus_int("m1", 600);
    sizes[2] = plus_int("m2", 150);
    apply_traffic();
    program_rings(8, 8);
    jobs[0] = default_job(0);
    load_scene(jobs[0], SCENE_STREET, sizes[0], $urandom, FMT_FP32);
    pick_start(jobs[0]);
    jobs[0].m = sizes[1];
    for (int j = 1; j < 3; j++) begin
      jobs[j] = default_job(j);
      jobs[j].format = FMT_INT16;
      jobs[j].input_addr = jobs[j - 1].coord_addr;
      jobs[j].n = jobs[j - 1].m;
      jobs[j].m = (j == 1) ? sizes[2] : plus_int("m3", 40);
      jobs[j].start = $urandom_range(jobs[j].n - 1);
      jobs[j].ox = jobs[0].ox;
      jobs[j].oy = jobs[0].oy;
      jobs[j].oz = jobs[0].oz;
    end
    for (int j = 0; j < 3; j++) begin
      jobs[j].tag = 32'hC4A1_0000 + j;
      serials[j] = job_serial;
      post_desc(jobs[j]);
    end
    ring_doorbell();
    for (int j = 0; j < 3; j++) begin
      wait_record(cpl);
      check(cpl.tag == jobs[j].tag, $sformatf("chain record %0d has tag %h", j, cpl.tag));
      check_job(jobs[j], serials[j], cpl);
    end
  endtask

  // every array of a job, the page regions and both rings straddle a 4 GiB boundary
  task automatic test_addr_carry();
    longint unsigned boundary = JOB_BASE + 3 * JOB_STRIDE;
    for (int round = 0; round < 2; round++) begin
      job_t job;
      cpl_t cpl;
      int serial;
      dring_base = boundary + 12 * JOB_STRIDE - 128;
      cring_base = boundary + 13 * JOB_STRIDE - 64;
      apply_traffic();
      program_rings(4, 4);
      job = default_job(0);
      job.input_addr = boundary - 4096 + 256;
      job.page_coord_addr = boundary + JOB_STRIDE - 4096;
      job.page_dist_addr = boundary + JOB_STRIDE - 4096 - 64 * 16384;
      job.sample_addr = boundary + 2 * JOB_STRIDE - 512;
      job.coord_addr = boundary + 3 * JOB_STRIDE - 1024;
      job.group_addr = boundary + 4 * JOB_STRIDE - 2048;
      if (round == 1) begin
        job.page_coord_addr = boundary + JOB_STRIDE - 4096 - 128 * 16384;
        job.page_dist_addr = boundary + JOB_STRIDE - 4096;
      end
      load_scene(job, SCENE_STREET, 1500, $urandom, round);
      apply_split(job, round ? 881 : 773);
      pick_start(job);
      job.m = 150;
      job.mode = round ? MODE_KNN : MODE_BALL;
      job.k = 24;
      job.tag = 32'hCA88_0000 + round;
      for (int j = 0; j < 2; j++) begin
        serial = job_serial;
        submit(job);
        wait_record(cpl);
        if (cpl.status < 0) return;
        check_job(job, serial, cpl);
        job.tag++;
      end
    end
    dring_base = DRING_DEFAULT;
    cring_base = CRING_DEFAULT;
  endtask

  // targets measured at the ports and against the performance counters
  task automatic test_perf();
    job_t job;
    cpl_t cpl;
    int serial;
    int unsigned perf[16];
    longint unsigned started, elapsed, loop_bytes;
    real nm;
    longint unsigned cycle_limit = plus_int("cycle_limit", 0);
    u_dram.full_speed();
    program_rings(4, 4);
    job = default_job(0);
    load_scene(job, SCENE_STREET, plus_int("n", 16384), plus_int("scene_seed", 1), FMT_FP32);
    job.start = plus_int("start", 0);
    job.m = plus_int("m", 4096);
    job.tag = 32'h9E2F_0001;
    u_dram.set_probe(0, job.page_coord_addr, job.page_coord_addr + 128 * 16384);
    u_dram.set_probe(1, job.page_dist_addr, job.page_dist_addr + 64 * 16384);
    u_dram.clear_counters();
    serial = job_serial;
    submit(job);
    started = doorbell_cycle;
    wait_record(cpl);
    elapsed = u_dram.cpl_b_cycle - started;
    check_job(job, serial, cpl);
    read_perf(perf);
    loop_bytes = u_dram.probe_read_bytes[0] + u_dram.probe_read_bytes[1];
    nm = real'(job.n) * real'(job.m);
    $display("performance, %0d points to %0d samples:", job.n, job.m);
    $display("  cycles, doorbell to record response: %0d (record %0d, counter %0d)", elapsed,
             cpl.cycles, perf[PERF_CYC_JOB]);
    $display("  phase cycles: build %0d, sampling %0d, grouping %0d, completion %0d",
             perf[PERF_CYC_BUILD], perf[PERF_CYC_SAMPLE], perf[PERF_CYC_GROUP], perf[PERF_CYC_DONE]);
    $display("  bytes read from the page regions: %0d (sampling counter %0d), limit 3%% of 12NM = %0d",
             loop_bytes, perf[PERF_RD_SAMPLE], longint'($floor(0.03 * 12.0 * nm)));
    $display("  distance evaluations: %0d, limit 4%% of NM = %0d", perf[PERF_EVALS],
             longint'($floor(0.04 * nm)));
    $display("  page cache hits %0d, misses %0d, iterations %0d", perf[PERF_HITS], perf[PERF_MISSES],
             perf[PERF_ITERATIONS]);
    check(perf[PERF_ITERATIONS] == job.m - 1, $sformatf("iteration counter %0d, expected %0d",
                                                          perf[PERF_ITERATIONS], job.m - 1));
    check(longint'(perf[PERF_RD_SAMPLE]) == loop_bytes,
          $sformatf("sampling read counter %0d, the page regions were read %0d bytes",
                    perf[PERF_RD_SAMPLE], loop_bytes));
    check(longint'(perf[PERF_CYC_JOB]) <= elapsed && longint'(cpl.cycles) <= elapsed,
          $sformatf("cycle counters %0d and %0d exceed the %0d cycles seen at the ports",
                    perf[PERF_CYC_JOB], cpl.cycles, elapsed));
    check(perf[PERF_MISSES] * 128 <= u_dram.probe_read_bytes[0],
          "more page cache misses than coordinate records read");
    if (cycle_limit != 0)
      check(elapsed <= cycle_limit, $sformatf("target missed: %0d cycles, limit %0d", elapsed,
                                             cycle_limit));
    if (plus_int("check_traffic", 0)) begin
      check(real'(loop_bytes) <= 0.03 * 12.0 * nm,
            $sformatf("target missed: %0d bytes read in the sampling loop, limit %0d", loop_bytes,
                      longint'(0.03 * 12.0 * nm)));
      check(real'(perf[PERF_EVALS]) <= 0.04 * nm,
            $sformatf("target missed: %0d distance evaluations, limit %0d", perf[PERF_EVALS],
                      longint'(0.04 * nm)));
    end
  endtask

  // waits until the sampling loop of the running job has finished
  task automatic wait_sampling_done(job_t job);
    logic [31:0] value;
    int guard = 0;
    wait_job_running(job.tag);
    do begin
      wait_cycles(32);
      reg_read(REG_ITERATION, value);
      guard++;
    end while (value < job.m - 1 && guard < 200000);
  endtask

  // faults and pauses of grouping jobs
  task automatic test_grouping_faults();
    logic [31:0] value;
    apply_traffic();
    program_rings(8, 8);
    for (int round = 0; round < 4; round++) begin
      job_t job;
      cpl_t cpl;
      int serial;
      job = default_job(2 * round);
      load_scene(job, SCENE_STREET, 2000, $urandom, round % 2);
      apply_split(job, (round % 2) ? 665 : 881);
      pick_start(job);
      job.m = 120;
      job.mode = (round % 2) ? MODE_KNN : MODE_BALL;
      job.k = 32;
      job.radius2 = 1 << 18;
      job.tag = 32'h6F00_0000 + round;
      u_dram.first_error_valid = 0;
      serial = job_serial;
      if (round == 3) reg_write(REG_CHECKPOINT, 32'h8000_0000 | 40);
      submit(job);
      case (round)
        0: begin
          wait_sampling_done(job);
          wait_cycles($urandom_range(2000));
          reg_write(REG_ABORT, 1);
        end
        1: begin
          wait_sampling_done(job);
          u_dram.add_error(job.page_coord_addr, job.page_coord_addr + 128 * 16384, 0, 1, 0, CL_FILL,
                           RESP_SLVERR, 1);
        end
        2: u_dram.add_error(job.group_addr + 4 * 32 * 50, job.group_addr + 4 * 32 * 120, 0, 0, 1,
                            CL_OUT, RESP_DECERR, 1);
        default: begin
          bit accepted;
          wait_paused(40, timeout_cycles);
          u_qch.request(accepted);
          check(!accepted, "quiescence accepted while a job is paused");
          if (accepted) u_qch.leave();
          reg_write(REG_CHECKPOINT, 32'h8000_0000 | 100);
          reg_write(REG_RESUME, 1);
          wait_paused(100, timeout_cycles);
          check_invariants(job, 100);
          reg_write(REG_CHECKPOINT, 0);
          reg_write(REG_RESUME, 1);
        end
      endcase
      wait_record(cpl);
      if (cpl.status < 0) return;
      $display("grouping round %0d: status %0d after %0d cycles", round, cpl.status, cpl.cycles);
      case (round)
        0: if (cpl.status == STS_ABORTED) check_job(job, serial, cpl, STS_ABORTED);
           else begin
             check_job(job, serial, cpl);
             $display("grouping round 0: the abort came after the commit");
           end
        1: check_job(job, serial, cpl, STS_BUS, CL_FILL);
        2: check_job(job, serial, cpl, STS_BUS, CL_OUT);
        default: check_job(job, serial, cpl);
      endcase
      u_dram.clear_errors();
      good_job(2 * round + 1, $sformatf("after grouping round %0d", round));
    end
  endtask

  // interrupt enables one at a time, and checkpoints that never pause
  task automatic test_irq();
    job_t job;
    cpl_t cpl;
    int serial;
    logic [31:0] value;
    int irq_seen;
    apply_traffic();
    program_rings(8, 8);

    // masked: the record arrives with the interrupt low
    reg_write(REG_IRQ_ENABLE, 0);
    job = default_job(0);
    load_scene(job, SCENE_STREET, 1000, $urandom, FMT_FP32);
    pick_start(job);
    job.m = 40;
    serial = job_serial;
    submit(job);
    irq_seen = 0;
    do begin
      for (int i = 0; i < 64; i++) begin
        @(posedge clk);
        if (irq === 1'b1) irq_seen++;
      end
      reg_read(REG_CRING_PROD, value);
    end while (value == cring_cons);
    check(irq_seen == 0, "interrupt raised with every enable low");
    reg_read(REG_IRQ_STATUS, value);
    check(value[IRQ_CPL], $sformatf("IRQ_STATUS %h lacks the unread record bit", value));
    reg_write(REG_IRQ_ENABLE, 1);
    wait_cycles(3);
    check(irq === 1'b1, "interrupt low with a record unread and its enable set");
    wait_record(cpl);
    check_job(job, serial, cpl);
    wait_cycles(3);
    check(irq === 1'b0, "interrupt high after the last record was read");

    // paused bit alone
    reg_write(REG_IRQ_ENABLE, 4);
    job = default_job(1);
    load_scene(job, SCENE_STREET, 1000, $urandom, FMT_INT16);
    pick_start(job);
    job.m = 40;
    serial = job_serial;
    reg_write(REG_CHECKPOINT, 32'h8000_0000 | 20);
    submit(job);
    wait_paused(20, timeout_cycles);
    wait_cycles(3);
    check(irq === 1'b1, "interrupt low while paused with the paused enable set");
    reg_write(REG_CHECKPOINT, 0);
    reg_write(REG_RESUME, 1);
    wait_cycles(8);
    check(irq === 1'b0, "interrupt high after resume with only the paused enable set");
    reg_write(REG_IRQ_ENABLE, 32'hf);
    wait_record(cpl);
    check_job(job, serial, cpl);

    // a checkpoint beyond the last iteration, and one in a job without iterations
    for (int j = 0; j < 2; j++) begin
      job = default_job(2 + j);
      load_scene(job, SCENE_STREET, 1000, $urandom, FMT_FP32);
      pick_start(job);
      job.m = (j == 0) ? 30 : 1;
      serial = job_serial;
      reg_write(REG_CHECKPOINT, 32'h8000_0000 | ((j == 0) ? 30 : 1));
      submit(job);
      wait_record(cpl);
      check_job(job, serial, cpl);
      reg_read(REG_IRQ_STATUS, value);
      check(!value[IRQ_PAUSED], $sformatf("IRQ_STATUS %h shows a pause the job never reached", value));
    end
    reg_write(REG_CHECKPOINT, 0);
  endtask

  `include "tb_tests_fault.svh"
  `include "tb_tests_group.svh"
  `include "tb_tests_cpl_take.svh"

  task automatic run_test(string name);
    case (name)
      "fps": test_fps();
      "regs": test_regs();
      "bus_error": test_bus_error();
      "cpl_error": test_cpl_error();
      "desc_errors": test_desc_errors();
      "faults": test_faults();
      "abort": test_abort();
      "mix": test_mix();
      "cring_full": test_cring_full();
      "qchan": test_qchan();
      "idle_toggle": test_idle_toggle();
      "reset_mid": test_reset_mid();
      "chain": test_chain();
      "perf": test_perf();
      "addr_carry": test_addr_carry();
      "grouping_faults": test_grouping_faults();
      "irq": test_irq();
      "cpl_error_take": test_cpl_error_take();
      default: begin
        bit found;
        run_fault_test(name, found);
        if (!found) run_group_test(name, found);
        if (!found) fail($sformatf("unknown test %s", name));
      end
    endcase
  endtask
