/* verilator coverage_off */
module tb_hfps_pwr_regs;
  import hfps_pkg::*;

  localparam int unsigned Watchdog = 300000;
  localparam int unsigned EvalBits = $clog2(CFG.lanes) + 1;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;

  always #5 clk_i = !clk_i;

  // a falling edge before the first clock, so flops that start at random values are reset
  initial #1 rst_ni = 1'b0;

  logic        s_awvalid = 1'b0;
  logic        s_awready;
  logic [11:0] s_awaddr = '0;
  logic        s_wvalid = 1'b0;
  logic        s_wready;
  logic [31:0] s_wdata = '0;
  logic        s_bvalid;
  logic        s_bready = 1'b1;
  logic [ 1:0] s_bresp;
  logic        s_arvalid = 1'b0;
  logic        s_arready;
  logic        s_rvalid;
  logic [31:0] s_rdata;
  logic [ 1:0] s_rresp;
  logic        irq;

  logic                 rd_req_valid;
  logic                 rd_req_ready = 1'b1;
  rd_req_t              rd_req;
  logic                 rd_rsp_valid = 1'b0;
  logic                 rd_rsp_ready;
  rd_rsp_t              rd_rsp = '0;
  logic                 job_valid;
  logic                 job_ready = 1'b0;
  job_t                 job;
  seq_status_t          status;
  logic                 bld_full = 1'b0;
  logic                 smp_full = 1'b0;
  logic                 bld_start = 1'b0;
  logic                 handoff = 1'b0;
  phase_e               bld_phase = PhaseIdle;
  phase_e               smp_phase = PhaseIdle;
  logic                 halted;
  logic                 abort;
  logic                 checkpoint_valid;
  logic [CountBits-1:0] checkpoint;
  logic                 resume;
  logic [ AddrBits-1:0] cpl_addr;
  logic                 cpl_done = 1'b0;
  logic                 dbg_req_valid;
  dbg_req_t             dbg_req;
  perf_t                perf;
  logic                 regs_busy;
  logic                 desc_pending;
  logic                 fetch_block;
  logic                 qstopped;
  logic                 axil_pending;
  logic                 qreqn = 1'b1;
  logic                 qacceptn;
  logic                 qdeny;
  logic                 qactive;
  logic [   Units-1:0]  unit_en;

  int beats_left = 0;
  int wait_left = 0;

  assign axil_pending = s_awvalid || s_wvalid || s_arvalid;

  hfps_regs #(
    .CFG      (CFG),
    .job_t    (job_t),
    .rd_req_t (rd_req_t),
    .rd_rsp_t (rd_rsp_t),
    .dbg_req_t(dbg_req_t)
  ) u_regs (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .live_i            (rst_ni),
    .s_awvalid_i       (s_awvalid),
    .s_awready_o       (s_awready),
    .s_awaddr_i        (s_awaddr),
    .s_wvalid_i        (s_wvalid),
    .s_wready_o        (s_wready),
    .s_wdata_i         (s_wdata),
    .s_wstrb_i         (4'hF),
    .s_bvalid_o        (s_bvalid),
    .s_bready_i        (s_bready),
    .s_bresp_o         (s_bresp),
    .s_arvalid_i       (s_arvalid),
    .s_arready_o       (s_arready),
    .s_araddr_i        (RegStatus),
    .s_rvalid_o        (s_rvalid),
    .s_rready_i        (1'b1),
    .s_rdata_o         (s_rdata),
    .s_rresp_o         (s_rresp),
    .irq_o             (irq),
    .rd_req_valid_o    (rd_req_valid),
    .rd_req_ready_i    (rd_req_ready),
    .rd_req_o          (rd_req),
    .rd_rsp_valid_i    (rd_rsp_valid),
    .rd_rsp_ready_o    (rd_rsp_ready),
    .rd_rsp_i          (rd_rsp),
    .job_valid_o       (job_valid),
    .job_ready_i       (job_ready),
    .job_o             (job),
    .status_i          (status),
    .iteration_i       ('0),
    .abort_o           (abort),
    .checkpoint_valid_o(checkpoint_valid),
    .checkpoint_o      (checkpoint),
    .resume_o          (resume),
    .halted_o          (halted),
    .cpl_addr_o        (cpl_addr),
    .cpl_done_i        (cpl_done),
    .cpl_err_i         (1'b0),
    .cpl_resp_i        (RespOkay),
    .cpl_i             ('0),
    .cpl_buserr_i      ('0),
    .dbg_req_valid_o   (dbg_req_valid),
    .dbg_req_o         (dbg_req),
    .dbg_build_valid_i (1'b0),
    .dbg_build_data_i  ('0),
    .dbg_max_valid_i   (1'b0),
    .dbg_max_data_i    ('0),
    .perf_i            (perf),
    .fetch_block_i     (fetch_block),
    .qstopped_i        (qstopped),
    .regs_busy_o       (regs_busy),
    .desc_pending_o    (desc_pending)
  );

  hfps_pwr #(
    .CFG(CFG)
  ) u_pwr (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .qreqn_i       (qreqn),
    .qacceptn_o    (qacceptn),
    .qdeny_o       (qdeny),
    .qactive_o     (qactive),
    .axil_pending_i(axil_pending),
    .regs_busy_i   (regs_busy),
    .desc_pending_i(desc_pending),
    .jobs_held_i   (bld_full || smp_full),
    .wr_pending_i  (1'b0),
    .rd_pending_i  (rd_req_valid || rd_rsp_valid || beats_left > 0),
    .fetch_block_o (fetch_block),
    .qstopped_o    (qstopped),
    .unit_busy_i   ('0),
    .unit_wake_i   ('0),
    .unit_en_o     (unit_en),
    .bld_start_i   (bld_start),
    .bld_phase_i   (bld_phase),
    .handoff_i     (handoff),
    .smp_phase_i   (smp_phase),
    .cpl_done_i    (cpl_done),
    .rd_beat_bld_i (1'b0),
    .rd_beat_smp_i (1'b0),
    .wr_bytes_bld_i('0),
    .wr_bytes_smp_i('0),
    .dist_evals_i  (EvalBits'(0)),
    .cache_hit_i   (1'b0),
    .cache_miss_i  (1'b0),
    .iteration_i   (1'b0),
    .perf_o        (perf)
  );

  int errors = 0;
  longint unsigned cycle = 0;

  always @(posedge clk_i) cycle <= cycle + 1;

  task automatic fail(input string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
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

  // memory returns zero descriptors after a short delay

  always @(negedge clk_i) begin
    rd_rsp_valid <= 1'b0;
    if (!rst_ni) begin
      beats_left = 0;
    end else if (beats_left > 0) begin
      if (wait_left > 0) begin
        wait_left--;
      end else begin
        rd_rsp_valid <= 1'b1;
        rd_rsp.id <= '0;
        rd_rsp.resp <= RespOkay;
        rd_rsp.data <= '0;
        rd_rsp.last <= (beats_left == 1);
        beats_left--;
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && rd_req_valid && rd_req_ready) begin
      beats_left = int'(rd_req.len) + 1;
      wait_left = $urandom_range(0, 8);
    end
  end

  // sequencer: a job builds in the build slot, moves to a free sample slot and completes there
  int jobs = 0;
  int bld_hold = 0;
  int smp_hold = 0;
  bit taken = 1'b0;

  always @(posedge clk_i) begin
    taken <= job_valid && job_ready;
  end

  always_comb begin
    status = '0;
    status.active = bld_full || smp_full;
    status.phase = smp_full ? PhaseSample : bld_full ? PhaseBuild : PhaseIdle;
    status.bld_busy = bld_full;
    status.bld_phase = bld_phase;
    status.smp_busy = smp_full;
  end

  always @(negedge clk_i) begin
    cpl_done <= 1'b0;
    bld_start <= 1'b0;
    handoff <= 1'b0;
    if (!rst_ni) begin
      job_ready <= 1'b0;
      bld_full = 1'b0;
      smp_full = 1'b0;
      bld_phase <= PhaseIdle;
      smp_phase <= PhaseIdle;
    end else begin
      // the phases show the slots as they were in the cycle that ends here
      bld_phase <= bld_full ? PhaseBuild : PhaseIdle;
      smp_phase <= !smp_full ? PhaseIdle : (smp_hold == 0) ? PhaseFinish : PhaseSample;
      if (cpl_done) begin
        smp_full = 1'b0;
      end else if (smp_full) begin
        if (smp_hold > 0) smp_hold--;
        else cpl_done <= 1'b1;
      end
      if (taken) begin
        bld_full = 1'b1;
        bld_start <= 1'b1;
        bld_hold = $urandom_range(0, 12);
        jobs++;
      end else if (bld_full && bld_hold > 0) begin
        bld_hold--;
      end else if (bld_full && !smp_full && !cpl_done) begin
        bld_full = 1'b0;
        smp_full = 1'b1;
        smp_hold = $urandom_range(2, 14);
        handoff <= 1'b1;
      end
      job_ready <= !bld_full && !taken && chance(70);
    end
  end

  // host writes doorbells at any time, one access at a time
  int doorbells = 0;
  int writes_done = 0;
  bit host_enable = 1'b1;

  task automatic host_write(input logic [11:0] addr, input logic [31:0] data);
    @(negedge clk_i);
    s_awvalid = 1'b1;
    s_awaddr = addr;
    s_wvalid = 1'b1;
    s_wdata = data;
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
    join
    do @(posedge clk_i); while (!s_bvalid);
    writes_done++;
  endtask

  initial begin : host
    logic [15:0] prod;
    prod = 0;
    @(posedge rst_ni);
    // size zero wraps at 65,536, so the rings never fill here
    host_write(RegDringSize, 0);
    host_write(RegCringSize, 0);
    forever begin
      if (host_enable) begin
        prod++;
        host_write(RegDringProd, 32'(prod));
        doorbells++;
      end
      // bursts of doorbells with quiet gaps, so requests meet both
      if (chance(10)) begin
        repeat ($urandom_range(100, 600)) @(negedge clk_i);
      end else begin
        repeat ($urandom_range(0, 40)) @(negedge clk_i);
      end
    end
  end

  // checks every cycle
  int stopped_cycles = 0;
  logic sync1 = 1'b1;
  logic sync2 = 1'b1;
  bit run_prev = 1'b1;
  bit req_prev = 1'b0;

  // no fetch starts from the cycle the synchronized request is low
  always @(posedge clk_i) begin
    if (rst_ni && rd_req_valid && !req_prev && !run_prev) begin
      fail("descriptor fetch started after the request fell");
    end
    run_prev = sync2 && qacceptn && !qdeny;
    req_prev = rd_req_valid && !rd_req_ready;
    sync1 <= qreqn;
    sync2 <= sync1;
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (qstopped) begin
        stopped_cycles++;
        if (bld_full || smp_full || desc_pending || rd_req_valid || job_valid
            || beats_left > 0) begin
          fail("activity while stopped");
        end
        if (doorbells > jobs) fail("stopped with a doorbell not yet run");
        if ((s_awvalid && s_awready) || (s_wvalid && s_wready) || (s_arvalid && s_arready)) begin
          fail("register access taken while stopped");
        end
        if (!qacceptn && axil_pending && !qactive) begin
          fail("waiting access without QACTIVE");
        end
      end
      if (qactive !== (desc_pending || bld_full || smp_full || regs_busy || axil_pending
                       || rd_req_valid || rd_rsp_valid || beats_left > 0)) begin
        fail("QACTIVE differs from the activity terms");
      end
    end
  end

  // Q-Channel controller
  int accepts = 0;
  int denies = 0;

  initial begin : controller
    @(posedge rst_ni);
    repeat (20) @(negedge clk_i);
    for (int i = 0; i < 300; i++) begin
      repeat ($urandom_range(0, 60)) @(negedge clk_i);
      #($urandom_range(1, 8));
      qreqn = 1'b0;
      while (qacceptn && !qdeny) @(negedge clk_i);
      if (!qacceptn) begin
        accepts++;
        repeat ($urandom_range(0, 40)) @(negedge clk_i);
      end else begin
        denies++;
      end
      #($urandom_range(1, 8));
      qreqn = 1'b1;
      while (!qacceptn || qdeny) @(negedge clk_i);
    end
    host_enable = 1'b0;

    // everything posted is consumed once the requests stop
    repeat (200) @(negedge clk_i);
    for (int c = 0; c < 20000 && (desc_pending || bld_full || smp_full); c++) @(negedge clk_i);
    if (desc_pending || bld_full || smp_full) fail("doorbell left unfetched");
    if (jobs != doorbells) fail($sformatf("%0d doorbells, %0d jobs", doorbells, jobs));
    if (accepts < 30 || denies < 30) begin
      fail($sformatf("too few answers of one kind: %0d accepted, %0d denied", accepts, denies));
    end
    if (stopped_cycles == 0) fail("never stopped");
    $display("%0d doorbells, %0d requests accepted, %0d denied", doorbells, accepts, denies);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

  initial begin
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
  end

endmodule
/* verilator coverage_on */
