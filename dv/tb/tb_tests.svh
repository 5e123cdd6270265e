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
      $display("job %0d: %0d cycles", j, cpl.cycles);
    end
  endtask

  // reset values, access rules and an access in the first cycle after reset
  task automatic test_regs();
    logic [31:0] value;
    logic [11:0] unlisted[6] = '{12'h008, 12'h02C, 12'h0FC, 12'h140, 12'h800, 12'hFFC};
    struct {
      logic [11:0] offset;
      logic [31:0] mask;
      string name;
    } rw[$];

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
    reg_expect(REG_DBG_STATUS, 0, "DBG_STATUS");
    check(irq === 1'b0, "interrupt high after reset");
    check(qacceptn === 1'b1 && qdeny === 1'b0, "Q-Channel not in the run state after reset");

    // read and write masks
    rw.push_back('{REG_DRING_BASE_LO, 32'hffff_ffc0, "DRING_BASE_LO"});
    rw.push_back('{REG_DRING_BASE_HI, 32'h0000_00ff, "DRING_BASE_HI"});
    rw.push_back('{REG_DRING_SIZE, 32'h0001_ffff, "DRING_SIZE"});
    rw.push_back('{REG_CRING_BASE_LO, 32'hffff_ffe0, "CRING_BASE_LO"});
    rw.push_back('{REG_CRING_BASE_HI, 32'h0000_00ff, "CRING_BASE_HI"});
    rw.push_back('{REG_CRING_SIZE, 32'h0001_ffff, "CRING_SIZE"});
    rw.push_back('{REG_IRQ_ENABLE, 32'h0000_000f, "IRQ_ENABLE"});
    rw.push_back('{REG_CHECKPOINT, 32'h8003_ffff, "CHECKPOINT"});
    rw.push_back('{REG_DBG_ADDR, 32'h000f_ffff, "DBG_ADDR"});
    foreach (rw[i]) begin
      logic [31:0] pattern = $urandom;
      reg_write(rw[i].offset, pattern);
      reg_expect(rw[i].offset, pattern & rw[i].mask, rw[i].name);
      reg_write(rw[i].offset, ~pattern);
      reg_expect(rw[i].offset, ~pattern & rw[i].mask, rw[i].name);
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

    // the register state is lost in reset, and the first cycle after it is served
    reg_write(REG_IRQ_ENABLE, 32'hf);
    apply_reset(5);
    @(posedge clk);
    @(posedge clk);
    u_host.read32(REG_IRQ_ENABLE, value);
    check(value == 0, $sformatf("IRQ_ENABLE reads %h right after reset", value));
    apply_reset(3);
    @(posedge clk);
    @(posedge clk);
    u_host.write32(REG_DRING_BASE_LO, 32'h0000_1240);
    reg_expect(REG_DRING_BASE_LO, 32'h0000_1240, "DRING_BASE_LO written in the first cycle");
    apply_reset(4);
    @(posedge clk);
    @(posedge clk);
    u_host.read32(REG_ID, value);
    check(value == ID_VALUE, $sformatf("ID reads %h in the first cycle after reset", value));
  endtask

  task automatic run_test(string name);
    case (name)
      "fps": test_fps();
      "regs": test_regs();
      default: fail($sformatf("unknown test %s", name));
    endcase
  endtask
