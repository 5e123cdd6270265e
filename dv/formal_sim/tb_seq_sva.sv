module tb_seq_sva;

  import hfps_pkg::*;

  localparam int unsigned Cycles = 100000;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;

  always #5 clk_i = !clk_i;

  // one reset, in the first cycle
  initial begin
    #1 rst_ni = 1'b0;
    #9 rst_ni = 1'b1;
  end

  logic                 job_valid = 1'b0;
  job_t                 job = '0;
  logic                 abort = 1'b0;
  logic                 checkpoint_valid = 1'b0;
  logic [CountBits-1:0] checkpoint = '0;
  logic                 resume = 1'b0;
  logic                 halted = 1'b0;
  logic                 cpl_done = 1'b0;
  logic                 cpl_err = 1'b0;
  logic                 bld_clear_busy = 1'b0;
  logic                 ing_cmd_ready = 1'b0;
  logic                 ing_done = 1'b0;
  logic [CountBits-1:0] ing_admitted = '0;
  logic [CountBits-1:0] ing_crop = '0;
  logic [CountBits-1:0] ing_nan = '0;
  logic                 bld_cmd_ready = 1'b0;
  logic                 bld_done = 1'b0;
  logic                 bld_fault = 1'b0;
  status_e              bld_status = StatusOk;
  logic                 bld_start_found = 1'b0;
  point_t               bld_start = '0;
  bus_err_t             bld_bus_err = '0;
  logic                 bld_idle = 1'b1;
  logic                 ing_bld_busy = 1'b0;
  logic                 bld_busy = 1'b0;
  logic                 cache_clear_busy = 1'b0;
  logic                 max_clear_busy = 1'b0;
  logic                 topk_clear_busy = 1'b0;
  logic                 rbk_cmd_ready = 1'b0;
  logic                 ctr_valid = 1'b0;
  point_t               ctr = '0;
  logic                 qry_ready = 1'b0;
  logic                 qdone_valid = 1'b0;
  qdone_t               qdone = '0;
  logic                 retire_valid = 1'b0;
  tag_t                 retire_tag = '0;
  logic                 walk_ready = 1'b0;
  logic                 sample_valid = 1'b0;
  sample_t              sample = '0;
  logic                 fin_ready = 1'b0;
  logic                 cache_idle = 1'b1;
  logic                 out_cmd_ready = 1'b0;
  logic                 smp_ready = 1'b0;
  logic                 cpl_ready = 1'b0;
  bus_err_t             smp_bus_err = '0;
  logic                 smp_idle = 1'b1;
  logic                 ing_rbk_busy = 1'b0;
  logic                 cache_busy = 1'b0;
  logic                 out_busy = 1'b0;
  logic                 rd_pending = 1'b0;
  logic [  WrPorts-1:0] wr_pending = '0;

  hfps_seq_fv u_seq (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .job_valid_i       (job_valid),
      .job_i             (job),
      .abort_i           (abort),
      .checkpoint_valid_i(checkpoint_valid),
      .checkpoint_i      (checkpoint),
      .resume_i          (resume),
      .halted_i          (halted),
      .cpl_done_i        (cpl_done),
      .cpl_err_i         (cpl_err),
      .bld_clear_busy_i  (bld_clear_busy),
      .ing_cmd_ready_i   (ing_cmd_ready),
      .ing_done_i        (ing_done),
      .ing_admitted_i    (ing_admitted),
      .ing_crop_i        (ing_crop),
      .ing_nan_i         (ing_nan),
      .bld_cmd_ready_i   (bld_cmd_ready),
      .bld_done_i        (bld_done),
      .bld_fault_i       (bld_fault),
      .bld_status_i      (bld_status),
      .bld_start_found_i (bld_start_found),
      .bld_start_i       (bld_start),
      .bld_bus_err_i     (bld_bus_err),
      .bld_idle_i        (bld_idle),
      .ing_bld_busy_i    (ing_bld_busy),
      .bld_busy_i        (bld_busy),
      .cache_clear_busy_i(cache_clear_busy),
      .max_clear_busy_i  (max_clear_busy),
      .topk_clear_busy_i (topk_clear_busy),
      .rbk_cmd_ready_i   (rbk_cmd_ready),
      .ctr_valid_i       (ctr_valid),
      .ctr_i             (ctr),
      .qry_ready_i       (qry_ready),
      .qdone_valid_i     (qdone_valid),
      .qdone_i           (qdone),
      .retire_valid_i    (retire_valid),
      .retire_tag_i      (retire_tag),
      .walk_ready_i      (walk_ready),
      .sample_valid_i    (sample_valid),
      .sample_i          (sample),
      .fin_ready_i       (fin_ready),
      .cache_idle_i      (cache_idle),
      .out_cmd_ready_i   (out_cmd_ready),
      .smp_ready_i       (smp_ready),
      .cpl_ready_i       (cpl_ready),
      .smp_bus_err_i     (smp_bus_err),
      .smp_idle_i        (smp_idle),
      .ing_rbk_busy_i    (ing_rbk_busy),
      .cache_busy_i      (cache_busy),
      .out_busy_i        (out_busy),
      .rd_pending_i      (rd_pending),
      .wr_pending_i      (wr_pending)
  );

  bind hfps_seq_fv hfps_seq_sva u_sva (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .take         (take),
      .serial       (job_i.serial),
      .record       (record),
      .record_tag   (cpl.tag),
      .cpl_done_i   (cpl_done_i),
      .held_q       (held_q),
      .recorded_q   (recorded_q),
      .handoff      (handoff),
      .bld_clear    (bld_clear),
      .bld_err_clear(bld_err_clear),
      .bld_start    (bld_start),
      .bld_cmd_valid(bld_cmd_valid),
      .ing_cmd_valid(ing_cmd_valid),
      .bld_bank     (bld_bank),
      .smp_bank     (smp_bank),
      .smp_held_q   (smp_held_q)
  );

  function automatic logic chance(int unsigned pct);
    return $urandom_range(0, 99) < pct;
  endfunction

  function automatic logic [255:0] noise();
    logic [255:0] bits;
    for (int i = 0; i < 8; i++) bits[32*i+:32] = $urandom;
    return bits;
  endfunction

  // a short job, numbered in descriptor order, serial only after a clean check
  function automatic job_t new_job(int unsigned serial_pct, int unsigned error_pct);
    job_t j;
    j = '0;
    j.mode = mode_e'($urandom_range(0, 2));
    j.format = fmt_e'($urandom_range(0, 1));
    j.m = CountBits'($urandom_range(1, 2));
    j.n = j.m + CountBits'($urandom_range(0, 1));
    j.k = KBits'($urandom_range(1, 2));
    j.start = '0;
    j.radius_sq = $urandom;
    j.input_addr = AddrBits'(noise());
    j.page_coord_addr = AddrBits'(noise());
    j.page_dist_addr = AddrBits'(noise());
    j.sample_addr = AddrBits'(noise());
    j.coord_out_addr = AddrBits'(noise());
    j.group_addr = AddrBits'(noise());
    j.tag = 32'(u_seq.taken_q);
    if (chance(error_pct)) begin
      j.status = chance(50) ? 8'(StatusDescError) : 8'(StatusBusError);
    end else begin
      j.serial = chance(serial_pct);
    end
    return j;
  endfunction

  // rates change every few hundred cycles, so the slots fill, wait and drain in turn
  int unsigned ready_pct;
  int unsigned done_pct;
  int unsigned response_pct;
  int unsigned fault_pct;
  int unsigned serial_pct;
  int unsigned error_pct;
  int unsigned halt_len;

  task automatic drive();
    logic taken;

    // the job offered at the last edge was taken unless the harness saw it wait
    taken = job_valid && !u_seq.job_wait_q;
    if (taken || !job_valid) begin
      job_valid = chance(30);
      if (job_valid) job = new_job(serial_pct, error_pct);
    end

    cpl_done = u_seq.cpl_open_q && chance(response_pct);
    cpl_err  = cpl_done && chance(15);
    if (u_seq.cpl_error_q) begin
      halted = 1'b1;
    end else if (halted && $urandom_range(0, halt_len) == 0) begin
      halted = 1'b0;
    end

    ing_done        = u_seq.ing_open_q && chance(done_pct);
    bld_done        = u_seq.bld_open_q && u_seq.ing_ended_q && chance(done_pct);
    bld_fault       = u_seq.bld_open_q && chance(fault_pct);
    bld_status      = chance(50) ? StatusCubeOverflow : StatusPageOverflow;
    bld_start_found = chance(95);
    bld_start       = point_t'(noise());
    ing_admitted    = CountBits'($urandom_range(0, 3));
    ing_crop        = CountBits'(chance(20));
    ing_nan         = CountBits'(chance(20));
    bld_bus_err     = chance(fault_pct) ? bus_err_t'(noise()) : '0;
    smp_bus_err     = chance(fault_pct) ? bus_err_t'(noise()) : '0;
    abort           = chance(fault_pct / 2);

    bld_clear_busy   = chance(30);
    cache_clear_busy = chance(30);
    max_clear_busy   = chance(20);
    topk_clear_busy  = chance(20);
    ing_cmd_ready    = chance(ready_pct);
    bld_cmd_ready    = chance(ready_pct);
    rbk_cmd_ready    = chance(ready_pct);
    qry_ready        = chance(ready_pct);
    walk_ready       = chance(ready_pct);
    fin_ready        = chance(ready_pct);
    out_cmd_ready    = chance(ready_pct);
    smp_ready        = chance(ready_pct);
    cpl_ready        = chance(ready_pct);
    ctr_valid        = chance(40);
    ctr              = point_t'(noise());
    sample_valid     = chance(40);
    sample           = sample_t'(noise());
    qdone_valid      = chance(30);
    qdone            = qdone_t'(noise());
    retire_valid     = chance(30);
    retire_tag       = tag_t'($urandom);
    cache_idle       = chance(70);
    checkpoint_valid = chance(10);
    checkpoint       = CountBits'($urandom_range(0, 2));
    resume           = chance(20);
    bld_idle         = chance(70);
    smp_idle         = chance(70);
    ing_bld_busy     = chance(30);
    bld_busy         = chance(30);
    ing_rbk_busy     = chance(30);
    cache_busy       = chance(30);
    out_busy         = chance(30);
    rd_pending       = chance(40);
    wr_pending       = WrPorts'($urandom);
  endtask

  // The traffic is as free as in the proof, so it breaks the sequencer's own input checks (a
  // sample without a walk, a qdone for an idle tag). Those checks run in the unit tests instead.
  initial $assertoff(0, u_seq.dut);

  initial begin
    int unsigned missed;

    @(posedge rst_ni);
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      if (cycle % 400 == 0) begin
        ready_pct    = $urandom_range(30, 100);
        done_pct     = $urandom_range(10, 80);
        response_pct = $urandom_range(5, 60);
        fault_pct    = chance(50) ? 0 : $urandom_range(1, 4);
        serial_pct   = $urandom_range(0, 80);
        error_pct    = $urandom_range(0, 20);
        halt_len     = $urandom_range(2, 60);
      end
      @(negedge clk_i);
      drive();
    end

    missed = u_seq.u_sva.missed();
    if (formal_sim_pkg::failures == 0 && missed == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
