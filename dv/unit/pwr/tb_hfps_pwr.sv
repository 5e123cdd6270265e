module tb_hfps_pwr;
  import hfps_pkg::*;

  localparam int unsigned Watchdog = 200000;
  localparam int unsigned EvalBits = $clog2(CFG.lanes) + 1;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;

  always #5 clk_i = !clk_i;

  // a falling edge before the first clock, so flops that start at random values are reset
  initial #1 rst_ni = 1'b0;

  logic                qreqn = 1'b1;
  logic                qacceptn;
  logic                qdeny;
  logic                qactive;
  logic                axil_pending = 1'b0;
  logic                regs_busy = 1'b0;
  logic                desc_pending = 1'b0;
  logic                job_active = 1'b0;
  logic                wr_pending = 1'b0;
  logic                rd_pending = 1'b0;
  logic                fetch_block;
  logic                qstopped;
  logic [   Units-1:0] unit_busy = '0;
  logic [   Units-1:0] unit_wake = '0;
  logic [   Units-1:0] unit_en;
  logic                job_start = 1'b0;
  phase_e              phase = PhaseIdle;
  logic                rd_beat = 1'b0;
  logic [         5:0] wr_bytes = '0;
  logic [EvalBits-1:0] dist_evals = '0;
  logic                cache_hit = 1'b0;
  logic                cache_miss = 1'b0;
  logic                iteration_done = 1'b0;
  perf_t               perf;

  hfps_pwr #(
    .CFG(CFG)
  ) dut (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .qreqn_i       (qreqn),
    .qacceptn_o    (qacceptn),
    .qdeny_o       (qdeny),
    .qactive_o     (qactive),
    .axil_pending_i(axil_pending),
    .regs_busy_i   (regs_busy),
    .desc_pending_i(desc_pending),
    .job_active_i  (job_active),
    .wr_pending_i  (wr_pending),
    .rd_pending_i  (rd_pending),
    .fetch_block_o (fetch_block),
    .qstopped_o    (qstopped),
    .unit_busy_i   (unit_busy),
    .unit_wake_i   (unit_wake),
    .unit_en_o     (unit_en),
    .job_start_i   (job_start),
    .phase_i       (phase),
    .rd_beat_i     (rd_beat),
    .wr_bytes_i    (wr_bytes),
    .dist_evals_i  (dist_evals),
    .cache_hit_i   (cache_hit),
    .cache_miss_i  (cache_miss),
    .iteration_i   (iteration_done),
    .perf_o        (perf)
  );

  int errors = 0;
  longint unsigned cycle = 0;
  string test_name;

  always @(posedge clk_i) cycle <= cycle + 1;

  task automatic fail(input string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
  endtask

  task automatic expect_eq(input string what, input logic [63:0] got, input logic [63:0] expected);
    if (got !== expected) begin
      fail($sformatf("%s: got 0x%0h, expected 0x%0h", what, got, expected));
    end
  endtask

  function automatic bit chance(int pct);
    return $urandom_range(0, 99) < pct;
  endfunction

  initial begin
    repeat (Watchdog) @(posedge clk_i);
    fail("watchdog expired, the test hung");
    $display("TEST FAILED");
    $finish;
  end

  // Q-Channel reference: two synchronizer flops, then one answer per request
  typedef enum {
    MRun,
    MStopped,
    MDenied
  } m_state_e;

  logic     m_sync1;
  logic     m_sync2;
  m_state_e m_state;
  int       accepts = 0;
  int       denies = 0;
  int       busy_denies = 0;

  function automatic bit busy_now();
    return axil_pending || regs_busy || desc_pending || job_active || wr_pending || rd_pending;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_sync1 <= 1'b1;
      m_sync2 <= 1'b1;
      m_state <= MRun;
    end else begin
      // outputs of the cycle that ends here
      expect_eq("qacceptn", qacceptn, m_state != MStopped);
      expect_eq("qdeny", qdeny, m_state == MDenied);
      expect_eq("qstopped", qstopped, m_state == MStopped);
      expect_eq("fetch_block", fetch_block, !m_sync2 || m_state != MRun);

      m_sync1 <= qreqn;
      m_sync2 <= m_sync1;
      case (m_state)
        MRun: begin
          if (!m_sync2) begin
            if (busy_now()) begin
              m_state <= MDenied;
              denies++;
            end else begin
              m_state <= MStopped;
              accepts++;
            end
          end
        end
        MStopped: if (m_sync2) m_state <= MRun;
        MDenied: if (m_sync2) m_state <= MRun;
        default: ;
      endcase
    end
  end

  // combinational outputs, checked between edges where the stimulus moves only on edges
  bit comb_check = 1'b1;

  always @(negedge clk_i) begin
    #1;
    if (comb_check) begin
      expect_eq("qactive", qactive, busy_now());
      expect_eq("unit_en", unit_en, unit_busy | unit_wake | {Units{!rst_ni}});
    end
  end

  // counter reference, written from the counter table; the unit registers its events before
  // counting, so the counters show the reference of one cycle earlier
  logic [31:0] m_perf[PerfCounters];
  logic [31:0] m_perf_last[PerfCounters];
  bit counted[PerfCounters];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < PerfCounters; i++) begin
        m_perf[i] = 0;
        m_perf_last[i] = 0;
      end
    end else begin
      for (int i = 0; i < PerfCounters; i++) begin
        expect_eq($sformatf("perf %0d", i), perf[i], m_perf_last[i]);
        if (m_perf_last[i] != 0) counted[i] = 1'b1;
        m_perf_last[i] = m_perf[i];
      end
      if (job_start) begin
        for (int i = 0; i < PerfCounters; i++) m_perf[i] = 0;
      end
      if (phase != PhaseIdle) begin
        int slot;
        m_perf[PerfCyclesJob] += 1;
        m_perf[PerfDistEvals] += dist_evals;
        m_perf[PerfCacheHits] += cache_hit;
        m_perf[PerfCacheMisses] += cache_miss;
        m_perf[PerfIterations] += iteration_done;
        case (phase)
          PhaseClear, PhaseBuild: begin
            m_perf[PerfCyclesBuild] += 1;
            m_perf[PerfReadBuild] += rd_beat ? 32 : 0;
            m_perf[PerfWriteBuild] += wr_bytes;
          end
          PhaseSample: begin
            m_perf[PerfCyclesSample] += 1;
            m_perf[PerfReadSample] += rd_beat ? 32 : 0;
            m_perf[PerfWriteSample] += wr_bytes;
          end
          PhaseGroup: begin
            m_perf[PerfCyclesGroup] += 1;
            m_perf[PerfReadGroup] += rd_beat ? 32 : 0;
            m_perf[PerfWriteGroup] += wr_bytes;
          end
          default: begin
            m_perf[PerfCyclesFinish] += 1;
            m_perf[PerfWriteFinish] += wr_bytes;
          end
        endcase
      end
    end
  end

  // stimulus
  task automatic set_busy(input logic [5:0] terms);
    {axil_pending, regs_busy, desc_pending, job_active, wr_pending, rd_pending} = terms;
  endtask

  task automatic do_reset();
    @(negedge clk_i);
    rst_ni = 1'b0;
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
  endtask

  // the controller lowers QREQn only while running, at any point in the cycle
  task automatic qreq_drop();
    while (!(qacceptn && !qdeny)) @(negedge clk_i);
    #($urandom_range(1, 8));
    qreqn = 1'b0;
  endtask

  task automatic qreq_raise();
    #($urandom_range(1, 8));
    qreqn = 1'b1;
  endtask

  task automatic wait_answer(output bit accepted);
    int cycles;
    cycles = 0;
    while (qacceptn && !qdeny) begin
      @(negedge clk_i);
      if (++cycles > 20) begin
        fail("no answer to the quiescence request");
        break;
      end
    end
    accepted = !qacceptn;
  endtask

  task automatic wait_run();
    int cycles;
    cycles = 0;
    while (!qacceptn || qdeny) begin
      @(negedge clk_i);
      if (++cycles > 20) begin
        fail("block did not return to run");
        break;
      end
    end
  endtask

  // one full handshake with the busy terms given, held until the answer
  task automatic handshake(input logic [5:0] terms, input bit expect_accept);
    bit accepted;
    @(negedge clk_i);
    set_busy(terms);
    qreq_drop();
    @(negedge clk_i);
    // fetches stop from the cycle the synchronized request is low
    wait_answer(accepted);
    if (accepted != expect_accept) begin
      fail($sformatf("busy terms %06b: %s", terms, accepted ? "accepted" : "denied"));
    end
    if (accepted) begin
      expect_eq("stopped", qstopped, 1);
      // a register access while stopped raises QACTIVE without a clock edge
      repeat ($urandom_range(0, 10)) @(negedge clk_i);
      #2;
      axil_pending = 1'b1;
      #1;
      expect_eq("qactive from axil", qactive, 1);
      expect_eq("still stopped", qstopped, 1);
    end
    qreq_raise();
    wait_run();
    @(negedge clk_i);
    set_busy('0);
  endtask

  task automatic test_qchannel();
    // every busy term alone, and none
    handshake('0, 1'b1);
    for (int t = 0; t < 6; t++) handshake(6'(1 << t), 1'b0);
    handshake('1, 1'b0);
    handshake('0, 1'b1);

    // requests at random points while the terms change every cycle
    for (int i = 0; i < 400; i++) begin
      fork
        begin
          repeat ($urandom_range(0, 30)) @(negedge clk_i);
          qreq_drop();
          while (qacceptn && !qdeny) @(negedge clk_i);
          repeat ($urandom_range(0, 20)) @(negedge clk_i);
          qreq_raise();
          wait_run();
        end
        begin
          for (int c = 0; c < 80; c++) begin
            @(negedge clk_i);
            if (m_state == MStopped) begin
              // a stopped block sees only the host knocking
              set_busy({chance(10), 5'b0});
            end else if (chance(40)) begin
              set_busy(chance(30) ? 6'b0 : 6'($urandom));
            end
          end
        end
      join
    end
    @(negedge clk_i);
    set_busy('0);
    if (accepts < 50 || denies < 50) begin
      fail($sformatf("too few answers of one kind: %0d accepted, %0d denied", accepts, denies));
    end

    // a job that runs through the request is denied, never accepted
    for (int i = 0; i < 50; i++) begin
      @(negedge clk_i);
      job_active = 1'b1;
      desc_pending = chance(50);
      fork
        begin
          repeat ($urandom_range(0, 40)) @(negedge clk_i);
          job_active = 1'b0;
          repeat ($urandom_range(0, 3)) @(negedge clk_i);
          desc_pending = 1'b0;
        end
        begin
          bit accepted;
          repeat ($urandom_range(0, 30)) @(negedge clk_i);
          qreq_drop();
          wait_answer(accepted);
          qreq_raise();
          wait_run();
        end
      join
    end

    // reset while stopped returns to run with the request still low
    handshake('0, 1'b1);
    qreq_drop();
    repeat (6) @(negedge clk_i);
    expect_eq("stopped before reset", qstopped, 1);
    do_reset();
    expect_eq("run in reset", {qacceptn, qdeny}, 2'b10);
    repeat (4) @(negedge clk_i);
    expect_eq("answered again after reset", qstopped, 1);
    qreq_raise();
    wait_run();
  endtask

  task automatic test_qactive();
    // QACTIVE follows every term without a clock edge
    for (int i = 0; i < 2000; i++) begin
      #($urandom_range(1, 9));
      set_busy(6'($urandom) & 6'($urandom));
      #1;
      expect_eq("qactive", qactive, busy_now());
    end
    set_busy('0);
    #1;
    expect_eq("qactive idle", qactive, 0);
  endtask

  task automatic test_units();
    for (int i = 0; i < 2000; i++) begin
      #($urandom_range(1, 9));
      unit_busy = Units'($urandom);
      unit_wake = Units'($urandom) & Units'($urandom);
      #1;
      expect_eq("unit_en", unit_en, unit_busy | unit_wake | {Units{!rst_ni}});
    end
    unit_busy = '0;
    unit_wake = '0;
    #1;
    expect_eq("unit_en idle", unit_en, 0);
  endtask

  task automatic test_counters();
    int jobs;
    jobs = 0;
    for (int c = 0; c < 20000; c++) begin
      @(negedge clk_i);
      job_start = 1'b0;
      if (phase == PhaseIdle && chance(5)) begin
        job_start = 1'b1;
        phase = PhaseClear;
        jobs++;
      end else if (phase != PhaseIdle && chance(3)) begin
        phase = (phase == PhaseDrain) ? PhaseIdle : phase_e'(phase + 1);
        if (chance(10)) phase = PhaseIdle;
      end else if (phase != PhaseIdle && chance(1)) begin
        // a start pulse while the phase still shows the old job
        job_start = 1'b1;
      end
      rd_beat = chance(50);
      wr_bytes = chance(50) ? 6'($urandom_range(0, 32)) : 6'd0;
      dist_evals = EvalBits'($urandom_range(0, 16));
      cache_hit = chance(30);
      cache_miss = chance(10);
      iteration_done = chance(5);
    end
    @(negedge clk_i);
    job_start = 1'b0;
    phase = PhaseIdle;
    repeat (50) @(negedge clk_i);
    if (jobs < 10) fail("too few jobs");
    for (int i = 0; i < PerfCounters; i++) begin
      if (!counted[i]) fail($sformatf("counter %0d never counted", i));
    end
    do_reset();
    @(negedge clk_i);
    for (int i = 0; i < PerfCounters; i++) expect_eq("counter after reset", perf[i], 0);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "qchannel";
    end
    do_reset();
    case (test_name)
      "qchannel": test_qchannel();
      "qactive": begin
        comb_check = 1'b0;
        test_qactive();
      end
      "units": begin
        comb_check = 1'b0;
        test_units();
      end
      "counters": test_counters();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    repeat (10) @(negedge clk_i);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
