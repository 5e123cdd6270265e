/* verilator coverage_off */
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
  logic                jobs_held = 1'b0;
  logic                wr_pending = 1'b0;
  logic                rd_pending = 1'b0;
  logic                fetch_block;
  logic                qstopped;
  logic [   Units-1:0] unit_busy = '0;
  logic [   Units-1:0] unit_wake = '0;
  logic [   Units-1:0] unit_en;
  logic                bld_start = 1'b0;
  phase_e              bld_phase = PhaseIdle;
  logic                handoff = 1'b0;
  phase_e              smp_phase = PhaseIdle;
  logic                cpl_done = 1'b0;
  logic                rd_beat_bld = 1'b0;
  logic                rd_beat_smp = 1'b0;
  logic [         5:0] wr_bytes_bld = '0;
  logic [         5:0] wr_bytes_smp = '0;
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
    .jobs_held_i   (jobs_held),
    .wr_pending_i  (wr_pending),
    .rd_pending_i  (rd_pending),
    .fetch_block_o (fetch_block),
    .qstopped_o    (qstopped),
    .unit_busy_i   (unit_busy),
    .unit_wake_i   (unit_wake),
    .unit_en_o     (unit_en),
    .bld_start_i   (bld_start),
    .bld_phase_i   (bld_phase),
    .handoff_i     (handoff),
    .smp_phase_i   (smp_phase),
    .cpl_done_i    (cpl_done),
    .rd_beat_bld_i (rd_beat_bld),
    .rd_beat_smp_i (rd_beat_smp),
    .wr_bytes_bld_i(wr_bytes_bld),
    .wr_bytes_smp_i(wr_bytes_smp),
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
    return axil_pending || regs_busy || desc_pending || jobs_held || wr_pending || rd_pending;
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

  // counter reference, written from the counter table: one set per slot, the sample set taken
  // from the build set at the handoff, and the visible set from the sample set at the record
  typedef logic [31:0] counts_t[PerfCounters];

  counts_t m_build;
  counts_t m_sample;
  counts_t m_visible;
  bit counted[PerfCounters];
  int records = 0;

  function automatic void add_events(ref counts_t counts, input phase_e phase, input logic rd_beat,
                                     input logic [5:0] wr_bytes, input int evals, input bit hit,
                                     input bit miss, input bit iteration);
    if (phase == PhaseIdle) return;
    counts[PerfCyclesJob] += 1;
    counts[PerfDistEvals] += evals;
    counts[PerfCacheHits] += hit;
    counts[PerfCacheMisses] += miss;
    counts[PerfIterations] += iteration;
    case (phase)
      PhaseClear, PhaseBuild, PhaseWait: begin
        counts[PerfCyclesBuild] += 1;
        counts[PerfReadBuild] += rd_beat ? 32 : 0;
        counts[PerfWriteBuild] += wr_bytes;
      end
      PhaseSample: begin
        counts[PerfCyclesSample] += 1;
        counts[PerfReadSample] += rd_beat ? 32 : 0;
        counts[PerfWriteSample] += wr_bytes;
      end
      PhaseGroup: begin
        counts[PerfCyclesGroup] += 1;
        counts[PerfReadGroup] += rd_beat ? 32 : 0;
        counts[PerfWriteGroup] += wr_bytes;
      end
      default: begin
        counts[PerfCyclesFinish] += 1;
        counts[PerfWriteFinish] += wr_bytes;
      end
    endcase
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < PerfCounters; i++) begin
        m_build[i] = 0;
        m_sample[i] = 0;
        m_visible[i] = 0;
      end
    end else begin
      // the visible set changes only at the edge of a record
      for (int i = 0; i < PerfCounters; i++) begin
        expect_eq($sformatf("perf %0d", i), perf[i], m_visible[i]);
        if (m_visible[i] != 0) counted[i] = 1'b1;
      end

      if (bld_start) begin
        for (int i = 0; i < PerfCounters; i++) m_build[i] = 0;
      end
      add_events(m_build, bld_phase, rd_beat_bld, wr_bytes_bld, 0, 1'b0, 1'b0, 1'b0);
      if (handoff) begin
        m_sample = m_build;
      end else begin
        add_events(m_sample, smp_phase, rd_beat_smp, wr_bytes_smp, int'(dist_evals), cache_hit,
                   cache_miss, iteration_done);
      end
      if (cpl_done) begin
        m_visible = m_sample;
        records++;
      end
    end
  end

  // stimulus
  task automatic set_busy(input logic [5:0] terms);
    {axil_pending, regs_busy, desc_pending, jobs_held, wr_pending, rd_pending} = terms;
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
      jobs_held = 1'b1;
      desc_pending = chance(50);
      fork
        begin
          repeat ($urandom_range(0, 40)) @(negedge clk_i);
          jobs_held = 1'b0;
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

  // two slots: the build slot clears, builds, waits and hands off, or drains after a fault and
  // hands off; the sample slot clears, samples, groups, finishes or drains, and ends on its record
  phase_e bld_next_phase;
  int overlaps = 0;
  int quick_records = 0;
  int held_denies = 0;

  task automatic slot_step(input int start_pct, input int advance_pct);
    bit smp_free;
    @(negedge clk_i);
    bld_start = 1'b0;
    handoff = 1'b0;
    cpl_done = 1'b0;

    // sample slot, a record ends it and leaves it idle in the next cycle
    smp_free = (smp_phase == PhaseIdle);
    if (smp_phase == PhaseFinish && chance(advance_pct)) begin
      cpl_done = 1'b1;
    end else if (smp_phase != PhaseIdle && smp_phase != PhaseFinish && chance(advance_pct)) begin
      case (smp_phase)
        PhaseBuild: smp_phase = chance(90) ? PhaseSample : PhaseDrain;
        PhaseSample: smp_phase = chance(80) ? PhaseGroup : PhaseFinish;
        PhaseGroup: smp_phase = chance(80) ? PhaseFinish : PhaseDrain;
        default: smp_phase = PhaseFinish;
      endcase
    end

    // build slot
    if (bld_phase == PhaseIdle) begin
      if (chance(start_pct)) begin
        bld_start = 1'b1;
        bld_phase = PhaseClear;
      end
    end else if ((bld_phase == PhaseWait || bld_phase == PhaseDrain) && smp_free
                 && chance(advance_pct)) begin
      handoff = 1'b1;
    end else if (chance(advance_pct)) begin
      case (bld_phase)
        PhaseClear: bld_phase = PhaseBuild;
        PhaseBuild: bld_phase = chance(85) ? PhaseWait : PhaseDrain;
        default: ;
      endcase
    end
    if (bld_phase != PhaseIdle && smp_phase != PhaseIdle) overlaps++;
    jobs_held = (bld_phase != PhaseIdle) || (smp_phase != PhaseIdle);

    // events of either slot at any time, counted only in a phase that counts them
    rd_beat_bld = chance(50);
    rd_beat_smp = chance(50);
    wr_bytes_bld = chance(50) ? 6'($urandom_range(0, 32)) : 6'd0;
    wr_bytes_smp = chance(50) ? 6'($urandom_range(0, 32)) : 6'd0;
    dist_evals = EvalBits'($urandom_range(0, 16));
    cache_hit = chance(30);
    cache_miss = chance(10);
    iteration_done = chance(5);
    // the record is the job's last write and no lane or cache event falls in its cycle
    if (cpl_done) begin
      wr_bytes_smp = '0;
      dist_evals = '0;
      cache_hit = chance(5);
      cache_miss = 1'b0;
    end
  endtask

  // the phase registers of the sequencer move a cycle after the pulses
  task automatic slot_settle();
    if (handoff) begin
      @(negedge clk_i);
      handoff = 1'b0;
      bld_start = 1'b0;
      cpl_done = 1'b0;
      bld_phase = PhaseIdle;
      smp_phase = PhaseBuild;
      jobs_held = 1'b1;
    end
    if (cpl_done) begin
      @(negedge clk_i);
      cpl_done = 1'b0;
      bld_start = 1'b0;
      smp_phase = PhaseIdle;
      jobs_held = (bld_phase != PhaseIdle);
    end
  endtask

  task automatic test_counters();
    int jobs;
    jobs = 0;
    for (int c = 0; c < 20000; c++) begin
      slot_step(5, 3);
      if (bld_start) jobs++;
      slot_settle();
    end
    repeat (3000) begin
      if (bld_phase == PhaseIdle && smp_phase == PhaseIdle) break;
      slot_step(0, 10);
      slot_settle();
    end
    @(negedge clk_i);
    bld_start = 1'b0;
    handoff = 1'b0;
    cpl_done = 1'b0;
    repeat (50) @(negedge clk_i);
    if (jobs < 30 || records < 30) fail($sformatf("too few jobs: %0d, %0d records", jobs, records));
    if (overlaps < 1000) fail($sformatf("two jobs overlapped in only %0d cycles", overlaps));
    for (int i = 0; i < PerfCounters; i++) begin
      if (!counted[i]) fail($sformatf("counter %0d never counted", i));
    end
    do_reset();
    @(negedge clk_i);
    for (int i = 0; i < PerfCounters; i++) expect_eq("counter after reset", perf[i], 0);
  endtask

  // records and handoffs at their closest: a record two cycles after a handoff, a start right
  // after a handoff, and a handoff right after a record
  task automatic test_handoff();
    for (int round = 0; round < 300; round++) begin
      // build a job while the sample slot runs another
      @(negedge clk_i);
      bld_start = 1'b1;
      bld_phase = PhaseClear;
      jobs_held = 1'b1;
      rd_beat_bld = 1'b1;
      wr_bytes_bld = 6'($urandom_range(1, 32));
      @(negedge clk_i);
      bld_start = 1'b0;
      bld_phase = PhaseBuild;
      repeat ($urandom_range(0, 6)) begin
        @(negedge clk_i);
        rd_beat_bld = chance(50);
        wr_bytes_bld = 6'($urandom_range(0, 32));
        rd_beat_smp = chance(50);
        wr_bytes_smp = 6'($urandom_range(0, 32));
      end
      @(negedge clk_i);
      bld_phase = PhaseWait;
      // the earlier job's record, then the handoff in the next cycle or later
      if (smp_phase != PhaseIdle) begin
        smp_phase = PhaseFinish;
        wr_bytes_smp = '0;
        dist_evals = '0;
        @(negedge clk_i);
        cpl_done = 1'b1;
        @(negedge clk_i);
        cpl_done = 1'b0;
        smp_phase = PhaseIdle;
        repeat ($urandom_range(0, 2)) @(negedge clk_i);
      end
      handoff = 1'b1;
      @(negedge clk_i);
      handoff = 1'b0;
      bld_phase = PhaseIdle;
      smp_phase = PhaseBuild;
      // a new job may start in the cycle after the handoff
      if (chance(50)) begin
        bld_start = 1'b1;
        bld_phase = PhaseClear;
        @(negedge clk_i);
        bld_start = 1'b0;
      end
      // the sample slot's job may end at once
      if (chance(30)) begin
        smp_phase = PhaseFinish;
        wr_bytes_smp = '0;
        dist_evals = '0;
        @(negedge clk_i);
        cpl_done = 1'b1;
        quick_records++;
        @(negedge clk_i);
        cpl_done = 1'b0;
        smp_phase = PhaseIdle;
      end else begin
        smp_phase = PhaseSample;
        repeat ($urandom_range(1, 5)) begin
          @(negedge clk_i);
          dist_evals = EvalBits'($urandom_range(0, 16));
          rd_beat_smp = chance(50);
          wr_bytes_smp = 6'($urandom_range(0, 32));
          iteration_done = chance(30);
        end
      end
      if (bld_phase != PhaseIdle) begin
        // the job started after the handoff drains and leaves with no record in this round
        @(negedge clk_i);
        bld_phase = PhaseDrain;
        @(negedge clk_i);
        bld_phase = PhaseWait;
      end
    end
    // finish the last sample job
    if (smp_phase != PhaseIdle) begin
      @(negedge clk_i);
      smp_phase = PhaseFinish;
      wr_bytes_smp = '0;
      dist_evals = '0;
      @(negedge clk_i);
      cpl_done = 1'b1;
      @(negedge clk_i);
      cpl_done = 1'b0;
      smp_phase = PhaseIdle;
    end
    @(negedge clk_i);
    bld_phase = PhaseIdle;
    jobs_held = 1'b0;
    repeat (10) @(negedge clk_i);
    if (records < 250 || quick_records < 30) begin
      fail($sformatf("too few records: %0d, %0d right after the handoff", records, quick_records));
    end
  endtask

  // quiescence requests while jobs move through the slots: denied while either slot holds one
  task automatic test_slots();
    for (int round = 0; round < 200; round++) begin
      bit accepted;
      repeat ($urandom_range(0, 40)) begin
        slot_step(10, 10);
        slot_settle();
      end
      // some requests find both slots empty
      if (chance(30)) begin
        repeat (2000) begin
          if (!jobs_held) break;
          slot_step(0, 30);
          slot_settle();
        end
        @(negedge clk_i);
        bld_start = 1'b0;
        handoff = 1'b0;
        cpl_done = 1'b0;
      end
      // the request is answered a few cycles after it falls, with the slots frozen meanwhile
      qreq_drop();
      repeat (3) @(negedge clk_i);
      wait_answer(accepted);
      if (!accepted) begin
        if ((bld_phase != PhaseIdle) != (smp_phase != PhaseIdle)) held_denies++;
      end else if (jobs_held) begin
        fail("accepted while a slot holds a job");
      end
      qreq_raise();
      wait_run();
    end
    if (held_denies < 20) fail($sformatf("only %0d denies with one slot busy", held_denies));
    if (accepts < 10) fail($sformatf("only %0d accepts", accepts));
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
      "handoff": test_handoff();
      "slots": test_slots();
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
/* verilator coverage_on */
