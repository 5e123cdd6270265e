// tests of tb_hfps_regs, included inside the module

function automatic desc_words_t base_desc();
  desc_words_t w;
  for (int i = 0; i < 16; i++) w[i] = 0;
  w[0] = 1 | (7 << 8) | (7 << 12) | (3 << 16) | (8'hFD << 24);
  w[1] = 1000;
  w[2] = 10;
  w[3] = 5;
  w[4] = 16;
  w[5] = 12345;
  w[6] = {16'hFF9C, 16'hFF9C};
  w[7] = 0;
  w[8] = $urandom;
  for (int i = 9; i < 15; i++) w[i] = $urandom;
  w[10] = w[10] & 32'hFFFF_FFF0;
  w[11] = w[11] & 32'hFFFF_FFF0;
  return w;
endfunction

task automatic standard_rings(input int dsize = 4, input int csize = 4);
  setup_rings(random_base(6), dsize, random_base(5), csize);
  h_prod = m_dring_prod;
endtask

task automatic run_one(input desc_words_t w, input int limit = 3000);
  int target;
  if (ring_inc(m_cring_prod, m_cring_size) == m_cring_cons) consume_all();
  target = m_cpls + 1;
  post_desc(w);
  wait_for("completion", m_cpls, target, limit);
endtask

task automatic check_irq_line();
  idle(3);
  expect_eq("irq", irq, |(model_irq_status() & m_irq_enable));
endtask

// reset values, readies in reset, first-cycle access, reset in mid-access
task automatic test_reset();
  logic [31:0] data;

  check_all_registers();
  read_check(12'h140);
  read_check(12'hFFC);
  read_check(12'h800);
  expect_eq("irq after reset", irq, 0);
  expect_eq("busy after reset", regs_busy, 0);
  expect_eq("pending after reset", desc_pending, 0);

  // a write and a read presented during reset complete in the first cycles after it
  @(negedge clk_i);
  rst_ni = 1'b0;
  model_reset();
  s_awvalid = 1'b1;
  s_awaddr = RegDringSize;
  s_wvalid = 1'b1;
  s_wdata = 32'd5;
  s_wstrb = 4'hF;
  s_arvalid = 1'b1;
  s_araddr = RegId;
  s_bready = 1'b1;
  s_rready = 1'b1;
  repeat (3) @(negedge clk_i);
  rst_ni = 1'b1;
  fork
    begin
      do @(posedge clk_i); while (!s_awready);
      @(negedge clk_i);
      s_awvalid = 1'b0;
    end
    begin
      do @(posedge clk_i); while (!s_wready);
      @(negedge clk_i);
      s_wvalid = 1'b0;
    end
    begin
      do @(posedge clk_i); while (!s_arready);
      @(negedge clk_i);
      s_arvalid = 1'b0;
    end
    begin
      do @(posedge clk_i); while (!s_rvalid);
      expect_eq("first read", s_rdata, 32'h4846_5053);
    end
    begin
      do @(posedge clk_i); while (!s_bvalid);
    end
  join
  @(negedge clk_i);
  s_bready = 1'b0;
  s_rready = 1'b0;
  m_dring_size = 5;
  read_check(RegDringSize);

  // reset with an address accepted and its data missing
  @(negedge clk_i);
  s_awvalid = 1'b1;
  s_awaddr = RegIrqEnable;
  do @(posedge clk_i); while (!s_awready);
  @(negedge clk_i);
  s_awvalid = 1'b0;
  expect_eq("busy with a held address", regs_busy, 1);
  do_reset();
  idle(2);
  expect_eq("busy after reset", regs_busy, 0);
  s_wvalid = 1'b0;
  check_all_registers();

  // reset with a read response waiting
  @(negedge clk_i);
  s_arvalid = 1'b1;
  s_araddr = RegVersion;
  do @(posedge clk_i); while (!s_arready);
  @(negedge clk_i);
  s_arvalid = 1'b0;
  idle(2);
  expect_eq("read response waiting", s_rvalid, 1);
  do_reset();
  expect_eq("read response dropped", s_rvalid, 0);
  read_check(RegVersion);

  // reset with a descriptor fetch in flight
  latency_max = 40;
  standard_rings();
  write_desc(dring_base(), base_desc());
  h_prod = 1;
  axil_write(RegDringProd, 1);
  wait (fetch_inflight);
  idle(2);
  do_reset();
  latency_max = 12;
  idle(60);
  expect_eq("no job after reset", job_valid, 0);
  check_all_registers();

  // reset with a job running and a debug read open
  standard_rings();
  seq_hold = 1'b1;
  post_desc(base_desc());
  wait (job_active);
  paused = 1'b1;
  // the answer comes late, so the read is still open when the reset arrives
  dbg_delay_min = 30;
  dbg_delay_max = 60;
  axil_write(RegDbgCtrl, DbgLevel1);
  idle(3);
  expect_eq("debug busy", regs_busy, 1);
  do_reset();
  paused = 1'b0;
  seq_hold = 1'b0;
  idle(80);
  dbg_delay_min = 0;
  dbg_delay_max = 6;
  h_prod = 0;
  check_all_registers();

  // and the block works normally afterwards
  standard_rings();
  run_one(base_desc());
  wait_quiet();
  check_all_registers();
endtask

// access type of every register, strobes and the inputs shown in registers
task automatic test_access();
  logic [31:0] data;
  logic [11:0] addr;
  logic [3:0] strb;

  fetch_block = 1'b1;
  for (int a = 0; a < 12'h140; a += 4) begin
    if (12'(a) == RegDbgCtrl) continue;
    axil_write(12'(a), 32'hFFFF_FFFF);
    check_all_registers();
    axil_write(12'(a), 32'h0);
    read_check(12'(a));
  end
  for (int a = 'h140; a < 'h1000; a += 'h1C4) begin
    axil_write(12'(a), 32'hFFFF_FFFF);
    read_check(12'(a));
  end
  expect_eq("abort pulses", abort_pulses, m_aborts);
  expect_eq("resume pulses", resume_pulses, m_resumes);
  if (m_aborts == 0 || m_resumes == 0) fail("abort or resume never written");
  expect_eq("fetches while blocked", m_fetches, 0);

  // random strobes on the writable registers
  for (int i = 0; i < 300; i++) begin
    case ($urandom_range(0, 11))
      0: addr = RegDringBaseLo;
      1: addr = RegDringBaseHi;
      2: addr = RegDringSize;
      3: addr = RegDringProd;
      4: addr = RegCringBaseLo;
      5: addr = RegCringBaseHi;
      6: addr = RegCringSize;
      7: addr = RegCringCons;
      8: addr = RegIrqEnable;
      9: addr = RegCheckpoint;
      10: addr = RegDbgAddr;
      default: addr = RegIrqStatus;
    endcase
    strb = 4'($urandom);
    axil_write(addr | 12'($urandom_range(0, 3)), $urandom, strb);
    read_check(addr);
    if (i % 50 == 0) check_all_registers();
  end
  check_irq_line();

  // registers that show the sequencer and the counters
  for (int i = 0; i < 40; i++) begin
    @(negedge clk_i);
    status_free = 1'b1;
    randomize_status();
    iteration = CountBits'($urandom);
    for (int c = 0; c < PerfCounters; c++) perf[c] = $urandom;
    read_check(RegStatus);
    read_check(RegIteration);
    read_check(RegJobTag);
    read_check(RegBuildTag);
    read_check(RegIrqStatus);
    read_check(RegPerfBase + 12'(4 * $urandom_range(0, 15)));
  end
  @(negedge clk_i);
  status = '0;
  status_free = 1'b0;
  for (int c = 0; c < PerfCounters; c++) read_check(RegPerfBase + 12'(4 * c));
  check_all_registers();

  // a stopped block holds an access until it runs again
  @(negedge clk_i);
  qstopped = 1'b1;
  fork
    axil_read(RegId, data);
    begin
      idle(30);
      expect_eq("read taken while stopped", s_rvalid, 0);
      qstopped = 1'b0;
    end
  join
  expect_eq("read after stop", data, 32'h4846_5053);
endtask

// many descriptors through small rings, with the host late to consume
task automatic test_ring();
  int total;
  int posted;
  int consume_delay;
  total = 40;
  posted = 0;
  standard_rings($urandom_range(2, 6), $urandom_range(2, 5));
  axil_write(RegIrqEnable, 32'h1);
  while (m_cpls < total) begin
    if (posted < total && dring_free() > 0 && chance(60)) begin
      desc_words_t w;
      w = chance(80) ? random_desc() : base_desc();
      if (chance(15)) w[$urandom_range(0, 7)] ^= 32'(1) << $urandom_range(0, 31);
      post_desc(w);
      posted++;
    end else if (chance(30)) begin
      consume_delay = $urandom_range(0, 60);
      idle(consume_delay);
      consume_all();
    end else begin
      idle($urandom_range(1, 10));
    end
  end
  wait_quiet();
  expect_eq("jobs", m_jobs, total);
  expect_eq("fetches", m_fetches, total);
  check_all_registers();
  check_irq_line();
  consume_all();
  check_irq_line();
  check_all_registers();
endtask

// a full completion ring stops the fetch until the host frees a slot
task automatic test_ring_full();
  int csize;
  int first;
  for (int round = 0; round < 2; round++) begin
    csize = 2 + round;
    standard_rings(6, csize);
    first = m_fetches;
    for (int i = 0; i < 4; i++) post_desc(base_desc());
    wait_for("first records", m_cpls, first + csize - 1);
    idle(300);
    expect_eq("fetches with a full ring", m_fetches, first + csize - 1);
    expect_eq("pending", desc_pending, 1);
    check_all_registers();
    for (int freed = 0; freed < 4 - (csize - 1); freed++) begin
      int prior;
      prior = m_fetches;
      axil_write(RegCringCons, ring_inc(m_cring_cons, m_cring_size));
      wait_for("fetch after a freed slot", m_cpls, prior + 1);
      idle(100);
      expect_eq("one fetch per freed slot", m_fetches, prior + 1);
    end
    wait_quiet();
    expect_eq("pending after all", desc_pending, 0);
    consume_all();
    check_all_registers();
  end
endtask

// every checked field at and past its limits
task automatic test_desc_checks();
  desc_words_t w;
  int cases;
  logic [7:0] expected;
  standard_rings(8, 8);
  cases = 45;
  for (int c = 0; c < cases; c++) begin
    w = base_desc();
    expected = StatusOk;
    case (c)
      0: ;
      1: w[0] = (w[0] & ~32'h3) | 2;
      2: begin w[0] = w[0] | 3; expected = StatusDescError; end
      3: begin w[0] = w[0] & ~32'h3; w[4] = 0; end
      4: begin w[4] = 0; expected = StatusDescError; end
      5: w[4] = 64;
      6: begin w[4] = 65; expected = StatusDescError; end
      7: begin w[4] = 127; expected = StatusDescError; end
      8: w[4] = 1;
      9: begin w[0] = (w[0] & ~32'hFFF00) | (8 << 8) | (8 << 12) | (1 << 16); end
      10: begin w[0] = (w[0] & ~32'hFFF00) | (1 << 8) | (8 << 12) | (8 << 16); end
      11: begin w[0] = (w[0] & ~32'hFFF00) | (0 << 8) | (9 << 12) | (8 << 16); expected = StatusDescError; end
      12: begin w[0] = (w[0] & ~32'hFFF00) | (9 << 8) | (7 << 12) | (1 << 16); expected = StatusDescError; end
      13: begin w[0] = (w[0] & ~32'hFFF00) | (7 << 8) | (7 << 12) | (2 << 16); expected = StatusDescError; end
      14: begin w[0] = (w[0] & ~32'hFFF00) | (7 << 8) | (6 << 12) | (3 << 16); expected = StatusDescError; end
      15: begin w[0] = (w[0] & ~32'hFFF00) | (8 << 8) | (0 << 12) | (8 << 16); expected = StatusDescError; end
      16: begin w[1] = 0; w[2] = 0; w[3] = 0; expected = StatusDescError; end
      17: begin w[1] = 1; w[2] = 1; w[3] = 0; end
      18: w[1] = 131072;
      19: begin w[1] = 131073; expected = StatusDescError; end
      20: begin w[1] = 32'h3FFFF; expected = StatusDescError; end
      21: begin w[2] = 0; expected = StatusDescError; end
      22: w[2] = w[1];
      23: begin w[2] = w[1] + 1; expected = StatusDescError; end
      24: w[3] = w[1] - 1;
      25: begin w[3] = w[1]; expected = StatusDescError; end
      26: w[6] = 32'h0000_0000;
      27: begin w[6] = 32'hFF9C_0001; expected = StatusDescError; end
      28: begin w[6] = 32'h0001_FF9C; expected = StatusDescError; end
      29: w[6] = 32'h8000_8000;
      30: begin w[6] = 32'h7FFF_FF9C; expected = StatusDescError; end
      31: w[7] = 30720;
      32: begin w[7] = 30721; expected = StatusDescError; end
      33: w[7] = 32'h8000;
      34: begin w[7] = 32'h7FFF; expected = StatusDescError; end
      35: begin w[10] = w[10] | 1; expected = StatusDescError; end
      36: begin w[11] = w[11] | 8; expected = StatusDescError; end
      37: begin w[10] = 32'h10; w[11] = 32'(64'h100_0000_0000 - 64 * PageCount >> 8); end
      38: begin
        // reserved bits are ignored
        w[0] |= 32'h00F0_00F8;
        w[1] |= 32'hFFFC_0000;
        w[2] |= 32'hFFFC_0000;
        w[3] |= 32'hFFFE_0000;
        w[4] |= 32'hFFFF_FF80;
        w[7] |= 32'hFFFF_0000;
        w[15] = $urandom;
      end
      39: begin w[0] = w[0] & ~32'h3; w[4] = 100; end
      40: begin w[1] = 131072; w[2] = 131072; w[3] = 131071; end
      41: begin w[1] = 5; w[2] = 5; w[3] = 4; w[0] = (w[0] & ~32'h3) | 2; w[4] = 64; end
      42: begin w[2] = 32'h3FFFF; expected = StatusDescError; end
      43: begin w[3] = 32'h1FFFF; expected = StatusDescError; end
      44: begin w[10] = 32'h10; w[11] = 32'hFFFF_FFF0; expected = StatusDescError; end
      default: ;
    endcase
    if (desc_status(w) != expected) begin
      fail($sformatf("case %0d: reference check disagrees with the directed expectation", c));
    end
    run_one(w);
    expect_eq($sformatf("case %0d status", c), seq_job.status, expected);
    consume_all();
  end
  wait_quiet();
  expect_eq("jobs", m_jobs, cases);
  check_all_registers();
endtask

// error response on either beat of a fetch
task automatic test_fetch_error();
  desc_words_t w;
  logic [39:0] slot;
  standard_rings(4, 8);
  axil_write(RegIrqEnable, 32'h8);
  for (int beat = 0; beat < 2; beat++) begin
    for (int resp = 2; resp < 4; resp++) begin
      slot = dring_base() + 40'(64 * h_prod);
      mem_err[(slot + 40'(32 * beat)) >> 5] = 2'(resp);
      run_one(base_desc());
      mem_err.delete();
      expect_eq("bus error status", seq_job.status, StatusBusError);
      expect_eq("bus error tag", seq_job.tag, 0);
      wait_quiet();
      read_check(RegIrqStatus);
      read_check(RegDringCons);
      read_check(RegJobTag);
      check_irq_line();
      if (!irq) fail("fetch error did not raise the interrupt");
      axil_write(RegIrqStatus, 32'h8);
      read_check(RegIrqStatus);
      check_irq_line();
      run_one(base_desc());
      expect_eq("good job after error", seq_job.status, StatusOk);
      wait_quiet();
      read_check(RegIrqStatus);
      consume_all();
    end
  end
  check_all_registers();
endtask

// a failed completion write halts the queue until the host clears it
task automatic test_cpl_error();
  int prior;
  logic [31:0] slot;
  standard_rings(6, 4);
  axil_write(RegIrqEnable, 32'h2);
  for (int round = 0; round < 3; round++) begin
    run_one(base_desc());
    slot = m_cring_prod;
    cpl_err_queue.push_back(1'b1);
    post_desc(base_desc());
    post_desc(base_desc());
    wait (m_cpl_error);
    prior = m_fetches;
    idle(200);
    expect_eq("no fetch while halted", m_fetches, prior);
    expect_eq("producer held", m_cring_prod, slot);
    read_check(RegStatus);
    read_check(RegCplErrTag);
    read_check(RegCplErrStatus);
    read_check(RegIrqStatus);
    read_check(RegCringProd);
    check_irq_line();
    if (!irq) fail("completion error did not raise the interrupt");
    axil_write(RegIrqStatus, 32'h2);
    wait_for("record after the error", m_cpls, m_cpls + 1);
    wait_quiet();
    expect_eq("record in the same slot", m_cring_prod, ring_inc(slot, m_cring_size));
    check_irq_line();
    consume_all();
    check_all_registers();
  end
endtask

// interrupt line against every status and enable combination
task automatic test_irq();
  standard_rings(4, 4);
  for (int i = 0; i < 64; i++) begin
    axil_write(RegIrqEnable, $urandom_range(0, 15));
    @(negedge clk_i);
    paused = 1'($urandom);
    case ($urandom_range(0, 3))
      0: run_one(base_desc());
      1: consume_all();
      2: begin
        mem_err[(dring_base() + 40'(64 * h_prod)) >> 5] = RespSlvErr;
        run_one(base_desc());
        mem_err.delete();
      end
      default: axil_write(RegIrqStatus, $urandom_range(0, 15));
    endcase
    wait_quiet();
    read_check(RegIrqStatus);
    check_irq_line();
  end
  paused = 1'b0;
endtask

// abort and resume pulses, checkpoint level
task automatic test_controls();
  for (int i = 0; i < 100; i++) begin
    case ($urandom_range(0, 2))
      0: axil_write(RegAbort, $urandom_range(0, 3), 4'($urandom));
      1: axil_write(RegResume, $urandom_range(0, 3), 4'($urandom));
      default: axil_write(RegCheckpoint, $urandom, 4'($urandom));
    endcase
    if (chance(30)) read_check(RegCheckpoint);
  end
  idle(4);
  expect_eq("abort pulses", abort_pulses, m_aborts);
  expect_eq("resume pulses", resume_pulses, m_resumes);
  if (m_aborts < 5 || m_resumes < 5) fail("too few pulses exercised");
  read_check(RegAbort);
  read_check(RegResume);
endtask

// debug window
task automatic dbg_unit_read(input int sel);
  logic [31:0] status;
  logic [19:0] addr;
  int prior;
  addr = 20'($urandom);
  prior = dbg_unit_requests;
  axil_write(RegDbgAddr, addr);
  axil_write(RegDbgCtrl, sel);
  wait_dbg_done(status);
  expect_eq("debug status", status, 32'h2);
  expect_eq("debug requests", dbg_unit_requests, prior + 1);
  expect_eq("debug table", dbg_last_req.table_sel, sel);
  expect_eq("debug address", dbg_last_req.addr, addr);
  m_dbg_status = 32'h2;
  m_dbg_data = dbg_expected_data;
  read_check(RegDbgData0);
  read_check(RegDbgData1);
  read_check(RegDbgData2);
  read_check(RegDbgCtrl);
endtask

task automatic dbg_dist_read(input int page, input int slot, input bit inject);
  logic [31:0] status;
  logic [39:0] addr;
  logic [31:0] value;
  int prior;
  addr = smp_job.page_dist_addr + 40'(64 * page + 4 * slot);
  value = $urandom;
  mem_write_word(addr, value);
  if (inject) mem_err[addr >> 5] = RespDecErr;
  prior = dbg_reads;
  axil_write(RegDbgAddr, 32'(page * 16 + slot));
  axil_write(RegDbgCtrl, DbgPageDist);
  wait_dbg_done(status);
  mem_err.delete();
  expect_eq("distance reads", dbg_reads, prior + 1);
  expect_eq("distance read address", dbg_read_addr, {addr[39:5], 5'b0});
  if (inject) begin
    expect_eq("distance bus error", status, 32'h8);
    m_dbg_status = 32'h8;
  end else begin
    expect_eq("distance status", status, 32'h2);
    m_dbg_status = 32'h2;
    m_dbg_data = {64'b0, value};
  end
  read_check(RegDbgData0);
  read_check(RegDbgData1);
  read_check(RegDbgData2);
endtask

task automatic test_debug();
  logic [31:0] status;
  int prior;
  desc_words_t w;

  // no job: every unit table
  for (int sel = 0; sel <= DbgLeaf; sel++) dbg_unit_read(sel);
  for (int i = 0; i < 20; i++) dbg_unit_read($urandom_range(0, DbgLeaf));

  // busy seen in STATUS and DBG_STATUS while an answer is late
  dbg_delay_min = 60;
  dbg_delay_max = 60;
  axil_write(RegDbgCtrl, DbgTop);
  axil_read(RegStatus, status);
  expect_eq("status debug busy", status[8], 1);
  axil_read(RegDbgStatus, status);
  expect_eq("debug busy", status[0], 1);
  prior = dbg_unit_requests;
  axil_write(RegDbgCtrl, DbgLevel0);
  wait_dbg_done(status);
  expect_eq("no request while busy", dbg_unit_requests, prior);
  dbg_delay_min = 0;
  dbg_delay_max = 6;
  m_dbg_status = status;
  m_dbg_data = dbg_expected_data;
  read_check(RegDbgData1);

  // no such table
  for (int sel = DbgPageDist + 1; sel < 16; sel++) begin
    prior = dbg_unit_requests;
    axil_write(RegDbgCtrl, sel);
    wait_dbg_done(status);
    expect_eq("unknown table status", status, 32'h2);
    expect_eq("unknown table request", dbg_unit_requests, prior);
    m_dbg_status = 32'h2;
    m_dbg_data = 0;
    read_check(RegDbgData0);
    read_check(RegDbgData2);
  end

  // running job: refused
  standard_rings(4, 4);
  seq_hold = 1'b1;
  w = base_desc();
  w[11] = $urandom & 32'hFFFF_FFF0;
  post_desc(w);
  wait (job_active);
  idle(2);
  prior = dbg_unit_requests;
  for (int sel = 0; sel < 16; sel++) begin
    int reads;
    reads = dbg_reads;
    axil_write(RegDbgCtrl, sel);
    axil_read(RegDbgStatus, status);
    expect_eq("refused", status, 32'h4);
    expect_eq("refused distance read", dbg_reads, reads);
  end
  expect_eq("refused requests", dbg_unit_requests, prior);
  m_dbg_status = 32'h4;
  read_check(RegDbgStatus);

  // paused: served, including page distance records of the running job
  wait (smp_full);
  paused = 1'b1;
  for (int sel = 0; sel <= DbgLeaf; sel++) dbg_unit_read(sel);
  for (int i = 0; i < 20; i++) begin
    dbg_dist_read($urandom_range(0, 16383), $urandom_range(0, 15), 1'b0);
  end
  dbg_dist_read(0, 0, 1'b0);
  dbg_dist_read(16383, 15, 1'b0);
  dbg_dist_read(16383, 7, 1'b0);
  dbg_dist_read(123, 9, 1'b1);
  dbg_dist_read(124, 2, 1'b0);
  paused = 1'b0;
  seq_hold = 1'b0;
  wait_quiet();

  // after the job: the kept job still addresses the records
  for (int i = 0; i < 5; i++) begin
    dbg_dist_read($urandom_range(0, 16383), $urandom_range(0, 15), 1'b0);
  end
  check_all_registers();
endtask

// a few selects of each kind, every one refused and nothing requested
task automatic dbg_refused_all(input string label);
  logic [31:0] status;
  int requests;
  int reads;
  int selects[4] = '{DbgOccBitmap, DbgLevel2, DbgPageDist, 15};
  requests = dbg_unit_requests;
  reads = dbg_reads;
  foreach (selects[i]) begin
    axil_write(RegDbgCtrl, selects[i]);
    axil_read(RegDbgStatus, status);
    expect_eq($sformatf("%s, select %0d", label, selects[i]), status, 32'h4);
  end
  expect_eq({label, ", unit requests"}, dbg_unit_requests, requests);
  expect_eq({label, ", distance reads"}, dbg_reads, reads);
  m_dbg_status = 32'h4;
  read_check(RegDbgStatus);
  read_check(RegStatus);
endtask

// The write to DBG_CTRL is driven by hand so that it takes effect at a known edge. The fetch
// is released either one edge before it or at the same edge.
task automatic dbg_against_fetch(input int sel, input bit same_cycle);
  logic [31:0] status;
  logic [39:0] entry;
  logic [31:0] value;
  int requests;
  int reads;
  int fetches;
  int target;

  entry = smp_job.page_dist_addr + 40'(64 * 5 + 4 * 9);
  value = $urandom;
  mem_write_word(entry, value);
  axil_write(RegDbgAddr, 5 * 16 + 9);
  @(negedge clk_i);
  fetch_block = 1'b1;
  post_desc(base_desc());
  idle(3);
  requests = dbg_unit_requests;
  reads = dbg_reads;
  fetches = m_fetches;
  target = m_cpls + 1;
  dbg_delay_min = 30;
  dbg_delay_max = 30;

  model_write(RegDbgCtrl, sel, 4'hF);
  write_open = 1'b1;
  s_awvalid = 1'b1;
  s_awaddr = RegDbgCtrl;
  s_wvalid = 1'b1;
  s_wdata = sel;
  s_wstrb = 4'hF;
  s_bready = 1'b1;
  if (!same_cycle) fetch_block = 1'b0;
  @(posedge clk_i);
  expect_eq("address taken", s_awready, 1);
  expect_eq("data taken", s_wready, 1);
  @(negedge clk_i);
  s_awvalid = 1'b0;
  s_wvalid = 1'b0;
  expect_eq("write applied at the next edge", dut.wr_valid, 1);
  if (same_cycle) fetch_block = 1'b0;
  do @(posedge clk_i); while (!s_bvalid);
  write_open = 1'b0;
  @(negedge clk_i);
  s_bready = 1'b0;

  wait_dbg_done(status);
  if (same_cycle) begin
    expect_eq("read started with the fetch", status, 32'h2);
    m_dbg_status = 32'h2;
    if (sel == DbgPageDist) begin
      expect_eq("distance reads", dbg_reads, reads + 1);
      expect_eq("distance read address", dbg_read_addr, {entry[39:5], 5'b0});
      m_dbg_data = {64'b0, value};
    end else begin
      expect_eq("unit requests", dbg_unit_requests, requests + 1);
      m_dbg_data = dbg_expected_data;
    end
  end else begin
    expect_eq("read started after the fetch", status, 32'h4);
    expect_eq("refused unit requests", dbg_unit_requests, requests);
    expect_eq("refused distance reads", dbg_reads, reads);
    m_dbg_status = 32'h4;
  end
  read_check(RegDbgStatus);
  read_check(RegDbgData0);

  wait_for("completion", m_cpls, target);
  expect_eq("fetches", m_fetches, fetches + 1);
  dbg_delay_min = 0;
  dbg_delay_max = 6;
  wait_quiet();
  consume_all();
endtask

// debug reads during a descriptor fetch and before its job starts
task automatic test_debug_fetch();
  int target;

  standard_rings(4, 4);
  run_one(base_desc());
  wait_quiet();
  consume_all();

  // fetch in flight, responses held
  mem_hold = 1'b1;
  job_hold = 1'b1;
  target = m_cpls + 1;
  post_desc(base_desc());
  wait (fetch_inflight);
  dbg_refused_all("during the fetch");
  expect_eq("fetch still in flight", fetch_inflight, 1);
  expect_eq("fetch beats while held", fetch_beats, 0);

  // fetched, offered and not taken
  mem_hold = 1'b0;
  wait (job_valid);
  @(negedge clk_i);
  dbg_refused_all("fetched job not taken");
  expect_eq("job still offered", job_valid, 1);

  // taken, the sequencer late to report it active
  start_delay = 400;
  job_hold = 1'b0;
  wait (bld_full);
  @(negedge clk_i);
  dbg_refused_all("job taken, not yet active");
  expect_eq("job not yet active", job_active, 0);
  wait_for("completion", m_cpls, target, 3000);
  start_delay = 0;
  wait_quiet();
  consume_all();

  // nothing pending: served again
  dbg_unit_read(DbgTop);
  dbg_dist_read(7, 3, 1'b0);

  // a fetch one edge ahead refuses the read, a fetch due at the same edge waits for it
  dbg_against_fetch(DbgLevel2, 1'b0);
  dbg_against_fetch(DbgLevel2, 1'b1);
  dbg_against_fetch(DbgPageDist, 1'b0);
  dbg_against_fetch(DbgPageDist, 1'b1);
  dbg_against_fetch(DbgOccPointer, 1'b1);

  expect_eq("jobs", m_jobs, m_fetches);
  check_all_registers();
endtask

// everything at once, with fetch blocking, both error kinds and register noise
task automatic test_random();
  int total;
  int posted;
  total = 60;
  posted = 0;
  ready_pct = 50;
  standard_rings($urandom_range(2, 7), $urandom_range(2, 6));
  while (m_cpls < total) begin
    int action;
    action = $urandom_range(0, 9);
    if (m_cpl_error && chance(40)) begin
      axil_write(RegIrqStatus, 32'h2);
    end else if (action < 4 && posted < total && dring_free() > 0) begin
      if (chance(10)) mem_err[(dring_base() + 40'(64 * h_prod + 32 * $urandom_range(0, 1))) >> 5] = RespSlvErr;
      if (chance(10)) cpl_err_queue.push_back(1'b1);
      else cpl_err_queue.push_back(1'b0);
      post_desc(chance(70) ? random_desc() : base_desc());
      posted++;
    end else if (action < 6) begin
      consume_all();
    end else if (action == 6) begin
      @(negedge clk_i);
      fetch_block = chance(30);
    end else if (action == 7) begin
      case ($urandom_range(0, 3))
        0: axil_write(RegIrqEnable, $urandom);
        1: axil_write(RegCheckpoint, $urandom);
        2: axil_write(RegDbgAddr, $urandom);
        default: axil_write(RegIrqStatus, 32'h8);
      endcase
    end else begin
      idle($urandom_range(1, 20));
    end
  end
  @(negedge clk_i);
  fetch_block = 1'b0;
  wait_quiet();
  expect_eq("jobs", m_jobs, total);
  mem_err.delete();
  check_all_registers();
  check_irq_line();
endtask

// random sequencer status, driven by the test
task automatic randomize_status();
  status.active = 1'($urandom);
  status.paused = 1'($urandom);
  status.phase = phase_e'($urandom_range(0, 6));
  status.bld_busy = 1'($urandom);
  status.bld_serial = 1'($urandom);
  status.bld_phase = phase_e'($urandom);
  status.smp_busy = 1'($urandom);
  status.tag = $urandom;
  status.bld_tag = $urandom;
  status.dbg_dist_addr = {8'($urandom), $urandom};
endtask

// descriptor with given byte addresses, int16 ball query unless told otherwise
function automatic desc_words_t region_desc(input longint unsigned addr[6], input int n,
                                            input int m, input int k, input bit fps = 1'b0);
  desc_words_t w;
  w = base_desc();
  w[0] = (w[0] & ~32'h7) | (fps ? 0 : 1) | (1 << 2);
  w[1] = n;
  w[2] = m;
  w[3] = 0;
  w[4] = k;
  for (int i = 0; i < 6; i++) w[9+i] = 32'(addr[i] >> 8);
  return w;
endfunction

function automatic longint unsigned align_down(longint unsigned value, longint unsigned align);
  return value - (value % align);
endfunction

// posts a job and waits until it holds the sample slot, where seq_hold keeps it
task automatic park_in_sample(input desc_words_t w);
  logic [31:0] tag;
  tag = w[8];
  seq_hold = 1'b1;
  post_desc(w);
  wait (smp_full && smp_job.tag == tag);
  @(negedge clk_i);
endtask

task automatic release_all();
  seq_hold = 1'b0;
  bld_hold = 1'b0;
  wait_quiet();
  consume_all();
endtask

// posts a job and returns it as taken, with its serial bit
task automatic post_and_take(input desc_words_t w, output job_t taken);
  int target;
  target = m_jobs + 1;
  post_desc(w);
  wait_for("job taken", m_jobs, target);
  @(negedge clk_i);
  taken = seq_job;
endtask

// each of the fifteen pairs at both ends of the earlier region, overlapping by the smallest
// step the alignment allows and meeting or just missing
task automatic test_region();
  longint unsigned a_addr[6];
  longint unsigned b_addr[6];
  longint unsigned fresh_size;
  longint unsigned align;
  longint unsigned place;
  regions_t a_regions;
  regions_t b_regions;
  desc_words_t a;
  desc_words_t b;
  job_t taken;
  bit expected;
  int smallest;
  int meets;
  int serials;

  standard_rings(4, 8);
  hold_min = 2;
  hold_max = 6;
  smallest = 0;
  meets = 0;
  serials = 0;
  for (int variant = 0; variant < 2; variant++) begin
    // earlier job: sizes 4 past a multiple of 256 in variant 0, multiples of 256 in variant 1
    for (int i = 0; i < 6; i++) a_addr[i] = 64'h10_0000_0000 * longint'(i + 1);
    for (int pair = 0; pair < 15; pair++) begin
      int fresh;
      int held;
      fresh = pair / 5;
      held = RegionPageCoord + pair % 5;
      for (int position = 0; position < 4; position++) begin
        a = region_desc(a_addr, 1000, variant == 0 ? 65 : 64, variant == 0 ? 1 : 4);
        a_regions = desc_regions(a);

        // the new job reads the same input and writes the same sample list, which are never
        // compared, and keeps its other compared regions far away
        b_addr[RegionInput] = a_addr[RegionInput];
        b_addr[RegionPageCoord] = 64'h90_0000_0000;
        b_addr[RegionPageDist] = 64'hA0_0000_0000;
        b_addr[RegionSample] = a_addr[RegionSample];
        b_addr[RegionCoord] = 64'hC0_0000_0000;
        b_addr[RegionGroup] = 64'hD0_0000_0000;
        b = region_desc(b_addr, variant == 0 ? 33 : 32, 1, 1, 1'b1);
        b_regions = desc_regions(b);
        fresh_size = b_regions[fresh].stop - b_regions[fresh].start;
        align = (fresh == RegionInput) ? 256 : 4096;
        case (position)
          0: place = align_down(a_regions[held].start - fresh_size, align) + align;
          1: place = align_down(a_regions[held].start - fresh_size, align);
          2: place = align_down(a_regions[held].stop - 1, align);
          default: place = align_down(a_regions[held].stop + align - 1, align);
        endcase
        b_addr[fresh] = place;
        b = region_desc(b_addr, variant == 0 ? 33 : 32, 1, 1, 1'b1);
        b_regions = desc_regions(b);
        expected = (position % 2 == 0);
        if (regions_clash(b_regions, a_regions) != expected) begin
          fail($sformatf("variant %0d pair %0d position %0d: reference disagrees", variant, pair,
                         position));
        end
        if (position == 0 && b_regions[fresh].stop - a_regions[held].start == 4) smallest++;
        if (position == 2 && a_regions[held].stop - b_regions[fresh].start == 4) smallest++;
        if (position == 1 && b_regions[fresh].stop == a_regions[held].start) meets++;
        if (position == 3 && b_regions[fresh].start == a_regions[held].stop) meets++;

        park_in_sample(a);
        post_and_take(b, taken);
        expect_eq($sformatf("variant %0d pair %0d position %0d status", variant, pair, position),
                  taken.status, StatusOk);
        expect_eq($sformatf("variant %0d pair %0d position %0d serial", variant, pair, position),
                  taken.serial, expected);
        if (taken.serial) serials++;
        release_all();
      end
    end
  end
  expect_eq("serial jobs", serials, 60);
  // page regions are 4 KiB aligned and inputs a multiple of 8 bytes, so only the input against
  // the sample list and the group table can overlap by 4 bytes
  if (smallest < 2 || meets < 10) begin
    fail($sformatf("too few edge cases: %0d at 4 bytes, %0d meeting", smallest, meets));
  end

  // the same clash with the earlier job already completed, and behind an FPS job, whose group
  // table is empty
  for (int i = 0; i < 6; i++) a_addr[i] = 64'h10_0000_0000 * longint'(i + 1);
  a = region_desc(a_addr, 1000, 65, 1);
  b_addr = a_addr;
  b_addr[RegionInput] = a_addr[RegionGroup];
  b_addr[RegionPageCoord] = 64'h90_0000_0000;
  b_addr[RegionPageDist] = 64'hA0_0000_0000;
  b = region_desc(b_addr, 33, 1, 1, 1'b1);
  run_one(a);
  wait_quiet();
  post_and_take(b, taken);
  expect_eq("serial after the earlier record", taken.serial, 0);
  release_all();
  a = region_desc(a_addr, 1000, 65, 1, 1'b1);
  park_in_sample(a);
  post_and_take(b, taken);
  expect_eq("serial against an empty group table", taken.serial, 0);
  release_all();
  a = region_desc(a_addr, 1000, 65, 1);
  park_in_sample(a);
  post_and_take(b, taken);
  expect_eq("serial against a group table", taken.serial, 1);
  release_all();

  // a region past the top of the address space by the smallest step, and exactly at it
  for (int region = 0; region < 6; region++) begin
    for (int past = 0; past < 2; past++) begin
      longint unsigned size;
      int n;
      int m;
      n = (region == RegionInput) ? 32 + past : 1000;
      m = (region == RegionInput) ? 1 : 64 + past;
      for (int i = 0; i < 6; i++) b_addr[i] = 64'h10_0000_0000 * longint'(i + 1);
      b = region_desc(b_addr, n, m, 1);
      b_regions = desc_regions(b);
      size = b_regions[region].stop - b_regions[region].start;
      align = (region == RegionPageCoord || region == RegionPageDist) ? 4096 : 256;
      b_addr[region] = align_down(AddrTop - size, align) + (past ? align : 0);
      b = region_desc(b_addr, n, m, 1);
      b_regions = desc_regions(b);
      if ((b_regions[region].stop > AddrTop) != past) begin
        fail($sformatf("region %0d: placement misses the top", region));
      end
      if (past && b_regions[region].stop - AddrTop > align) begin
        fail($sformatf("region %0d passes the top by more than the smallest step", region));
      end
      post_and_take(b, taken);
      expect_eq($sformatf("region %0d past %0d status", region, past), taken.status,
                past ? StatusDescError : StatusOk);
      release_all();
    end
  end

  // a job that failed its check holds no region, and one that fails is never serial
  for (int i = 0; i < 6; i++) a_addr[i] = 64'h10_0000_0000 * longint'(i + 1);
  a = region_desc(a_addr, 1000, 65, 1);
  a[10] = a[10] | 1;
  park_in_sample(a);
  b = region_desc(a_addr, 33, 1, 1);
  b[9] = a[10] & ~32'hF;
  post_and_take(b, taken);
  expect_eq("serial behind a failed descriptor", taken.serial, 0);
  release_all();
  a = region_desc(a_addr, 1000, 65, 1);
  park_in_sample(a);
  b = region_desc(a_addr, 33, 1, 1);
  b[1] = 0;
  post_and_take(b, taken);
  expect_eq("failed descriptor status", taken.status, StatusDescError);
  expect_eq("failed descriptor serial", taken.serial, 0);
  release_all();
  hold_min = 2;
  hold_max = 20;
  check_all_registers();
endtask

// fetches wait for an empty build slot and for completion slots of both jobs in flight
task automatic test_fetch_slots();
  desc_words_t w[3];
  job_t taken;
  int fetches;
  logic [31:0] status_value;

  // two unread records in a ring of four leave one slot, enough for a lone job only
  standard_rings(8, 4);
  run_one(base_desc());
  run_one(base_desc());
  wait_quiet();
  expect_eq("unread records", m_cring_prod - m_cring_cons, 2);
  park_in_sample(base_desc());
  fetches = m_fetches;
  post_desc(base_desc());
  idle(300);
  expect_eq("no fetch without a slot for the job in flight", m_fetches, fetches);
  axil_write(RegCringCons, ring_inc(m_cring_cons, m_cring_size));
  wait_for("fetch after a freed slot", m_fetches, fetches + 1);
  release_all();

  // a job samples, the next one builds, the third waits for the build slot
  hold_min = 300;
  hold_max = 300;
  for (int i = 0; i < 3; i++) w[i] = base_desc();
  park_in_sample(w[0]);
  bld_hold = 1'b1;
  post_and_take(w[1], taken);
  expect_eq("second job beside the first", taken.serial, 0);
  fetches = m_fetches;
  post_desc(w[2]);
  idle(400);
  expect_eq("no fetch with the build slot busy", m_fetches, fetches);
  expect_eq("pending", desc_pending, 1);
  expect_eq("second job still building", bld_full, 1);
  axil_read(RegStatus, status_value);
  expect_eq("status, both slots", status_value[10:9], 2'b11);
  read_check(RegStatus);
  read_check(RegJobTag);
  read_check(RegBuildTag);
  expect_eq("job tag of the sample slot", status.tag, w[0][8]);
  expect_eq("build tag", status.bld_tag, w[1][8]);

  // a paused sample slot serves debug reads while the other job builds
  paused = 1'b1;
  dbg_unit_read(DbgLevel1);
  dbg_dist_read(3, 4, 1'b0);
  paused = 1'b0;
  dbg_refused_all("build slot and sample slot busy");

  // the first job ends, the second moves on and the third is fetched while it samples
  @(negedge clk_i);
  bld_hold = 1'b0;
  seq_hold = 1'b0;
  wait_for("first record", m_cpls, m_cpls + 1);
  seq_hold = 1'b1;
  wait_for("third fetch", m_fetches, fetches + 1, 2000);
  wait (seq_taken);
  @(negedge clk_i);
  expect_eq("sample slot during the third take", smp_full, 1);
  expect_eq("sample slot job", smp_job.tag, w[1][8]);
  release_all();
  hold_min = 2;
  hold_max = 20;
  check_all_registers();
endtask

// bus error registers after each record
task automatic bus_error_record(input desc_words_t w, input bit first_error, input bit write_error,
                                input bit fetch_error, input bit unchanged);
  bus_err_t kept;
  bus_err_t first;
  logic [39:0] record_addr;
  logic [31:0] value;
  int target;

  kept = m_bus_err;
  first.valid = 1'b1;
  first.client = client_e'($urandom_range(1, 6));
  first.resp = chance(50) ? RespSlvErr : RespDecErr;
  first.addr = {8'($urandom), $urandom};
  // a job that fails its fetch or its check makes no memory access, so it has no first error
  if (first_error && !unchanged) buserr_queue.push_back(first);
  cpl_err_queue.push_back(write_error);
  if (fetch_error) mem_err[(dring_base() + 40'(64 * h_prod)) >> 5] = RespSlvErr;
  record_addr = cring_base() + 40'(32 * m_cring_prod);
  target = m_cpls + 1;
  post_desc(w);
  wait_for("record", m_cpls, target);
  mem_err.delete();
  idle(2);
  axil_read(RegBusErrInfo, value);
  if (unchanged) begin
    expect_eq("info unchanged", value, {26'b0, kept.resp, 3'(kept.client), kept.valid});
  end else if (first_error) begin
    expect_eq("info of the first error", value, {26'b0, first.resp, 3'(first.client), 1'b1});
  end else if (write_error) begin
    expect_eq("info of the record write", value[3:0], {3'(ClientOut), 1'b1});
    if (value[5:4] != RespSlvErr && value[5:4] != RespDecErr) fail("record write response");
  end else begin
    expect_eq("info cleared", value, 0);
  end
  axil_read(RegBusErrAddrLo, value);
  if (!unchanged && first_error) expect_eq("address of the first error", value, first.addr[31:0]);
  else if (!unchanged && write_error) expect_eq("record address", value, record_addr[31:0]);
  axil_read(RegBusErrAddrHi, value);
  if (!unchanged && first_error) expect_eq("high address", value, first.addr[39:32]);
  else if (!unchanged && write_error) expect_eq("high record address", value, record_addr[39:32]);
  read_check(RegBusErrInfo);
  read_check(RegBusErrAddrLo);
  read_check(RegBusErrAddrHi);
  if (write_error) axil_write(RegIrqStatus, 32'h2);
  wait_quiet();
  consume_all();
endtask

task automatic test_bus_error();
  desc_words_t bad;
  standard_rings(4, 4);
  bad = base_desc();
  bad[1] = 0;
  bus_error_record(base_desc(), 1'b1, 1'b0, 1'b0, 1'b0);
  bus_error_record(base_desc(), 1'b0, 1'b0, 1'b0, 1'b0);
  bus_error_record(base_desc(), 1'b0, 1'b1, 1'b0, 1'b0);
  bus_error_record(base_desc(), 1'b1, 1'b1, 1'b0, 1'b0);
  bus_error_record(base_desc(), 1'b0, 1'b0, 1'b1, 1'b1);
  bus_error_record(base_desc(), 1'b0, 1'b1, 1'b1, 1'b1);
  bus_error_record(bad, 1'b0, 1'b0, 1'b0, 1'b1);
  bus_error_record(bad, 1'b0, 1'b1, 1'b0, 1'b1);
  bus_error_record(base_desc(), 1'b0, 1'b0, 1'b0, 1'b0);
  bus_error_record(bad, 1'b0, 1'b1, 1'b0, 1'b1);
  for (int i = 0; i < 30; i++) begin
    bit fetch_error;
    bit desc_error;
    fetch_error = chance(20);
    desc_error = chance(20);
    bus_error_record(desc_error ? bad : base_desc(), chance(40), chance(30), fetch_error,
                     fetch_error || desc_error);
  end
  check_all_registers();
endtask

// two jobs overlapping through the slots, with the status record and the bus errors of each
task automatic test_two_jobs();
  int total;
  int posted;
  total = 50;
  posted = 0;
  buserr_pct = 30;
  standard_rings($urandom_range(3, 7), $urandom_range(3, 6));
  while (m_cpls < total) begin
    if (posted < total && dring_free() > 0 && chance(50)) begin
      cpl_err_queue.push_back(chance(8));
      post_desc(chance(50) ? random_desc() : base_desc());
      posted++;
    end else if (m_cpl_error && chance(50)) begin
      axil_write(RegIrqStatus, 32'h2);
    end else if (chance(40)) begin
      consume_all();
    end else if (chance(30)) begin
      // the slots hold still while the status registers are read
      seq_freeze = 1'b1;
      idle(3);
      read_check(RegStatus);
      read_check(RegJobTag);
      read_check(RegBuildTag);
      read_check(RegBusErrInfo);
      read_check(RegBusErrAddrLo);
      seq_freeze = 1'b0;
    end else begin
      idle($urandom_range(1, 10));
    end
  end
  wait_quiet();
  buserr_pct = 0;
  expect_eq("jobs", m_jobs, total);
  check_all_registers();
endtask

// ring slots on both sides of the boundary where the slot index carries into the upper base bits
localparam int unsigned DescIndexTop = 6 + 16;
localparam int unsigned CplIndexTop = 5 + 16;

task automatic test_ring_carry();
  int total;
  int posted;
  int first_jobs;
  for (int round = 0; round < 3; round++) begin
    total = m_cpls + 16;
    posted = m_cpls;
    first_jobs = m_jobs;
    setup_rings(random_base(DescIndexTop) - 40'(64 * $urandom_range(1, 4)), 6,
                random_base(CplIndexTop) - 40'(32 * $urandom_range(1, 4)), 6);
    h_prod = m_dring_prod;
    while (m_cpls < total) begin
      if (posted < total && dring_free() > 0 && chance(50)) begin
        post_desc(chance(50) ? random_desc() : base_desc());
        posted++;
      end else if (chance(40)) begin
        consume_all();
      end else begin
        idle($urandom_range(1, 10));
      end
    end
    wait_quiet();
    consume_all();
    expect_eq("jobs", m_jobs - first_jobs, 16);
    check_all_registers();
  end
endtask

task automatic run_test(input string name);
  case (name)
    "reset": test_reset();
    "access": test_access();
    "ring": test_ring();
    "ring_full": test_ring_full();
    "desc_checks": test_desc_checks();
    "fetch_error": test_fetch_error();
    "cpl_error": test_cpl_error();
    "irq": test_irq();
    "controls": test_controls();
    "debug": test_debug();
    "debug_fetch": test_debug_fetch();
    "random": test_random();
    "region": test_region();
    "fetch_slots": test_fetch_slots();
    "bus_error": test_bus_error();
    "two_jobs": test_two_jobs();
    "ring_carry": test_ring_carry();
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
