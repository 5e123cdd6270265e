  // driver rules at each point of a job

  // aimed points of a job
  localparam int AT_FETCH = 0;
  localparam int AT_INGEST = 1;
  localparam int AT_BUILD = 2;
  localparam int AT_SAMPLING = 3;
  localparam int AT_GROUPING = 4;
  localparam int AT_OUTPUT = 5;
  localparam int AT_RECORD = 6;
  localparam int AT_DRAIN = 7;
  localparam int AT_PAUSED = 8;
  localparam int AT_COUNT = 9;

  localparam int PAUSE_AT = 12;

  function automatic void tally(ref int counts[string], input string name);
    if (!counts.exists(name)) counts[name] = 0;
    counts[name]++;
  endfunction

  function automatic string point_name(int point);
    case (point)
      AT_FETCH: return "descriptor fetch";
      AT_INGEST: return "ingest";
      AT_BUILD: return "build";
      AT_SAMPLING: return "sampling";
      AT_GROUPING: return "grouping";
      AT_OUTPUT: return "output writes";
      AT_RECORD: return "completion record write";
      AT_DRAIN: return "drain after a bus error";
      AT_PAUSED: return "paused";
      default: return "unknown";
    endcase
  endfunction

  // memory port handshakes
  longint unsigned fetch_count = 0;
  longint unsigned fetch_cycles[$];
  longint unsigned record_aw_count = 0;
  longint unsigned record_aw_cycle = 0;
  longint unsigned error_count = 0;
  longint unsigned request_count = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (m_axi_arvalid === 1'b1 && m_axi_arready === 1'b1) begin
        request_count++;
        if (int'(m_axi_arid >> (ID_BITS - 3)) == CL_DESC &&
            longint'(m_axi_araddr) >= dring_base &&
            longint'(m_axi_araddr) < dring_base + 64 * longint'(dring_size)) begin
          fetch_count++;
          fetch_cycles.push_back(cycle);
          if (fetch_cycles.size() > 64) void'(fetch_cycles.pop_front());
        end
      end
      if (m_axi_awvalid === 1'b1 && m_axi_awready === 1'b1) begin
        request_count++;
        if (int'(m_axi_awid >> (ID_BITS - 3)) == CL_OUT && record_addr(longint'(m_axi_awaddr))) begin
          record_aw_count++;
          record_aw_cycle = cycle;
        end
      end
      if ((m_axi_rvalid === 1'b1 && m_axi_rready === 1'b1 && m_axi_rresp != 2'b00) ||
          (m_axi_bvalid === 1'b1 && m_axi_bready === 1'b1 && m_axi_bresp != 2'b00))
        error_count++;
    end
  end

  // counts before a doorbell
  typedef struct {
    longint unsigned fetches;
    longint unsigned ingest_reads;
    longint unsigned build_writes;
    longint unsigned out_writes;
    longint unsigned records;
    longint unsigned errors;
  } marks_t;

  function automatic marks_t take_marks();
    marks_t marks;
    marks.fetches = fetch_count;
    marks.ingest_reads = u_dram.read_bursts[CL_INGEST];
    marks.build_writes = u_dram.write_bursts[CL_BUILD];
    marks.out_writes = u_dram.write_bursts[CL_OUT];
    marks.records = record_aw_count;
    marks.errors = error_count;
    return marks;
  endfunction

  function automatic bit point_seen(int point, marks_t marks);
    case (point)
      AT_FETCH: return fetch_count > marks.fetches;
      AT_INGEST: return u_dram.read_bursts[CL_INGEST] > marks.ingest_reads;
      AT_BUILD: return u_dram.write_bursts[CL_BUILD] > marks.build_writes;
      AT_OUTPUT: return u_dram.write_bursts[CL_OUT] > marks.out_writes;
      AT_RECORD: return record_aw_count > marks.records;
      AT_DRAIN: return error_count > marks.errors;
      default: return 0;
    endcase
  endfunction

  // street job for a point
  task automatic point_job(output job_t job, input int slot, input int point);
    int mode = (point == AT_GROUPING) ? (($urandom_range(1) == 0) ? MODE_BALL : MODE_KNN) : MODE_FPS;
    make_group_job(job, slot, SCENE_STREET, 1500, 100, 773, mode, 16);
  endtask

  // arming before the doorbell
  task automatic prepare_point(job_t job, int point);
    u_dram.full_speed();
    reg_write(REG_CHECKPOINT, (point == AT_PAUSED) ? 32'h8000_0000 | PAUSE_AT : 0);
    u_dram.first_error_valid = 0;
    if (point == AT_DRAIN)
      u_dram.add_error(job.input_addr + 16 * 256, job.input_addr + 16 * longint'(job.n), 0, 1, 0,
                       CL_INGEST, RESP_SLVERR, 1);
    // hold write responses back, so that the request meets the record's open write
    if (point == AT_RECORD) begin
      u_dram.b_delay_min = 150;
      u_dram.b_delay_max = 150;
    end
  endtask

  // wait for the point
  task automatic reach_point(job_t job, int point, marks_t marks, output bit reached);
    int guard = 0;
    reached = 0;
    case (point)
      AT_SAMPLING: begin
        logic [31:0] value;
        wait_job_running(job.tag);
        do begin
          reg_read(REG_ITERATION, value);
          guard++;
        end while (value < 3 && guard < 100000);
        reached = value >= 3 && value < job.m - 1;
      end
      AT_GROUPING: wait_phase(job, PHASE_GROUP, reached);
      AT_PAUSED: begin
        wait_paused(PAUSE_AT, timeout_cycles);
        reached = 1;
      end
      default: begin
        while (!point_seen(point, marks) && guard < 2_000_000) begin
          @(posedge clk);
          guard++;
        end
        reached = point_seen(point, marks);
      end
    endcase
    check(reached, $sformatf("the job never reached the point %s", point_name(point)));
  endtask

  // quiet after a record
  task automatic expect_settled(string label);
    logic [31:0] value;
    longint unsigned requests = request_count;
    expect_no_record(1500);
    check(request_count == requests,
          $sformatf("%s: %0d memory requests with no job and no descriptor pending", label,
                    request_count - requests));
    reg_read(REG_STATUS, value);
    check(value[ST_ACTIVE] == 0 && value[ST_PAUSED] == 0 && value[6:4] == 0 && value[14:9] == 0,
          $sformatf("%s: STATUS %h after the record", label, value));
    reg_read(REG_IRQ_STATUS, value);
    check(value[IRQ_PAUSED] == 0, $sformatf("%s: IRQ_STATUS %h after the record", label, value));
  endtask

  // exact job of a random mode
  task automatic next_exact(int slot, string label);
    job_t job;
    int modes[3] = '{MODE_FPS, MODE_BALL, MODE_KNN};
    int splits[3] = '{773, 881, 665};
    u_dram.full_speed();
    u_dram.clear_errors();
    reg_write(REG_CHECKPOINT, 0);
    make_group_job(job, slot, SCENE_STREET, 600 + $urandom_range(600), 20 + $urandom_range(30),
                   splits[$urandom_range(2)], modes[$urandom_range(2)], 1 + $urandom_range(31));
    $display("%s: exact job", label);
    run_job(job);
  endtask

  // abort at each point
  task automatic test_abort_points();
    u_host.max_delay = 0;
    program_rings(8, 8);
    for (int point = 0; point <= AT_COUNT; point++) begin
      job_t job;
      cpl_t cpl;
      int serial;
      bit reached;
      bit twice = point == AT_COUNT;
      int at = twice ? AT_SAMPLING : point;
      marks_t marks;
      longint unsigned abort_start, abort_done;
      string label = twice ? "two aborts in sampling" : $sformatf("abort at %s", point_name(at));
      point_job(job, 2 * point, at);
      prepare_point(job, at);
      u_dram.first_error_valid = 0;
      serial = job_serial;
      marks = take_marks();
      submit(job);
      reach_point(job, at, marks, reached);
      abort_start = cycle;
      reg_write(REG_ABORT, 1);
      abort_done = cycle;
      if (twice) begin
        wait_cycles(20);
        reg_write(REG_ABORT, 1);
      end
      wait_record(cpl);
      if (cpl.status < 0) return;
      $display("%s: written at cycle %0d to %0d, record status %0d (%s), record address at %0d",
               label, abort_start, abort_done, cpl.status, status_name(cpl.status),
               record_aw_cycle);
      case (at)
        // the status is left open at these two points, so either is accepted
        AT_FETCH, AT_OUTPUT: begin
          if (cpl.status == STS_ABORTED) check_job(job, serial, cpl, STS_ABORTED);
          else check_job(job, serial, cpl);
        end
        AT_RECORD: begin
          check(abort_start >= record_aw_cycle,
                $sformatf("%s: the abort was written before the record's address", label));
          check_job(job, serial, cpl);
        end
        AT_DRAIN: begin
          logic [31:0] info;
          if (cpl.status == STS_ABORTED) check_job(job, serial, cpl, STS_ABORTED);
          else check_job(job, serial, cpl, STS_BUS, CL_INGEST);
          reg_read(REG_BUSERR_INFO, info);
          check(info[0] && info[3:1] == CL_INGEST && info[5:4] == RESP_SLVERR,
                $sformatf("%s: BUSERR_INFO %h, the first error was SLVERR to client %0d", label,
                          info, CL_INGEST));
        end
        default: check_job(job, serial, cpl, STS_ABORTED);
      endcase
      expect_settled(label);
      next_exact(2 * point + 1, $sformatf("after the %s", label));
    end
  endtask

  // registers at reset
  task automatic expect_reset_state(string label);
    reg_expect(REG_ID, ID_VALUE, {label, ": ID"});
    reg_expect(REG_VERSION, VERSION_VALUE, {label, ": VERSION"});
    reg_expect(REG_DRING_BASE_LO, 0, {label, ": DRING_BASE_LO"});
    reg_expect(REG_DRING_BASE_HI, 0, {label, ": DRING_BASE_HI"});
    reg_expect(REG_DRING_SIZE, 0, {label, ": DRING_SIZE"});
    reg_expect(REG_DRING_PROD, 0, {label, ": DRING_PROD"});
    reg_expect(REG_DRING_CONS, 0, {label, ": DRING_CONS"});
    reg_expect(REG_CRING_BASE_LO, 0, {label, ": CRING_BASE_LO"});
    reg_expect(REG_CRING_BASE_HI, 0, {label, ": CRING_BASE_HI"});
    reg_expect(REG_CRING_SIZE, 0, {label, ": CRING_SIZE"});
    reg_expect(REG_CRING_PROD, 0, {label, ": CRING_PROD"});
    reg_expect(REG_CRING_CONS, 0, {label, ": CRING_CONS"});
    reg_expect(REG_IRQ_STATUS, 0, {label, ": IRQ_STATUS"});
    reg_expect(REG_IRQ_ENABLE, 0, {label, ": IRQ_ENABLE"});
    reg_expect(REG_STATUS, 0, {label, ": STATUS"});
    reg_expect(REG_CHECKPOINT, 0, {label, ": CHECKPOINT"});
    reg_expect(REG_CPL_ERR_TAG, 0, {label, ": CPL_ERR_TAG"});
    reg_expect(REG_CPL_ERR_STATUS, 0, {label, ": CPL_ERR_STATUS"});
    reg_expect(REG_BUSERR_INFO, 0, {label, ": BUSERR_INFO"});
    reg_expect(REG_BUSERR_ADDR_LO, 0, {label, ": BUSERR_ADDR_LO"});
    reg_expect(REG_BUSERR_ADDR_HI, 0, {label, ": BUSERR_ADDR_HI"});
    reg_expect(REG_JOB_TAG, 0, {label, ": JOB_TAG"});
    reg_expect(REG_ITERATION, 0, {label, ": ITERATION"});
    reg_expect(REG_BUILD_TAG, 0, {label, ": BUILD_TAG"});
    reg_expect(REG_DBG_CTRL, 0, {label, ": DBG_CTRL"});
    reg_expect(REG_DBG_ADDR, 0, {label, ": DBG_ADDR"});
    reg_expect(REG_DBG_STATUS, 0, {label, ": DBG_STATUS"});
    reg_expect(REG_DBG_DATA0, 0, {label, ": DBG_DATA0"});
    reg_expect(REG_DBG_DATA1, 0, {label, ": DBG_DATA1"});
    reg_expect(REG_DBG_DATA2, 0, {label, ": DBG_DATA2"});
    for (int i = 0; i < 16; i++)
      reg_expect(REG_PERF + 12'(4 * i), 0, $sformatf("%s: PERF[%0d]", label, i));
  endtask

  // reset at each point
  task automatic test_reset_points();
    logic [31:0] value;
    u_host.max_delay = 0;
    for (int point = 0; point < AT_COUNT; point++) begin
      job_t job;
      bit reached;
      marks_t marks;
      longint unsigned requests;
      string label = $sformatf("reset at %s", point_name(point));
      program_rings(8, 8);
      point_job(job, 2 * point, point);
      prepare_point(job, point);
      marks = take_marks();
      submit(job);
      reach_point(job, point, marks, reached);
      $display("%s: cycle %0d", label, cycle);
      apply_reset(2 + $urandom_range(8));
      requests = request_count;
      u_dram.full_speed();
      u_dram.clear_errors();
      if (point % 2 == 0) begin
        first_write(1 + point / 2 % SLAVE_CLOSED_EDGES, REG_CRING_BASE_LO, 32'h0003_5A60, label);
        reg_expect(REG_CRING_BASE_LO, 32'h0003_5A60,
                   {label, ": CRING_BASE_LO written in the first cycle"});
        reg_write(REG_CRING_BASE_LO, 0);
      end else begin
        first_read(1 + point / 2 % SLAVE_CLOSED_EDGES, REG_ID, value, label);
        check(value == ID_VALUE, $sformatf("%s: ID reads %h in the first cycle", label, value));
      end
      expect_reset_state(label);
      check(irq === 1'b0, {label, ": interrupt high after reset"});
      check(qacceptn === 1'b1 && qdeny === 1'b0, {label, ": Q-Channel not in run after reset"});
      wait_cycles(500);
      check(request_count == requests,
            $sformatf("%s: %0d memory requests after reset with no doorbell", label,
                      request_count - requests));
      program_rings(8, 8);
      next_exact(2 * point + 1, {"after the ", label});
    end
  endtask

  // quiescence request at each point
  task automatic test_qchan_points();
    bit accepted;
    u_host.max_delay = 0;
    program_rings(8, 8);
    for (int point = 0; point < AT_COUNT; point++) begin
      job_t job;
      cpl_t cpl;
      int serial;
      bit reached;
      marks_t marks;
      string label = $sformatf("request at %s", point_name(point));
      point_job(job, 2 * point, point);
      prepare_point(job, point);
      serial = job_serial;
      marks = take_marks();
      submit(job);
      reach_point(job, point, marks, reached);
      u_qch.request(accepted);
      $display("%s: answered at cycle %0d, %s", label, cycle, accepted ? "accepted" : "denied");
      check(!accepted, {label, ": quiescence accepted while a job is in flight"});
      if (accepted) u_qch.leave();
      if (point == AT_PAUSED) begin
        reg_write(REG_CHECKPOINT, 0);
        reg_write(REG_RESUME, 1);
      end
      wait_record(cpl);
      if (cpl.status < 0) return;
      check_job(job, serial, cpl, (point == AT_DRAIN) ? STS_BUS : -1, CL_INGEST);
      u_dram.full_speed();
      u_dram.clear_errors();
      wait_cycles(20);
      u_qch.request(accepted);
      check(accepted, {label, ": quiescence denied once the job had ended"});
      if (accepted) u_qch.leave();
    end
    qchan_idle_cases();
    qchan_hold();
    qchan_wait_access();
    qchan_open_access();
    next_exact(40, "after the Q-Channel cases");
  endtask

  // quiescence without a running job
  task automatic qchan_idle_cases();
    job_t first, second;
    cpl_t cpl;
    int serial_first, serial_second;
    bit accepted;
    logic [31:0] value;

    // descriptor held back by a full ring
    apply_reset(4);
    program_rings(8, 2);
    make_group_job(first, 20, SCENE_STREET, 800, 30, 773, MODE_FPS, 16);
    make_group_job(second, 21, SCENE_STREET, 800, 30, 881, MODE_FPS, 16);
    serial_first = job_serial;
    post_desc(first);
    serial_second = job_serial;
    post_desc(second);
    ring_doorbell();
    wait_record(cpl, 0, 0);
    check_job(first, serial_first, cpl);
    wait_cycles(300);
    reg_read(REG_DRING_CONS, value);
    check(value == (dring_prod + dring_size - 1) % dring_size,
          $sformatf("DRING_CONS %0d with the completion ring full", value));
    check(qactive === 1'b1, "QACTIVE low with a descriptor pending");
    u_qch.request(accepted);
    check(!accepted, "quiescence accepted with a descriptor pending");
    if (accepted) u_qch.leave();
    cring_cons = (cring_cons + 1) % cring_size;
    reg_write(REG_CRING_CONS, cring_cons);
    wait_record(cpl);
    check_job(second, serial_second, cpl);

    // open debug read
    program_rings(8, 8);
    wait_cycles(20);
    reg_write(REG_DBG_ADDR, 16 * 7 + 3);
    reg_write(REG_DBG_CTRL, DBG_DIST);
    reg_read(REG_DBG_STATUS, value);
    check(value[0], $sformatf("DBG_STATUS %h, the page distance read is not busy", value));
    u_qch.request(accepted);
    check(!accepted, "quiescence accepted with a debug read open");
    if (accepted) u_qch.leave();
    do reg_read(REG_DBG_STATUS, value); while (value[0]);

    // halted queue, pending then empty
    make_group_job(first, 22, SCENE_STREET, 800, 30, 665, MODE_FPS, 16);
    make_group_job(second, 23, SCENE_STREET, 800, 30, 773, MODE_FPS, 16);
    dram_fill(cring_base + 32 * longint'(cring_cons), 32, POISON);
    u_dram.add_error(cring_base + 32 * longint'(cring_cons),
                     cring_base + 32 * longint'(cring_cons) + 31, 0, 0, 1, CL_OUT, RESP_SLVERR, 1);
    serial_first = job_serial;
    post_desc(first);
    serial_second = job_serial;
    post_desc(second);
    ring_doorbell();
    do begin
      wait_cycles(64);
      reg_read(REG_STATUS, value);
    end while (!value[ST_HALTED] && cycle - doorbell_cycle < 1_000_000);
    check(value[ST_HALTED], "the queue did not halt after the failed record");
    wait_cycles(100);
    u_qch.request(accepted);
    check(!accepted, "quiescence accepted with the queue halted and the next job in the build slot");
    if (accepted) u_qch.leave();
    u_dram.clear_errors();
    reg_write(REG_IRQ_STATUS, 32'h2);
    wait_record(cpl);
    check(cpl.tag == second.tag, $sformatf("record tag %h after the halt, expected %h", cpl.tag,
                                          second.tag));
    check_job(second, serial_second, cpl);
    make_group_job(first, 24, SCENE_STREET, 800, 30, 881, MODE_FPS, 16);
    dram_fill(cring_base + 32 * longint'(cring_cons), 32, POISON);
    u_dram.add_error(cring_base + 32 * longint'(cring_cons),
                     cring_base + 32 * longint'(cring_cons) + 31, 0, 0, 1, CL_OUT, RESP_SLVERR, 1);
    submit(first);
    do begin
      wait_cycles(64);
      reg_read(REG_STATUS, value);
    end while (!value[ST_HALTED] && cycle - doorbell_cycle < 1_000_000);
    check(value[ST_HALTED], "the queue did not halt after the second failed record");
    wait_cycles(300);
    u_qch.request(accepted);
    check(accepted, "quiescence denied with the queue halted and nothing pending");
    if (accepted) u_qch.leave();
    u_dram.clear_errors();
    reg_write(REG_IRQ_STATUS, 32'h2);
  endtask

  // request held low after a deny
  task automatic qchan_hold();
    job_t first, second;
    cpl_t cpl;
    int serial_first, serial_second;
    longint unsigned fetches;
    logic [31:0] value;
    int guard = 0;
    program_rings(8, 8);
    make_group_job(first, 25, SCENE_STREET, 1500, 80, 773, MODE_FPS, 16);
    make_group_job(second, 26, SCENE_STREET, 900, 40, 881, MODE_KNN, 12);
    serial_first = job_serial;
    post_desc(first);
    serial_second = job_serial;
    post_desc(second);
    ring_doorbell();
    wait_job_running(first.tag);
    @(posedge clk);
    u_qch.qreqn <= 1'b0;
    while (qdeny !== 1'b1 && qacceptn !== 1'b0 && guard < 1000) begin
      @(posedge clk);
      guard++;
    end
    check(qdeny === 1'b1, "held request not denied while a job runs");
    fetches = fetch_count;
    wait_record(cpl);
    check_job(first, serial_first, cpl);
    wait_cycles(2000);
    reg_read(REG_DRING_CONS, value);
    check(value == (dring_prod + dring_size - 1) % dring_size && fetch_count == fetches,
          $sformatf("descriptor fetched with the request low (DRING_CONS %0d, %0d fetches)", value,
                    fetch_count - fetches));
    check(qactive === 1'b1, "QACTIVE low with a descriptor pending and the request low");
    check(qdeny === 1'b1, "deny withdrawn while the request stands");
    @(posedge clk);
    u_qch.qreqn <= 1'b1;
    guard = 0;
    while (qdeny !== 1'b0 && guard < 1000) begin
      @(posedge clk);
      guard++;
    end
    wait_record(cpl);
    check(cpl.tag == second.tag, $sformatf("record tag %h, expected %h", cpl.tag, second.tag));
    check_job(second, serial_second, cpl);
  endtask

  // write waiting while stopped
  task automatic qchan_wait_access();
    job_t job;
    cpl_t cpl;
    int serial;
    bit accepted;
    bit ready_seen = 0;
    bit active_low = 0;
    longint unsigned fetches;
    program_rings(8, 8);
    make_group_job(job, 27, SCENE_STREET, 900, 40, 665, MODE_BALL, 16);
    serial = job_serial;
    post_desc(job);
    u_qch.wake_on_active = 0;
    u_qch.request(accepted);
    check(accepted, "quiescence denied while idle");
    if (accepted) begin
      fetches = fetch_count;
      fork
        ring_doorbell();
        begin
          wait (s_axil_awvalid === 1'b1);
          repeat (400) begin
            @(negedge clk);
            if (s_axil_awready === 1'b1 || s_axil_wready === 1'b1) ready_seen = 1;
            if (qactive !== 1'b1) active_low = 1;
          end
          check(!ready_seen, "a register write taken in the stopped state");
          check(!active_low, "QACTIVE low with a register write waiting");
          check(fetch_count == fetches, "descriptor fetched in the stopped state");
          u_qch.leave();
        end
      join
    end else begin
      ring_doorbell();
    end
    u_qch.wake_on_active = 1;
    wait_record(cpl);
    check_job(job, serial, cpl);
  endtask

  // register response not taken
  task automatic qchan_open_access();
    bit accepted;
    logic [31:0] value;
    u_host.lock();
    u_host.writes_open++;
    @(posedge clk);
    u_host.awvalid <= 1'b1;
    u_host.awaddr <= REG_IRQ_ENABLE;
    u_host.wvalid <= 1'b1;
    u_host.wdata <= 32'h0000_0005;
    u_host.wstrb <= 4'hf;
    fork
      begin
        do @(posedge clk); while (!s_axil_awready);
        u_host.awvalid <= 1'b0;
      end
      begin
        do @(posedge clk); while (!s_axil_wready);
        u_host.wvalid <= 1'b0;
      end
    join
    do @(posedge clk); while (!s_axil_bvalid);
    u_qch.request(accepted);
    check(!accepted, "quiescence accepted with a write response not taken");
    if (accepted) u_qch.leave();
    u_host.bready <= 1'b1;
    @(posedge clk);
    u_host.bready <= 1'b0;
    u_host.writes_open--;

    u_host.reads_open++;
    @(posedge clk);
    u_host.arvalid <= 1'b1;
    u_host.araddr <= REG_IRQ_ENABLE;
    do @(posedge clk); while (!s_axil_arready);
    u_host.arvalid <= 1'b0;
    do @(posedge clk); while (!s_axil_rvalid);
    u_qch.request(accepted);
    check(!accepted, "quiescence accepted with read data not taken");
    if (accepted) u_qch.leave();
    u_host.rready <= 1'b1;
    @(posedge clk);
    value = s_axil_rdata;
    u_host.rready <= 1'b0;
    u_host.reads_open--;
    u_host.unlock();
    check(value == 32'h5, $sformatf("IRQ_ENABLE reads %h after the held accesses", value));
    reg_write(REG_IRQ_ENABLE, 32'hf);
    wait_cycles(20);
    u_qch.request(accepted);
    check(accepted, "quiescence denied after the held accesses were answered");
    if (accepted) u_qch.leave();
  endtask

  // doorbell racing abort
  task automatic test_doorbell_abort();
    job_t first, second;
    cpl_t cpl;
    int serial_first, serial_second;
    logic [31:0] value;
    int outcomes[string];
    u_host.max_delay = 0;
    u_dram.full_speed();
    program_rings(8, 8);

    // both orders during sampling
    for (int order = 0; order < 2; order++) begin
      make_group_job(first, 4 * order, SCENE_STREET, 1500, 100, 773, MODE_FPS, 16);
      make_group_job(second, 4 * order + 1, SCENE_STREET, 900, 40, 881, MODE_BALL, 16);
      serial_first = job_serial;
      submit(first);
      begin
        int guard = 0;
        wait_job_running(first.tag);
        do begin
          reg_read(REG_ITERATION, value);
          guard++;
        end while (value < 3 && guard < 100000);
      end
      serial_second = job_serial;
      post_desc(second);
      if (order == 0) begin
        ring_doorbell();
        reg_write(REG_ABORT, 1);
      end else begin
        reg_write(REG_ABORT, 1);
        ring_doorbell();
      end
      wait_record(cpl);
      check_job(first, serial_first, cpl, STS_ABORTED);
      wait_record(cpl);
      check(cpl.tag == second.tag, $sformatf("record tag %h, expected %h", cpl.tag, second.tag));
      check_job(second, serial_second, cpl);
      expect_settled($sformatf("doorbell and abort in order %0d", order));
    end

    // abort after an idle doorbell
    for (int delay = 0; delay <= 240; delay += 20) begin
      longint unsigned abort_start, abort_done, fetch_at;
      longint unsigned fetches;
      make_group_job(second, 8 + delay / 20, SCENE_STREET, 600, 20, 773, MODE_FPS, 16);
      serial_second = job_serial;
      post_desc(second);
      fetches = fetch_count;
      ring_doorbell();
      wait_cycles(delay);
      abort_start = cycle;
      reg_write(REG_ABORT, 1);
      abort_done = cycle;
      wait_record(cpl);
      fetch_at = (fetch_count > fetches) ? fetch_cycles[fetch_cycles.size() - (fetch_count - fetches)]
                                        : 0;
      $display("abort %0d cycles after the doorbell: written %0d to %0d, fetch at %0d, status %0d",
               delay, abort_start, abort_done, fetch_at, cpl.status);
      tally(outcomes, $sformatf("idle %s", status_name(cpl.status)));
      if (abort_done + 2 < fetch_at)
        check(cpl.status != STS_ABORTED,
              $sformatf("job aborted by a write answered at %0d, before its fetch at %0d",
                        abort_done, fetch_at));
      if (cpl.status == STS_ABORTED) check_job(second, serial_second, cpl, STS_ABORTED);
      else check_job(second, serial_second, cpl);
      expect_settled($sformatf("abort %0d cycles after the doorbell", delay));
    end

    // abort swept over a job's end
    begin
      longint unsigned reference;
      make_group_job(first, 30, SCENE_STREET, 700, 25, 773, MODE_FPS, 16);
      make_group_job(second, 31, SCENE_STREET, 700, 25, 665, MODE_FPS, 16);
      u_dram.prefer_write = 0;
      serial_first = job_serial;
      post_desc(first);
      serial_second = job_serial;
      post_desc(second);
      ring_doorbell();
      wait_record(cpl);
      check_job(first, serial_first, cpl);
      reference = record_aw_cycle - doorbell_cycle;
      wait_record(cpl);
      check_job(second, serial_second, cpl);
      $display("reference: first record address %0d cycles after the doorbell", reference);
      for (int offset = -80; offset <= 260; offset += 10) begin
        longint unsigned abort_start, abort_done, first_record, second_fetch;
        longint unsigned fetches;
        logic [31:0] build_tag, status;
        bit second_started, second_untouched;
        cpl_t second_cpl;
        first.tag = $urandom;
        second.tag = $urandom;
        u_dram.prefer_write = 0;
        serial_first = job_serial;
        post_desc(first);
        serial_second = job_serial;
        post_desc(second);
        fetches = fetch_count;
        ring_doorbell();
        wait_cycles(int'(reference) + offset);

        // the next job has started once it holds the build slot without a region wait, or has left it
        reg_read(REG_BUILD_TAG, build_tag);
        reg_read(REG_STATUS, status);
        second_started = build_tag == second.tag && !(status[ST_BUILD_BUSY] && status[ST_REGION_WAIT]);
        abort_start = cycle;
        reg_write(REG_ABORT, 1);
        abort_done = cycle;

        // with its sample list unwritten the next job is short of its cut-off
        second_untouched = dram_read32(second.sample_addr) == POISON;
        wait_record(cpl);
        first_record = record_aw_cycle;
        wait_record(second_cpl);
        second_fetch = (fetch_count >= fetches + 2) ?
                       fetch_cycles[fetch_cycles.size() - (fetch_count - fetches - 1)] : 0;
        $display("offset %0d: abort %0d to %0d, first record address %0d, second fetch %0d%s, status %0d then %0d",
                 offset, abort_start, abort_done, first_record, second_fetch,
                 second_started ? " and started" : "", cpl.status, second_cpl.status);
        tally(outcomes, $sformatf("end %s then %s", status_name(cpl.status),
                                  status_name(second_cpl.status)));
        check(cpl.tag == first.tag && second_cpl.tag == second.tag,
              $sformatf("records %h and %h out of ring order", cpl.tag, second_cpl.tag));
        if (abort_start > first_record + 1)
          check(cpl.status != STS_ABORTED,
                $sformatf("offset %0d: job aborted by a write that began after its record's address",
                          offset));
        if (abort_done + 2 < second_fetch)
          check(second_cpl.status != STS_ABORTED,
                $sformatf("offset %0d: next job aborted by a write answered before its fetch",
                          offset));
        if (second_started && second_untouched)
          check(second_cpl.status == STS_ABORTED,
                $sformatf("offset %0d: next job had started before the abort and ended with status %0d",
                          offset, second_cpl.status));
        if (cpl.status == STS_ABORTED) check_job(first, serial_first, cpl, STS_ABORTED);
        else check_job(first, serial_first, cpl);
        if (second_cpl.status == STS_ABORTED) check_job(second, serial_second, second_cpl, STS_ABORTED);
        else check_job(second, serial_second, second_cpl);
        expect_settled($sformatf("abort at offset %0d", offset));
      end
    end
    foreach (outcomes[name]) $display("outcome %s: %0d runs", name, outcomes[name]);
    next_exact(60, "after the doorbell and abort cases");
  endtask

  // register writes during a job
  task automatic test_job_reg_writes();
    job_t job, second, stray;
    cpl_t cpl;
    int serial, serial_second;
    logic [31:0] value, prod_before;
    logic [11:0] read_only[] = '{REG_ID, REG_VERSION, REG_DRING_CONS, REG_CRING_PROD, REG_STATUS,
                                REG_CPL_ERR_TAG, REG_CPL_ERR_STATUS, REG_BUSERR_INFO,
                                REG_BUSERR_ADDR_LO, REG_BUSERR_ADDR_HI, REG_JOB_TAG, REG_ITERATION,
                                REG_BUILD_TAG, REG_DBG_STATUS, REG_DBG_DATA0, REG_DBG_DATA1,
                                REG_DBG_DATA2};
    longint unsigned old_base;
    u_host.max_delay = 0;
    u_dram.full_speed();
    program_rings(8, 8);

    // writes without effect
    make_group_job(job, 0, SCENE_STREET, 2000, 150, 773, MODE_FPS, 16);
    reg_write(REG_CHECKPOINT, 32'h8000_0000 | 60);
    reg_read(REG_CRING_PROD, prod_before);
    serial = job_serial;
    submit(job);
    wait_job_running(job.tag);
    reg_write(REG_RESUME, 1);
    reg_read(REG_ITERATION, value);
    check(value < 60, $sformatf("iteration %0d already past the checkpoint at the test's writes",
                                value));
    foreach (read_only[i]) reg_write(read_only[i], 32'hFFFF_FFFF);
    for (int i = 0; i < 16; i++) reg_write(REG_PERF + 12'(4 * i), 32'hFFFF_FFFF);
    reg_write(REG_ABORT, 32'hFFFF_FFFE);
    u_host.write32(REG_ABORT, 32'hFFFF_FFFF, 4'b1110);
    reg_write(REG_IRQ_STATUS, 32'h0000_0005);
    reg_expect(REG_ID, ID_VALUE, "ID written during a job");
    reg_expect(REG_VERSION, VERSION_VALUE, "VERSION written during a job");
    reg_expect(REG_JOB_TAG, job.tag, "JOB_TAG written during a job");
    reg_expect(REG_BUILD_TAG, job.tag, "BUILD_TAG written during a job");
    reg_read(REG_STATUS, value);
    check(value[ST_ACTIVE] && !value[ST_PAUSED] && !value[ST_HALTED],
          $sformatf("STATUS %h after the writes", value));

    // fetched slot reused
    reg_read(REG_DRING_CONS, value);
    check(value == dring_prod, $sformatf("DRING_CONS %0d while the job runs, expected %0d", value,
                                         dring_prod));
    dram_fill(dring_base + 64 * longint'((dring_prod + dring_size - 1) % dring_size), 64,
              32'hFFFF_FFFF);

    // checkpoints and resume
    wait_paused(60, timeout_cycles);
    reg_expect(REG_ITERATION, 60, "ITERATION at the pause");

    // unstrobed resume
    u_host.write32(REG_RESUME, 32'hFFFF_FFFF, 4'b1110);
    wait_cycles(300);
    reg_read(REG_STATUS, value);
    check(value[ST_ACTIVE] && value[ST_PAUSED],
          $sformatf("STATUS %h after RESUME with byte 0 unstrobed", value));
    reg_expect(REG_ITERATION, 60, "ITERATION after RESUME with byte 0 unstrobed");
    reg_write(REG_CHECKPOINT, 32'h8000_0000 | 61);
    reg_write(REG_RESUME, 1);
    wait_paused(61, timeout_cycles);
    reg_expect(REG_ITERATION, 61, "ITERATION at the pause on the next iteration");
    reg_write(REG_CHECKPOINT, 0);
    reg_write(REG_RESUME, 1);
    wait_record(cpl);
    check_job(job, serial, cpl);
    reg_read(REG_CRING_PROD, value);
    check(value == (prod_before + 1) % cring_size,
          $sformatf("CRING_PROD %0d after one record, expected %0d", value,
                    (prod_before + 1) % cring_size));
    expect_settled("writes during a job");

    // ring moved with nothing pending
    make_group_job(job, 2, SCENE_STREET, 1500, 100, 881, MODE_FPS, 16);
    make_group_job(second, 3, SCENE_STREET, 900, 40, 665, MODE_KNN, 16);
    serial = job_serial;
    submit(job);
    wait_job_running(job.tag);
    old_base = dring_base;
    dring_base = DRING_DEFAULT + 40'h8000;
    reg_write(REG_DRING_BASE_LO, dring_base[31:0]);
    reg_write(REG_DRING_BASE_HI, 32'(dring_base[39:32]));
    reg_write(REG_DRING_SIZE, 16);
    dring_size = 16;
    stray = second;
    stray.mode = 3;
    stray.tag = 32'h0BAD_0BAD;
    for (int word = 0; word < 16; word++)
      dram_write32(old_base + 64 * longint'(dring_prod) + 4 * word, desc_word(stray, word));
    serial_second = job_serial;
    post_desc(second);
    ring_doorbell();
    wait_record(cpl);
    check_job(job, serial, cpl);
    wait_record(cpl);
    check(cpl.tag == second.tag,
          $sformatf("record tag %h, expected %h from the moved ring", cpl.tag, second.tag));
    check_job(second, serial_second, cpl);
    dring_base = DRING_DEFAULT;
    program_rings(8, 8);
    next_exact(4, "after the ring move");
  endtask

  // completion ring of four slots
  task automatic test_cring_wrap();
    job_t jobs[6];
    int serials[6];
    cpl_t cpl;
    logic [31:0] value;
    longint unsigned fetches;
    bit accepted;
    u_host.max_delay = 0;
    u_dram.full_speed();
    program_rings(8, 4);
    check(cring_cons == 0 && dring_prod == 0, "rings not at index zero");
    for (int j = 0; j < 6; j++) begin
      make_group_job(jobs[j], j, SCENE_STREET, 600 + 100 * j, 20 + j, 773, (j % 3), 8);
      jobs[j].tag = 32'hC41C_0000 + j;
      serials[j] = job_serial;
      post_desc(jobs[j]);
    end
    fetches = fetch_count;
    ring_doorbell();

    // full after three records
    do begin
      wait_cycles(64);
      reg_read(REG_CRING_PROD, value);
    end while (value != 3 && cycle - doorbell_cycle < 2_000_000);
    wait_cycles(3000);
    reg_expect(REG_CRING_PROD, 3, "CRING_PROD with the ring full");
    reg_expect(REG_DRING_CONS, 3, "DRING_CONS with the ring full");
    check(fetch_count - fetches == 3, $sformatf("%0d fetches with the ring full",
                                                fetch_count - fetches));
    check(qactive === 1'b1, "QACTIVE low with descriptors pending");
    check(irq === 1'b1, "interrupt low with records unread");
    for (int j = 0; j < 3; j++) begin
      cpl = read_record(j);
      check(cpl.tag == jobs[j].tag, $sformatf("slot %0d has tag %h, expected %h", j, cpl.tag,
                                              jobs[j].tag));
      check_job(jobs[j], serials[j], cpl);
    end
    u_qch.request(accepted);
    check(!accepted, "quiescence accepted with descriptors pending");
    if (accepted) u_qch.leave();

    // abort with no job running
    reg_write(REG_ABORT, 1);
    wait_cycles(200);

    // one freed slot, one job
    reg_write(REG_CRING_CONS, 1);
    do begin
      wait_cycles(64);
      reg_read(REG_CRING_PROD, value);
    end while (value != 0 && cycle - doorbell_cycle < 4_000_000);
    wait_cycles(3000);
    reg_expect(REG_CRING_PROD, 0, "CRING_PROD after it wrapped");
    reg_expect(REG_DRING_CONS, 4, "DRING_CONS after one slot was freed");
    check(fetch_count - fetches == 4, $sformatf("%0d fetches after one slot was freed",
                                                fetch_count - fetches));
    cpl = read_record(3);
    check(cpl.tag == jobs[3].tag, $sformatf("slot 3 has tag %h, expected %h", cpl.tag, jobs[3].tag));
    check_job(jobs[3], serials[3], cpl);

    // remaining jobs
    reg_write(REG_CRING_CONS, 0);
    cring_cons = 0;
    for (int j = 4; j < 6; j++) begin
      wait_record(cpl);
      check(cpl.tag == jobs[j].tag, $sformatf("record tag %h, expected %h", cpl.tag, jobs[j].tag));
      check_job(jobs[j], serials[j], cpl);
    end
    reg_expect(REG_CRING_PROD, 2, "CRING_PROD at the end");
    reg_read(REG_IRQ_STATUS, value);
    check(!value[IRQ_CPL], $sformatf("IRQ_STATUS %h with every record read", value));
    expect_settled("completion ring wrap");
  endtask

  // debug window
  task automatic test_debug_window();
    job_t job, failed;
    cpl_t cpl;
    int serial;
    logic [95:0] data;
    logic [31:0] value, pattern;
    longint unsigned reads;
    int page, slot;
    bit ok;
    u_host.max_delay = 0;
    u_dram.full_speed();
    program_rings(8, 8);
    make_group_job(job, 0, SCENE_STREET, 1000, 40, 773, MODE_FPS, 16);
    run_job(job);

    // page distance of the last job
    page = $urandom_range(300);
    slot = $urandom_range(15);
    pattern = $urandom;
    dram_write32(job.page_dist_addr + 64 * longint'(page) + 4 * slot, pattern);
    dbg_expect(DBG_DIST, 16 * page + slot, data);
    check(data[31:0] == pattern, $sformatf("page distance entry %0d reads %h, memory holds %h",
                                           16 * page + slot, data[31:0], pattern));

    // select written while busy
    page = $urandom_range(300);
    slot = $urandom_range(15);
    pattern = $urandom;
    dram_write32(job.page_dist_addr + 64 * longint'(page) + 4 * slot, pattern);
    reads = u_dram.read_bursts[CL_DESC];
    reg_write(REG_DBG_ADDR, 16 * page + slot);
    reg_write(REG_DBG_CTRL, DBG_DIST);
    reg_read(REG_DBG_STATUS, value);
    check(value[0], $sformatf("DBG_STATUS %h right after the page distance read started", value));
    reg_read(REG_STATUS, value);
    check(value[8], $sformatf("STATUS %h does not show the debug read busy", value));
    reg_write(REG_DBG_CTRL, DBG_PAGE_BOX);
    do reg_read(REG_DBG_STATUS, value); while (value[0]);
    check(value[1] && !value[2] && !value[3], $sformatf("DBG_STATUS %h after the read", value));
    reg_expect(REG_DBG_DATA0, pattern, "DBG_DATA0 after a select change while busy");
    reg_expect(REG_DBG_CTRL, DBG_PAGE_BOX, "DBG_CTRL written while busy");
    wait_cycles(300);
    check(u_dram.read_bursts[CL_DESC] - reads == 1,
          $sformatf("%0d debug reads on the bus for one started read",
                    u_dram.read_bursts[CL_DESC] - reads));
    reg_read(REG_STATUS, value);
    check(!value[8], $sformatf("STATUS %h shows a debug read busy after it ended", value));

    // descriptor fetch error
    reg_expect(REG_BUSERR_INFO, 0, "BUSERR_INFO after a clean job");
    make_group_job(failed, 1, SCENE_STREET, 800, 30, 881, MODE_FPS, 16);
    u_dram.add_error(dring_base + 64 * longint'(dring_prod),
                     dring_base + 64 * longint'(dring_prod) + 63, 0, 1, 0, CL_DESC, RESP_DECERR, 1);
    serial = job_serial;
    submit(failed);
    wait_record(cpl);
    check_job(failed, serial, cpl, STS_BUS, CL_DESC);
    u_dram.clear_errors();
    reg_expect(REG_BUSERR_INFO, 0, "BUSERR_INFO after a descriptor fetch error");
    reg_read(REG_IRQ_STATUS, value);
    check(value[IRQ_DESC_ERR], $sformatf("IRQ_STATUS %h lacks the fetch error bit", value));
    u_host.write32(REG_IRQ_STATUS, 32'hFFFF_FFFF, 4'b1110);
    reg_read(REG_IRQ_STATUS, value);
    check(value[IRQ_DESC_ERR],
          $sformatf("IRQ_STATUS %h, the fetch error bit cleared with byte 0 unstrobed", value));
    reg_read(REG_STATUS, value);
    check(!value[ST_HALTED], $sformatf("STATUS %h, the queue halted after a fetch error", value));
    page = $urandom_range(100);
    slot = $urandom_range(15);
    pattern = $urandom;
    dram_write32(64 * longint'(page) + 4 * slot, pattern);
    dbg_expect(DBG_DIST, 16 * page + slot, data);
    check(data[31:0] == pattern,
          $sformatf("page distance entry %0d after a fetch error reads %h, address %h holds %h",
                    16 * page + slot, data[31:0], 64 * page + 4 * slot, pattern));

    // failed debug read
    u_dram.add_error(0, 64 * 16384, 0, 1, 0, CL_DESC, RESP_SLVERR, 1);
    dbg_read(DBG_DIST, 16 * page + slot, data, ok);
    reg_read(REG_DBG_STATUS, value);
    check(!ok && value[3], $sformatf("DBG_STATUS %h after a failed debug read", value));
    u_dram.clear_errors();
    reg_expect(REG_BUSERR_INFO, 0, "BUSERR_INFO after a failed debug read");

    // queue runs with the flag set
    make_group_job(job, 2, SCENE_STREET, 900, 40, 665, MODE_BALL, 16);
    run_job(job);
    reg_read(REG_IRQ_STATUS, value);
    check(value[IRQ_DESC_ERR], $sformatf("IRQ_STATUS %h, the fetch error bit cleared by itself",
                                         value));
    reg_write(REG_IRQ_STATUS, 32'h8);
    reg_read(REG_IRQ_STATUS, value);
    check(!value[IRQ_DESC_ERR], $sformatf("IRQ_STATUS %h after the fetch error was cleared", value));
  endtask

  // failed record write
  task automatic test_cpl_error_fields();
    job_t job, next;
    cpl_t cpl;
    int serial, serial_next;
    logic [31:0] value;
    longint unsigned slot_addr;
    u_host.max_delay = 0;
    u_dram.full_speed();
    program_rings(8, 8);
    for (int round = 0; round < 2; round++) begin
      int client = round ? CL_DESC : CL_INGEST;
      make_group_job(job, 2 * round, SCENE_STREET, 1200, 40, 773, MODE_FPS, 16);
      make_group_job(next, 2 * round + 1, SCENE_STREET, 800, 30, 881, MODE_KNN, 8);
      slot_addr = cring_base + 32 * longint'(cring_cons);
      dram_fill(slot_addr, 32, POISON);
      u_dram.add_error(slot_addr, slot_addr + 31, 0, 0, 1, CL_OUT, RESP_DECERR, 1);
      if (client == CL_INGEST)
        u_dram.add_error(job.input_addr + 16 * 128, job.input_addr + 16 * longint'(job.n), 0, 1, 0,
                         CL_INGEST, RESP_SLVERR, 1);
      else
        u_dram.add_error(dring_base + 64 * longint'(dring_prod),
                         dring_base + 64 * longint'(dring_prod) + 63, 0, 1, 0, CL_DESC, RESP_SLVERR,
                         1);
      serial = job_serial;
      post_desc(job);
      serial_next = job_serial;
      post_desc(next);
      ring_doorbell();
      do begin
        wait_cycles(64);
        reg_read(REG_IRQ_STATUS, value);
      end while (!value[IRQ_CPL_ERR] && cycle - doorbell_cycle < 1_000_000);
      check(value[IRQ_CPL_ERR], "completion write error not flagged");
      reg_expect(REG_CPL_ERR_TAG, (client == CL_DESC) ? 0 : job.tag, "CPL_ERR_TAG");
      reg_expect(REG_CPL_ERR_STATUS, STS_BUS | (client << 8), "CPL_ERR_STATUS");
      reg_read(REG_STATUS, value);
      check(value[ST_HALTED], $sformatf("STATUS %h, the queue is not halted", value));
      reg_read(REG_CRING_PROD, value);
      check(value == cring_cons, $sformatf("CRING_PROD %0d after the failed record, expected %0d",
                                           value, cring_cons));
      u_dram.clear_errors();
      reg_write(REG_IRQ_STATUS, 32'h2);
      wait_record(cpl);
      check(cpl.tag == next.tag, $sformatf("record tag %h, expected %h", cpl.tag, next.tag));
      check_job(next, serial_next, cpl);
      expect_settled($sformatf("failed record of a %s", (client == CL_DESC) ? "fetch error" : "bus error"));
    end
  endtask

  task automatic run_driver_test(string name, output bit found);
    found = 1;
    case (name)
      "abort_points": test_abort_points();
      "reset_points": test_reset_points();
      "qchan_points": test_qchan_points();
      "doorbell_abort": test_doorbell_abort();
      "job_reg_writes": test_job_reg_writes();
      "cring_wrap": test_cring_wrap();
      "debug_window": test_debug_window();
      "cpl_error_fields": test_cpl_error_fields();
      default: found = 0;
    endcase
  endtask
