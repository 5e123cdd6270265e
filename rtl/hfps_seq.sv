// reset sampled by disable iff
/* verilator lint_off SYNCASYNCNET */
module hfps_seq #(
    parameter hfps_pkg::cfg_t CFG = hfps_pkg::CFG,
    parameter type job_t = hfps_pkg::job_t,
    parameter type job_ctx_t = hfps_pkg::job_ctx_t,
    parameter type seq_status_t = hfps_pkg::seq_status_t,
    parameter type ingest_cmd_t = hfps_pkg::ingest_cmd_t,
    parameter type build_cmd_t = hfps_pkg::build_cmd_t,
    parameter type cache_cmd_t = hfps_pkg::cache_cmd_t,
    parameter type out_cmd_t = hfps_pkg::out_cmd_t,
    parameter type query_t = hfps_pkg::query_t,
    parameter type qdone_t = hfps_pkg::qdone_t,
    parameter type sample_t = hfps_pkg::sample_t,
    parameter type out_sample_t = hfps_pkg::out_sample_t,
    parameter type cpl_t = hfps_pkg::cpl_t,
    localparam int unsigned BankW = $clog2(CFG.banks)
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  job_valid_i,
    output logic                                  job_ready_o,
    input  job_t                                  job_i,
    input  logic                                  abort_i,
    input  logic                                  checkpoint_valid_i,
    input  logic        [hfps_pkg::CountBits-1:0] checkpoint_i,
    input  logic                                  resume_i,
    input  logic                                  halted_i,
    input  logic                                  cpl_done_i,
    input  logic                                  cpl_err_i,
    output seq_status_t                           status_o,
    output logic        [hfps_pkg::CountBits-1:0] iteration_o,
    output logic                                  iteration_done_o,
    output logic                                  busy_o,

    // build slot
    output logic                                         bld_clear_o,
    output logic                                         bld_discard_o,
    output logic                                         bld_err_clear_o,
    output logic               [              BankW-1:0] bld_bank_o,
    input  logic                                         bld_clear_busy_i,
    output logic                                         ing_cmd_valid_o,
    input  logic                                         ing_cmd_ready_i,
    output ingest_cmd_t                                  ing_cmd_o,
    input  logic                                         ing_done_i,
    input  logic               [hfps_pkg::CountBits-1:0] ing_admitted_i,
    input  logic               [hfps_pkg::CountBits-1:0] ing_crop_i,
    input  logic               [hfps_pkg::CountBits-1:0] ing_nan_i,
    output logic                                         bld_cmd_valid_o,
    input  logic                                         bld_cmd_ready_i,
    output build_cmd_t                                   bld_cmd_o,
    input  logic                                         bld_done_i,
    input  logic                                         bld_fault_i,
    input  hfps_pkg::status_e                            bld_status_i,
    input  logic                                         bld_start_found_i,
    input  hfps_pkg::point_t                             bld_start_i,
    input  hfps_pkg::bus_err_t                           bld_bus_err_i,
    input  logic                                         bld_idle_i,
    input  logic                                         ing_bld_busy_i,
    input  logic                                         bld_busy_i,

    // sample slot
    output logic                                       smp_clear_o,
    output logic                                       smp_discard_o,
    output logic                                       smp_err_clear_o,
    output logic               [            BankW-1:0] smp_bank_o,
    output hfps_pkg::split_t                           smp_split_o,
    input  logic                                       cache_clear_busy_i,
    input  logic                                       max_clear_busy_i,
    input  logic                                       topk_clear_busy_i,
    output logic                                       rbk_cmd_valid_o,
    input  logic                                       rbk_cmd_ready_i,
    output ingest_cmd_t                                rbk_cmd_o,
    input  logic                                       ctr_valid_i,
    output logic                                       ctr_ready_o,
    input  hfps_pkg::point_t                           ctr_i,
    output logic                                       qry_valid_o,
    input  logic                                       qry_ready_i,
    output query_t                                     qry_o,
    input  logic                                       qdone_valid_i,
    input  qdone_t                                     qdone_i,
    input  logic                                       retire_valid_i,
    input  logic               [     CFG.tag_bits-1:0] retire_tag_i,
    output logic                                       walk_valid_o,
    input  logic                                       walk_ready_i,
    input  logic                                       sample_valid_i,
    output logic                                       sample_ready_o,
    // sample page unused
    /* verilator lint_off UNUSEDSIGNAL */
    input  sample_t                                    sample_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                       fin_valid_o,
    input  logic                                       fin_ready_i,
    output logic               [     CFG.tag_bits-1:0] fin_tag_o,
    output logic                                       cache_cmd_valid_o,
    output cache_cmd_t                                 cache_cmd_o,
    output logic                                       cache_flush_o,
    output logic                                       cache_drop_o,
    input  logic                                       cache_idle_i,
    output logic                                       out_cmd_valid_o,
    input  logic                                       out_cmd_ready_i,
    output out_cmd_t                                   out_cmd_o,
    output logic                                       smp_valid_o,
    input  logic                                       smp_ready_i,
    output out_sample_t                                smp_o,
    output logic                                       cpl_valid_o,
    input  logic                                       cpl_ready_i,
    output cpl_t                                       cpl_o,
    output hfps_pkg::bus_err_t                         cpl_buserr_o,
    input  hfps_pkg::bus_err_t                         smp_bus_err_i,
    input  logic                                       smp_idle_i,
    input  logic                                       ing_rbk_busy_i,
    input  logic                                       cache_busy_i,
    input  logic                                       out_busy_i,
    // the whole port's read state is looked at only by assertions
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                       rd_pending_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic               [hfps_pkg::WrPorts-1:0] wr_pending_i,

    // power events
    output logic             bld_start_o,
    output logic             handoff_o,
    output hfps_pkg::phase_e bld_phase_o,
    output hfps_pkg::phase_e smp_phase_o
);

  import hfps_pkg::*;
  import hfps_seq_pkg::*;

  localparam int unsigned TagW = CFG.tag_bits;

  typedef logic [TagW-1:0] seq_tag_t;

  state_e                      state_q;
  state_e                      state_d;
  bstate_e                     bld_state_q;
  bstate_e                     bld_state_d;

  // job of the sample slot
  /* verilator lint_off UNUSEDSIGNAL */
  job_ctx_t                    ctx_q;
  job_t                        job_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        error_job_q;
  logic        [CountBits-1:0] last_iteration_q;
  logic                        single_sample_q;
  logic                        grouping_q;
  logic                        group_done_q;
  dist_t                       group_bound;

  // handoff from the build slot
  logic                        handoff;
  logic                        handoff_next;
  logic        [    BankW-1:0] smp_bank_q;
  job_ctx_t                    bld_ctx;
  logic        [         31:0] bld_cycles;
  logic        [         31:0] bld_tag;
  logic                        job_take;
  logic                        iteration_clear;
  logic                        smp_busy;
  phase_e                      smp_phase;
  phase_e                      smp_phase_d;
  phase_e                      bld_phase_q;
  logic                        bld_desc_failed;
  logic                        bld_desc_failed_q;

  // fatal causes and completion
  logic                        running;
  // the sample slot gates no step on a pending cause
  /* verilator lint_off UNUSEDSIGNAL */
  logic                        smp_cause;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        fatal;
  logic                        fatal_seen;
  status_e                     fatal_status;
  logic                        drained;
  logic                        commit;
  logic                        cpl_valid;

  // state decodes
  logic                        walk_state;
  logic                        group_state;
  logic                        query_state;

  // stream registers
  logic                        rbk_cmd_valid_q;
  ingest_cmd_t                 rbk_cmd_q;
  logic                        cache_cmd_valid_q;
  cache_cmd_t                  cache_cmd_q;
  logic                        out_cmd_valid_q;
  out_cmd_t                    out_cmd_q;
  logic                        qry_valid_q;
  query_t                      qry_q;
  logic                        walk_valid_q;
  logic                        smp_valid_q;
  logic                        sample_ready_q;
  logic                        ctr_ready_q;
  logic                        cmd_load_q;
  out_sample_t                 smp_q;
  logic                        fin_valid_q;
  logic                        fin_wait_q;
  logic                        job_start_q;
  logic                        iteration_done_q;

  // iteration count
  logic        [CountBits-1:0] iteration_q;
  logic                        checkpoint_hit_q;
  logic                        last_hit_q;
  logic                        pause_last_q;

  // query tags and rows
  logic                        retire_valid_q;
  seq_tag_t                    retire_tag_q;
  seq_tag_t                    next_tag;
  logic                        next_busy;
  logic                        next_busy_next;
  logic                        group_next;
  logic                        discard_next;
  logic                        cur_complete;
  logic                        fin_complete;
  logic                        query_open;
  logic                        rows_done;

  // handshakes and events
  logic                        qry_take;
  logic                        walk_take;
  logic                        sample_take;
  logic                        smp_take;
  logic                        ctr_take;
  logic                        fin_take;
  logic                        out_cmd_take;
  logic                        cpl_take;
  logic                        clear_idle;
  logic                        cache_quiet;
  logic                        smp_wr_pending;
  logic                        qry_load;
  query_t                      qry_next;
  logic                        fps_first;
  logic                        fps_next;
  logic                        fps_resume;
  logic                        group_end;

  assign job_take = job_valid_i && job_ready_o;
  assign bld_desc_failed = job_take ? (job_i.status != '0) : bld_desc_failed_q;
  assign qry_take = qry_valid_q && qry_ready_i;
  assign walk_take = walk_valid_q && walk_ready_i;
  assign sample_take = sample_valid_i && sample_ready_o && !smp_discard_o;
  assign smp_take = smp_valid_q && smp_ready_i;
  assign ctr_take = ctr_valid_i && ctr_ready_o && !smp_discard_o;
  assign fin_take = fin_valid_q && fin_ready_i;
  assign out_cmd_take = out_cmd_valid_q && out_cmd_ready_i;
  assign cpl_take = cpl_valid && cpl_ready_i;

  assign clear_idle = !cache_clear_busy_i && !max_clear_busy_i && !topk_clear_busy_i;
  assign smp_wr_pending = wr_pending_i[WrPortCache] || wr_pending_i[WrPortOut];
  assign cache_quiet = cache_idle_i && !wr_pending_i[WrPortCache];
  assign job_q = ctx_q.job;

  hfps_seq_bslot #(
      .CFG         (CFG),
      .job_t       (job_t),
      .job_ctx_t   (job_ctx_t),
      .ingest_cmd_t(ingest_cmd_t),
      .build_cmd_t (build_cmd_t)
  ) u_bslot (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .job_valid_i      (job_valid_i),
      .job_ready_o      (job_ready_o),
      .job_i            (job_i),
      .abort_i          (abort_i),
      .halted_i         (halted_i),
      .cpl_done_i       (cpl_done_i),
      .cpl_err_i        (cpl_err_i),
      .smp_empty_i      (state_q == StIdle),
      .state_o          (bld_state_q),
      .state_next_o     (bld_state_d),
      .handoff_next_o   (handoff_next),
      .handoff_o        (handoff),
      .ctx_o            (bld_ctx),
      .cycles_o         (bld_cycles),
      .tag_o            (bld_tag),
      .bld_start_o      (bld_start_o),
      .bld_clear_o      (bld_clear_o),
      .bld_discard_o    (bld_discard_o),
      .bld_err_clear_o  (bld_err_clear_o),
      .bld_bank_o       (bld_bank_o),
      .bld_clear_busy_i (bld_clear_busy_i),
      .ing_cmd_valid_o  (ing_cmd_valid_o),
      .ing_cmd_ready_i  (ing_cmd_ready_i),
      .ing_cmd_o        (ing_cmd_o),
      .ing_done_i       (ing_done_i),
      .ing_admitted_i   (ing_admitted_i),
      .ing_crop_i       (ing_crop_i),
      .ing_nan_i        (ing_nan_i),
      .bld_cmd_valid_o  (bld_cmd_valid_o),
      .bld_cmd_ready_i  (bld_cmd_ready_i),
      .bld_cmd_o        (bld_cmd_o),
      .bld_done_i       (bld_done_i),
      .bld_fault_i      (bld_fault_i),
      .bld_status_i     (bld_status_i),
      .bld_start_found_i(bld_start_found_i),
      .bld_start_i      (bld_start_i),
      .bld_bus_err_i    (bld_bus_err_i),
      .bld_idle_i       (bld_idle_i),
      .build_pending_i  (wr_pending_i[WrPortBuild]),
      .ing_bld_busy_i   (ing_bld_busy_i),
      .bld_busy_i       (bld_busy_i)
  );

  hfps_seq_state u_state (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .fatal_i         (fatal),
      .handoff_i       (handoff),
      .job_error_i     (bld_ctx.status != StatusOk),
      .clear_idle_i    (clear_idle),
      .out_cmd_take_i  (out_cmd_take),
      .single_sample_i (single_sample_q),
      .qry_valid_i     (qry_valid_q),
      .tag_complete_i  (cur_complete),
      .sample_take_i   (sample_take),
      .checkpoint_hit_i(checkpoint_hit_q),
      .last_hit_i      (last_hit_q),
      .cache_quiet_i   (cache_quiet),
      .resume_i        (resume_i),
      .pause_last_i    (pause_last_q),
      .smp_valid_i     (smp_valid_q),
      .group_pending_i (grouping_q && !group_done_q),
      .group_end_i     (group_end),
      .commit_i        (commit),
      .cpl_take_i      (cpl_take),
      .cpl_done_i      (cpl_done_i),
      .drained_i       (drained),
      .state_o         (state_q),
      .state_next_o    (state_d),
      .busy_o          (smp_busy),
      .clear_o         (smp_clear_o),
      .discard_o       (smp_discard_o),
      .err_clear_o     (smp_err_clear_o),
      .cache_flush_o   (cache_flush_o),
      .cache_drop_o    (cache_drop_o),
      .walk_state_o    (walk_state),
      .group_state_o   (group_state),
      .group_next_o    (group_next),
      .discard_next_o  (discard_next),
      .query_state_o   (query_state),
      .phase_next_o    (smp_phase_d),
      .phase_o         (smp_phase)
  );

  // fatal causes of the sample slot
  always_comb begin
    unique case (state_q)
      StIdle, StCpl, StCplWait, StDrain, StDrainClear, StDrainWait: running = 1'b0;
      default: running = !error_job_q;
    endcase
  end

  hfps_seq_fatal u_fatal (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .running_i     (running),
      .clearing_i    (state_q == StClear),
      .draining_i    (state_q == StDrain),
      .start_i       (handoff),
      .commit_i      (commit),
      .abort_i       (abort_i),
      .bus_err_i     (smp_bus_err_i.valid),
      .fault_i       (1'b0),
      .fault_status_i(StatusOk),
      .idle_i        (smp_idle_i),
      .busy_i        (ing_rbk_busy_i || cache_busy_i || out_busy_i),
      .cause_o       (smp_cause),
      .fatal_o       (fatal),
      .fatal_seen_o  (fatal_seen),
      .fatal_status_o(fatal_status),
      .drained_o     (drained)
  );

  hfps_seq_record #(
      .cpl_t(cpl_t)
  ) u_record (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .state_i       (state_q),
      .state_next_i  (state_d),
      .fatal_i       (fatal),
      .fatal_seen_i  (fatal_seen),
      .fatal_status_i(fatal_status),
      .handoff_i     (handoff),
      .cycles_i      (bld_cycles),
      .tag_i         (job_q.tag),
      .m_i           (job_q.m),
      .ctx_status_i  (ctx_q.status),
      .admitted_i    (ctx_q.admitted),
      .crop_i        (ctx_q.crop),
      .nan_i         (ctx_q.nan),
      .ctx_bus_err_i (ctx_q.bus_err),
      .smp_bus_err_i (smp_bus_err_i),
      .wr_pending_i  (smp_wr_pending),
      .smp_valid_i   (smp_valid_q),
      .commit_o      (commit),
      .cpl_valid_o   (cpl_valid),
      .cpl_ready_i   (cpl_ready_i),
      .cpl_o         (cpl_o),
      .cpl_buserr_o  (cpl_buserr_o)
  );

  hfps_seq_status #(
      .seq_status_t(seq_status_t)
  ) u_status (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .bld_state_next_i (bld_state_d),
      .smp_state_next_i (state_d),
      .smp_phase_next_i (smp_phase_d),
      .job_take_i       (job_take),
      .job_tag_i        (job_i.tag),
      .bld_tag_i        (bld_tag),
      .handoff_i        (handoff),
      .ctx_tag_i        (bld_ctx.job.tag),
      .smp_tag_i        (job_q.tag),
      .ctx_fetch_error_i(bld_ctx.job.status == StatusBusError),
      .ctx_dist_addr_i  (bld_ctx.job.page_dist_addr),
      .iteration_clear_o(iteration_clear),
      .status_o         (status_o)
  );

  // next query
  assign fps_first  = (state_q == StOutCmd) && out_cmd_take && !single_sample_q;
  assign fps_next   = (state_q == StWalk) && sample_take && !checkpoint_hit_q && !last_hit_q;
  assign fps_resume = (state_q == StPaused) && resume_i && !pause_last_q;
  assign qry_load   = !fatal && (fps_first || fps_next || fps_resume || ctr_take);

  always_comb begin
    qry_next = qry_q;
    qry_next.tag = next_tag;
    qry_next.k = job_q.k;
    if (state_q == StGroup) begin
      qry_next.mode   = job_q.mode;
      qry_next.center = ctr_i;
      qry_next.bound  = group_bound;
    end else if (state_q == StOutCmd) begin
      qry_next.mode = ModeFps;
      qry_next.center.index = job_q.start;
      qry_next.center.pos = ctx_q.start.pos;
      qry_next.bound = DistInit;
    end else if (state_q == StWalk) begin
      qry_next.mode = ModeFps;
      qry_next.center.index = ~sample_i.key.nindex;
      qry_next.center.pos = sample_i.pos;
      qry_next.bound = sample_i.key.dval;
    end
  end

  // A retire is registered before the tags count it, to keep the port off the completion and
  // the state. One that arrives while the counts clear is dropped, as the clear would drop it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_valid_q <= 1'b0;
      retire_tag_q   <= '0;
    end else begin
      retire_valid_q <= retire_valid_i && !job_start_q && (state_q != StDrainClear);
      retire_tag_q   <= retire_tag_i;
    end
  end

  // The sample ready leaves as a register, loaded from the next state. A sample is set only by a
  // take that also leaves the walk, so in the walk the ready waits only for the last sample to go.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_ready_q <= 1'b0;
    end else begin
      sample_ready_q <= ((state_d == StWalk) && !(smp_valid_q && !smp_take))
                     || (state_d == StDrain) || (state_d == StDrainClear);
    end
  end

  // The center ready is a register as well. A query load sets the query valid, so the next tag's
  // busy bit and the query count are needed only in cycles without one, and then they hold.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctr_ready_q <= 1'b0;
    end else begin
      ctr_ready_q <= (group_next && !qry_load && !(qry_valid_q && !qry_take) && !next_busy_next
                     && query_open) || discard_next;
    end
  end

  // the wide job fields of the commands load in StClearWait from a registered enable. A job there
  // has no error status and does not commit, so its fatal is the cause registered a cycle earlier.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_load_q <= 1'b0;
    end else begin
      cmd_load_q <= !fatal && !smp_cause
                 && ((state_q == StClear) || ((state_q == StClearWait) && !clear_idle));
    end
  end

  hfps_seq_tags #(
      .CFG    (CFG),
      .qdone_t(qdone_t)
  ) u_tags (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .state_i         (state_q),
      .fatal_i         (fatal),
      .discard_i       (smp_discard_o),
      .job_take_i      (handoff),
      .job_start_i     (job_start_q),
      .qry_load_i      (qry_load),
      .qry_valid_i     (qry_valid_q),
      .out_cmd_take_i  (out_cmd_take),
      .fin_wait_i      (fin_wait_q),
      .fin_ready_i     (fin_ready_i),
      .qdone_valid_i   (qdone_valid_i),
      .qdone_i         (qdone_i),
      .retire_valid_i  (retire_valid_q),
      .retire_tag_i    (retire_tag_q),
      .next_tag_o      (next_tag),
      .next_busy_o     (next_busy),
      .next_busy_next_o(next_busy_next),
      .cur_complete_o  (cur_complete),
      .fin_tag_o       (fin_tag_o),
      .fin_complete_o  (fin_complete)
  );

  hfps_seq_rows u_rows (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .state_i     (state_q),
      .fatal_i     (fatal),
      .job_start_i (job_start_q),
      .ctr_take_i  (ctr_take),
      .fin_wait_i  (fin_wait_q),
      .fin_ready_i (fin_ready_i),
      .m_i         (job_q.m),
      .query_open_o(query_open),
      .rows_done_o (rows_done)
  );

  assign group_end = (state_q == StGroup) && rows_done && !rbk_cmd_valid_q;

  hfps_seq_bound u_bound (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .mode_i     (job_q.mode),
      .radius_sq_i(job_q.radius_sq),
      .bound_o    (group_bound)
  );

  // the job context enters the sample slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_q <= '0;
      smp_bank_q <= '0;
      error_job_q <= 1'b0;
      last_iteration_q <= '0;
      single_sample_q <= 1'b0;
      grouping_q <= 1'b0;
      bld_phase_q <= PhaseIdle;
      bld_desc_failed_q <= 1'b0;
    end else begin
      // a job whose fetch or descriptor check failed has only a finish phase, as in release 1.0
      bld_desc_failed_q <= bld_desc_failed;
      bld_phase_q <= (bld_desc_failed && (bld_state_d == BHand)) ? PhaseFinish
                                                                   : bld_phase_of(bld_state_d);
      // the sample bank moves in the handoff cycle, which wakes the builder that registers it
      if (handoff_next) begin
        smp_bank_q <= bld_ctx.bank;
      end
      if (handoff) begin
        ctx_q <= bld_ctx;
        error_job_q <= (bld_ctx.status != StatusOk);
        last_iteration_q <= bld_ctx.job.m - 1'b1;
        single_sample_q <= (bld_ctx.job.m == CountBits'(1));
        grouping_q <= (bld_ctx.job.mode != ModeFps);
      end
    end
  end

  // phase sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_done_q <= 1'b0;
      rbk_cmd_valid_q <= 1'b0;
      rbk_cmd_q <= '0;
      cache_cmd_valid_q <= 1'b0;
      cache_cmd_q <= '0;
      out_cmd_valid_q <= 1'b0;
      out_cmd_q <= '0;
      qry_valid_q <= 1'b0;
      qry_q <= '0;
      walk_valid_q <= 1'b0;
      smp_valid_q <= 1'b0;
      smp_q <= '0;
      fin_valid_q <= 1'b0;
      fin_wait_q <= 1'b0;
      job_start_q <= 1'b0;
      iteration_done_q <= 1'b0;
      iteration_q <= '0;
      checkpoint_hit_q <= 1'b0;
      last_hit_q <= 1'b0;
      pause_last_q <= 1'b0;
    end else begin
      job_start_q <= handoff;
      iteration_done_q <= 1'b0;
      cache_cmd_valid_q <= 1'b0;
      checkpoint_hit_q <= checkpoint_valid_i && (checkpoint_i == iteration_q + 1'b1);
      last_hit_q <= (iteration_q + 1'b1 == last_iteration_q);

      // stream handshakes
      if (qry_take) begin
        qry_valid_q <= 1'b0;
      end
      if (walk_take) begin
        walk_valid_q <= 1'b0;
      end
      if (smp_take) begin
        smp_valid_q <= 1'b0;
      end
      if (fin_take) begin
        fin_valid_q <= 1'b0;
        fin_wait_q  <= 1'b1;
      end
      if (out_cmd_take) begin
        out_cmd_valid_q <= 1'b0;
      end
      if (rbk_cmd_valid_q && rbk_cmd_ready_i) begin
        rbk_cmd_valid_q <= 1'b0;
      end

      // the query register follows the next query while its valid is low, so its wide enable
      // waits for no handshake, and a checkpoint keeps the walk's sample for the resume
      if (!qry_valid_q && query_state) begin
        qry_q <= qry_next;
      end

      if (qry_load) begin
        qry_valid_q <= 1'b1;
      end

      // the count names the oldest job, which is in the sample slot whenever it samples. Its
      // enable uses the registered walk state and the handoff, which comes only in StIdle, to
      // keep the full state decode off the count.
      if (walk_state && sample_take && !fatal) begin
        iteration_q <= iteration_q + 1'b1;
      end else if (iteration_clear || handoff) begin
        iteration_q <= '0;
      end

      // job fields of the first commands
      if (cmd_load_q) begin
        cache_cmd_q.page_coord_addr <= job_q.page_coord_addr;
        cache_cmd_q.page_dist_addr <= job_q.page_dist_addr;
        out_cmd_q.m <= job_q.m;
        out_cmd_q.k <= job_q.k;
        out_cmd_q.ox <= job_q.ox;
        out_cmd_q.oy <= job_q.oy;
        out_cmd_q.oz <= job_q.oz;
        out_cmd_q.sample_addr <= job_q.sample_addr;
        out_cmd_q.coord_out_addr <= job_q.coord_out_addr;
        out_cmd_q.group_addr <= job_q.group_addr;
      end

      if (!fatal) begin
        case (state_q)
          StIdle: begin
            if (handoff) begin
              group_done_q <= 1'b0;
              fin_wait_q   <= 1'b0;
            end
          end

          // units raise clear_busy the cycle after the pulse, and a command register loads in
          // every cycle of the state that sends it, while its valid is low, so that its wide
          // enable waits for no input
          StClearWait: begin
            cache_cmd_q.mode <= ModeFps;
            out_cmd_q.mode   <= ModeFps;
            if (clear_idle) begin
              cache_cmd_valid_q <= 1'b1;
              out_cmd_valid_q   <= 1'b1;
            end
          end

          // start point sample
          StOutCmd: begin
            if (out_cmd_take) begin
              smp_valid_q <= 1'b1;
              smp_q.index <= job_q.start;
              smp_q.pos   <= ctx_q.start.pos;
            end
          end

          StIterate: begin
            if (!qry_valid_q && cur_complete) begin
              walk_valid_q <= 1'b1;
            end
          end

          StWalk: begin
            if (sample_take) begin
              iteration_done_q <= 1'b1;
              smp_valid_q <= 1'b1;
              smp_q.index <= ~sample_i.key.nindex;
              smp_q.pos <= sample_i.pos;
              pause_last_q <= last_hit_q;
            end
          end

          StDropWait: begin
            out_cmd_q.mode <= job_q.mode;
            if (cache_quiet && !smp_valid_q && grouping_q && !group_done_q) begin
              out_cmd_valid_q <= 1'b1;
            end
          end

          // the group command is taken once the sample coordinates are written
          StGroupCmd: begin
            cache_cmd_q.mode <= job_q.mode;
            rbk_cmd_q.addr <= job_q.coord_out_addr;
            rbk_cmd_q.count <= job_q.m;
            rbk_cmd_q.format <= FmtInt16;
            rbk_cmd_q.scale <= '0;
            rbk_cmd_q.ox <= job_q.ox;
            rbk_cmd_q.oy <= job_q.oy;
            rbk_cmd_q.oz <= job_q.oz;
            rbk_cmd_q.readback <= 1'b1;
            if (out_cmd_take) begin
              cache_cmd_valid_q <= 1'b1;
              rbk_cmd_valid_q   <= 1'b1;
            end
          end

          StGroup: begin
            if (!fin_valid_q && !fin_wait_q && fin_complete) begin
              fin_valid_q <= 1'b1;
            end
            if (fin_wait_q && fin_ready_i) begin
              fin_wait_q <= 1'b0;
            end
            if (group_end) begin
              group_done_q <= 1'b1;
            end
          end

          StDrainClear: begin
            qry_valid_q <= 1'b0;
            walk_valid_q <= 1'b0;
            smp_valid_q <= 1'b0;
            fin_valid_q <= 1'b0;
            fin_wait_q <= 1'b0;
            out_cmd_valid_q <= 1'b0;
            rbk_cmd_valid_q <= 1'b0;
          end

          default: begin
          end
        endcase
      end
    end
  end

  // output assignments
  assign iteration_o = iteration_q;
  assign iteration_done_o = iteration_done_q;
  assign busy_o = !job_ready_o || smp_busy;
  assign handoff_o = handoff;
  assign bld_phase_o = bld_phase_q;
  assign smp_phase_o = smp_phase;
  assign smp_bank_o = smp_bank_q;
  assign smp_split_o = job_q.split;

  assign rbk_cmd_valid_o = rbk_cmd_valid_q;
  assign rbk_cmd_o = rbk_cmd_q;
  assign cache_cmd_valid_o = cache_cmd_valid_q;
  assign cache_cmd_o = cache_cmd_q;
  assign out_cmd_valid_o = out_cmd_valid_q;
  assign out_cmd_o = out_cmd_q;
  assign qry_valid_o = qry_valid_q;
  assign qry_o = qry_q;
  assign walk_valid_o = walk_valid_q;
  assign sample_ready_o = sample_ready_q;
  assign smp_valid_o = smp_valid_q;
  assign smp_o = smp_q;
  assign ctr_ready_o = ctr_ready_q;
  assign fin_valid_o = fin_valid_q;
  assign cpl_valid_o = cpl_valid;

`ifndef SYNTHESIS
  logic [1:0] records_q;
  logic [1:0] in_flight_q;
  logic [7:0] takes_q;
  logic [7:0] bld_order_q;
  logic [7:0] smp_order_q;
  logic [7:0] written_q;
  logic       serial_q;
  logic       drain_over;
  logic       abort_taken;

  assign drain_over  = ((state_q == StDrain) && drained) || (state_q == StDrainClear)
                    || (state_q == StDrainWait) || ((state_q == StFinish) && fatal_seen);
  assign abort_taken = fatal && (u_fatal.cause_status_q == StatusAborted);

  // jobs in flight and their order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      records_q <= '0;
      in_flight_q <= '0;
      takes_q <= '0;
      bld_order_q <= '0;
      smp_order_q <= '0;
      written_q <= '0;
      serial_q <= 1'b0;
    end else begin
      if (handoff) begin
        records_q <= '0;
      end else if (cpl_take && records_q != '1) begin
        records_q <= records_q + 1'b1;
      end
      if (job_take && !cpl_done_i) begin
        in_flight_q <= in_flight_q + 1'b1;
      end else if (!job_take && cpl_done_i) begin
        in_flight_q <= in_flight_q - 1'b1;
      end
      if (job_take) begin
        takes_q <= takes_q + 1'b1;
        bld_order_q <= takes_q;
        serial_q <= job_i.serial && (job_i.status == '0);
      end else if (handoff) begin
        serial_q <= 1'b0;
      end
      if (handoff) begin
        smp_order_q <= bld_order_q;
      end
      if (cpl_take) begin
        written_q <= written_q + 1'b1;
      end
    end
  end

  a_one_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni) records_q <= 2'd1);
  a_two_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_flight_q <= 2'd2);
  a_banks_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bld_state_q != BIdle && state_q != StIdle |-> bld_bank_o != smp_bank_o);
  a_record_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cpl_take |-> smp_order_q == written_q);
  a_serial_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    serial_q && state_q != StIdle |-> !bld_cmd_valid_o && !ing_cmd_valid_o && !bld_clear_o);
  a_qry_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    qry_valid_o && !qry_ready_i |=> qry_valid_o && $stable(
      qry_o
  ));
  a_walk_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    walk_valid_o && !walk_ready_i && !smp_clear_o |=> walk_valid_o);
  a_smp_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    smp_valid_o && !smp_ready_i && !smp_clear_o |=> smp_valid_o && $stable(
      smp_o
  ));
  a_fin_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fin_valid_o && !fin_ready_i && !smp_clear_o |=> fin_valid_o && $stable(
      fin_tag_o
  ));
  a_out_cmd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_cmd_valid_o && !out_cmd_ready_i && !smp_clear_o |=> out_cmd_valid_o && $stable(
      out_cmd_o
  ));
  a_rbk_cmd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rbk_cmd_valid_o && !rbk_cmd_ready_i && !smp_clear_o |=> rbk_cmd_valid_o && $stable(
      rbk_cmd_o
  ));
  a_sample_job_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q != StIdle && !handoff |=> $stable(
      smp_split_o
  ) && $stable(
      smp_bank_o
  ));
  a_cache_cmd_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) smp_phase_o == PhaseSample |-> $stable(
      cache_cmd_o
  ));
  a_no_query_paused :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    status_o.paused |-> !qry_valid_o && !walk_valid_o);
  a_sample_after_walk :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sample_valid_i && !smp_discard_o |-> state_q == StWalk && !walk_valid_q);
  a_discard_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == StDrainClear |-> smp_idle_i);
  // a client may be busy again after the drain without memory traffic (a page return to the
  // cache), so only the port is checked from the sample that ended the drain to the commit. The
  // pending outputs also rise for an error of the other slot, so the slot's idle is used.
  a_drain_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain_over |-> smp_idle_i);
  a_sample_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sample_ready_q == ((walk_state && !smp_valid_q) || smp_discard_o));
  a_ctr_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ctr_ready_q == ((group_state && !qry_valid_q && !next_busy && query_open) || smp_discard_o));
  a_cmd_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_load_q == ((state_q == StClearWait) && !fatal));
  a_query_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni) qry_load |-> !qry_valid_q && query_state);
  // the register block moves the record address two cycles after the completion
  a_record_after_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cpl_done_i |=> !cpl_take [* 3]);
  a_retire_known_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    retire_valid_i && !smp_discard_o |-> u_tags.tag_busy_q[retire_tag_i]);
  a_handoff_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    handoff |-> state_q == StIdle && !halted_i && !cpl_valid_o);

  // cover points
  cp_abort_clear :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_taken && smp_phase_o == PhaseBuild);
  cp_abort_build :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_i && bld_phase_q == PhaseBuild);
  cp_abort_sample :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_taken && smp_phase_o == PhaseSample);
  cp_abort_group :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_taken && smp_phase_o == PhaseGroup);
  cp_abort_finish :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_taken && smp_phase_o == PhaseFinish);
  cp_build_under_sample :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    bld_state_q == BBuild && state_q == StIterate);
  cp_serial_wait :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    bld_state_q == BSerial && state_q == StCplWait && cpl_done_i);
`endif

endmodule
