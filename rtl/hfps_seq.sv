// disable iff samples the reset, which is also the flops' asynchronous reset
/* verilator lint_off SYNCASYNCNET */
module hfps_seq #(
    parameter hfps_pkg::cfg_t CFG = hfps_pkg::CFG,
    parameter type job_t = hfps_pkg::job_t,
    parameter type ingest_cmd_t = hfps_pkg::ingest_cmd_t,
    parameter type build_cmd_t = hfps_pkg::build_cmd_t,
    parameter type cache_cmd_t = hfps_pkg::cache_cmd_t,
    parameter type out_cmd_t = hfps_pkg::out_cmd_t,
    parameter type query_t = hfps_pkg::query_t,
    parameter type qdone_t = hfps_pkg::qdone_t,
    parameter type sample_t = hfps_pkg::sample_t,
    parameter type out_sample_t = hfps_pkg::out_sample_t,
    parameter type cpl_t = hfps_pkg::cpl_t
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         job_valid_i,
    output logic                                         job_ready_o,
    input  job_t                                         job_i,
    input  logic                                         abort_i,
    input  logic                                         checkpoint_valid_i,
    input  logic               [hfps_pkg::CountBits-1:0] checkpoint_i,
    input  logic                                         resume_i,
    output logic                                         job_active_o,
    output logic                                         job_start_o,
    output logic                                         paused_o,
    output hfps_pkg::phase_e                             phase_o,
    output logic               [hfps_pkg::CountBits-1:0] iteration_o,
    output logic                                         iteration_done_o,
    output logic                                         clear_o,
    output logic                                         discard_o,
    output logic                                         err_clear_o,
    input  logic                                         bld_clear_busy_i,
    input  logic                                         cache_clear_busy_i,
    input  logic                                         max_clear_busy_i,
    input  logic                                         topk_clear_busy_i,
    output logic                                         ing_cmd_valid_o,
    input  logic                                         ing_cmd_ready_i,
    output ingest_cmd_t                                  ing_cmd_o,
    input  logic                                         ing_done_i,
    input  logic               [hfps_pkg::CountBits-1:0] ing_admitted_i,
    input  logic               [hfps_pkg::CountBits-1:0] ing_crop_i,
    input  logic               [hfps_pkg::CountBits-1:0] ing_nan_i,
    input  logic                                         ctr_valid_i,
    output logic                                         ctr_ready_o,
    input  hfps_pkg::point_t                             ctr_i,
    output logic                                         bld_cmd_valid_o,
    input  logic                                         bld_cmd_ready_i,
    output build_cmd_t                                   bld_cmd_o,
    input  logic                                         bld_done_i,
    input  logic                                         bld_fault_i,
    input  hfps_pkg::status_e                            bld_status_i,
    input  logic                                         bld_start_found_i,
    input  hfps_pkg::point_t                             bld_start_i,
    output logic                                         qry_valid_o,
    input  logic                                         qry_ready_i,
    output query_t                                       qry_o,
    input  logic                                         qdone_valid_i,
    input  qdone_t                                       qdone_i,
    input  logic                                         retire_valid_i,
    input  logic               [       CFG.tag_bits-1:0] retire_tag_i,
    output logic                                         walk_valid_o,
    input  logic                                         walk_ready_i,
    input  logic                                         sample_valid_i,
    output logic                                         sample_ready_o,
    // the page of a sample is of no use here
    /* verilator lint_off UNUSEDSIGNAL */
    input  sample_t                                      sample_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                         fin_valid_o,
    input  logic                                         fin_ready_i,
    output logic               [       CFG.tag_bits-1:0] fin_tag_o,
    output logic                                         cache_cmd_valid_o,
    output cache_cmd_t                                   cache_cmd_o,
    output logic                                         cache_flush_o,
    output logic                                         cache_drop_o,
    input  logic                                         cache_idle_i,
    output logic                                         out_cmd_valid_o,
    input  logic                                         out_cmd_ready_i,
    output out_cmd_t                                     out_cmd_o,
    output logic                                         smp_valid_o,
    input  logic                                         smp_ready_i,
    output out_sample_t                                  smp_o,
    output logic                                         cpl_valid_o,
    input  logic                                         cpl_ready_i,
    output cpl_t                                         cpl_o,
    input  logic                                         cpl_done_i,
    // response and address are for the register block
    /* verilator lint_off UNUSEDSIGNAL */
    input  hfps_pkg::bus_err_t                           bus_err_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                         rd_pending_i,
    input  logic               [  hfps_pkg::WrPorts-1:0] wr_pending_i,
    input  logic                                         mem_idle_i,
    input  logic                                         ing_busy_i,
    input  logic                                         bld_busy_i,
    input  logic                                         cache_busy_i,
    input  logic                                         out_busy_i,
    output logic                                         busy_o
);

  import hfps_pkg::*;

  localparam int unsigned TagW = CFG.tag_bits;
  localparam int unsigned Tags = 1 << CFG.tag_bits;
  localparam int unsigned PageCountBits = CFG.page_bits + 1;

  typedef enum logic [4:0] {
    StIdle,
    StClear,
    StClearWait,
    StBuild,
    StFence,
    StOutCmd,
    StIterate,
    StWalk,
    StFlush,
    StFlushWait,
    StPaused,
    StDrop,
    StDropWait,
    StGroupCmd,
    StGroup,
    StFinish,
    StCpl,
    StCplWait,
    StDrain,
    StDrainClear,
    StDrainWait
  } state_e;

  typedef logic [TagW-1:0] seq_tag_t;

  state_e                                         state_q;
  state_e                                         state_d;

  // job, whose split is read only from the build command
  /* verilator lint_off UNUSEDSIGNAL */
  job_t                                           job_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                           error_job_q;
  logic        [CountBits-1:0]                    last_iteration_q;
  logic                                           single_sample_q;
  logic                                           grouping_q;
  logic        [CountBits-1:0]                    admitted_q;
  logic        [CountBits-1:0]                    crop_q;
  logic        [CountBits-1:0]                    nan_q;
  logic                                           ing_done_q;
  logic                                           bld_done_q;
  logic                                           few_points_q;
  logic                                           group_done_q;
  logic        [         31:0]                    cycles_q;
  dist_t                                          radius_clamped_q;
  dist_t                                          group_bound_q;

  // fatal causes
  logic                                           fatal_q;
  status_e                                        fatal_status_q;
  client_e                                        fatal_client_q;
  logic                                           running;
  logic                                           bus_fatal;
  logic                                           build_fatal;
  logic                                           cause;
  logic                                           cause_q;
  status_e                                        cause_status_q;
  client_e                                        cause_client_q;
  logic                                           fatal;
  logic                                           drain_armed_q;
  logic                                           drained_q;

  // controls to other units, registered from the next state
  logic                                           job_ready_q;
  logic                                           job_active_q;
  logic                                           paused_q;
  logic                                           clear_q;
  logic                                           discard_q;
  logic                                           err_clear_q;
  logic                                           cache_flush_q;
  logic                                           cache_drop_q;
  logic                                           walk_state_q;
  logic                                           group_state_q;
  logic                                           query_state_q;
  phase_e                                         phase_q;
  phase_e                                         phase_d;
  build_cmd_t                                     bld_cmd_q;

  // stream registers
  logic                                           ing_cmd_valid_q;
  ingest_cmd_t                                    ing_cmd_q;
  logic                                           bld_cmd_valid_q;
  logic                                           cache_cmd_valid_q;
  cache_cmd_t                                     cache_cmd_q;
  logic                                           out_cmd_valid_q;
  out_cmd_t                                       out_cmd_q;
  logic                                           qry_valid_q;
  query_t                                         qry_q;
  logic                                           walk_valid_q;
  logic                                           smp_valid_q;
  out_sample_t                                    smp_q;
  logic                                           fin_valid_q;
  logic                                           fin_wait_q;
  logic                                           cpl_valid_q;
  cpl_t                                           cpl_q;
  logic                                           job_start_q;
  logic                                           iteration_done_q;

  // iterations
  logic        [CountBits-1:0]                    iteration_q;
  logic                                           checkpoint_hit_q;
  logic                                           last_hit_q;
  logic                                           pause_last_q;

  // query tags
  seq_tag_t                                       next_tag_q;
  seq_tag_t                                       cur_tag_q;
  seq_tag_t                                       fin_tag_q;
  logic        [CountBits-1:0]                    queries_q;
  logic        [CountBits-1:0]                    fins_q;
  logic        [CountBits-1:0]                    fins_inc_q;
  logic        [     Tags-1:0]                    tag_busy_q;
  logic        [     Tags-1:0]                    tag_qdone_q;
  logic        [     Tags-1:0][PageCountBits-1:0] tag_pages_q;
  logic        [     Tags-1:0][PageCountBits-1:0] tag_retires_q;
  logic        [     Tags-1:0]                    tag_complete;
  logic        [     Tags-1:0]                    tag_release;

  // handshakes and events
  logic                                           job_take;
  logic                                           qry_take;
  logic                                           walk_take;
  logic                                           sample_take;
  logic                                           smp_take;
  logic                                           ctr_take;
  logic                                           fin_take;
  logic                                           out_cmd_take;
  logic                                           cpl_take;
  logic                                           clear_idle;
  logic                                           cache_quiet;
  logic                                           finish_ok;
  logic                                           finish_ok_q;
  logic                                           finish_ok_2q;
  logic                                           commit;
  logic                                           commit_q;
  logic                                           job_cycle_q;
  logic                                           qry_load;
  query_t                                         qry_next;
  logic                                           fps_first;
  logic                                           fps_next;
  logic                                           fps_resume;
  logic                                           group_end;
  status_e                                        final_status;

  assign job_ready_o = job_ready_q;
  assign job_take = job_valid_i && job_ready_o;
  assign qry_take = qry_valid_q && qry_ready_i;
  assign walk_take = walk_valid_q && walk_ready_i;
  assign sample_take = sample_valid_i && sample_ready_o && !discard_o;
  assign smp_take = smp_valid_q && smp_ready_i;
  assign ctr_take = ctr_valid_i && ctr_ready_o && !discard_o;
  assign fin_take = fin_valid_q && fin_ready_i;
  assign out_cmd_take = out_cmd_valid_q && out_cmd_ready_i;
  assign cpl_take = cpl_valid_q && cpl_ready_i;

  assign clear_idle = !bld_clear_busy_i && !cache_clear_busy_i && !max_clear_busy_i
                   && !topk_clear_busy_i;
  assign cache_quiet = cache_idle_i && !wr_pending_i[WrPortCache];

  // fatal causes, ignored once a status is committed
  always_comb begin
    unique case (state_q)
      StIdle, StCpl, StCplWait, StDrain, StDrainClear, StDrainWait: running = 1'b0;
      default: running = !error_job_q;
    endcase
  end

  // the error flag of the previous job is cleared with the units, so it is not looked at then
  assign bus_fatal = bus_err_i.valid && (bus_err_i.client != ClientDesc) && (state_q != StClear)
                  && (state_q != StClearWait);
  assign build_fatal = bld_fault_i && (state_q != StClear) && (state_q != StClearWait);
  assign finish_ok = (wr_pending_i == '0) && cpl_ready_i && !smp_valid_q;
  // the commit needs two finished cycles in a row and is registered, which keeps the late
  // pending inputs off the fatal path
  assign commit = commit_q;

  // a cause is registered before it acts, to keep the inputs off the fatal fan-out, so a cause
  // in the cycle before the commit is ignored
  assign cause = running && !fatal_q && !fatal && !commit && (bus_fatal || build_fatal || abort_i);
  assign fatal = cause_q && running && !commit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cause_q <= 1'b0;
      cause_status_q <= StatusOk;
      cause_client_q <= ClientDesc;
    end else begin
      cause_q <= cause;
      if (bus_fatal) begin
        cause_status_q <= StatusBusError;
      end else if (build_fatal) begin
        cause_status_q <= bld_status_i;
      end else begin
        cause_status_q <= StatusAborted;
      end
      cause_client_q <= bus_err_i.client;
    end
  end

  // next query
  assign fps_first  = (state_q == StOutCmd) && out_cmd_take && !single_sample_q;
  assign fps_next   = (state_q == StWalk) && sample_take && !checkpoint_hit_q && !last_hit_q;
  assign fps_resume = (state_q == StPaused) && resume_i && !pause_last_q;
  assign qry_load   = !fatal && (fps_first || fps_next || fps_resume || ctr_take);

  always_comb begin
    qry_next = qry_q;
    qry_next.tag = next_tag_q;
    qry_next.k = job_q.k;
    if (state_q == StGroup) begin
      qry_next.mode   = job_q.mode;
      qry_next.center = ctr_i;
      qry_next.bound  = group_bound_q;
    end else if (state_q == StOutCmd) begin
      qry_next.mode = ModeFps;
      qry_next.center.index = job_q.start;
      qry_next.center.pos = bld_start_i.pos;
      qry_next.bound = DistInit;
    end else if (state_q == StWalk) begin
      qry_next.mode = ModeFps;
      qry_next.center.index = ~sample_i.key.nindex;
      qry_next.center.pos = sample_i.pos;
      qry_next.bound = sample_i.key.dval;
    end
  end

  // query tags and their page counts
  for (genvar t = 0; t < Tags; t++) begin : g_tag
    logic                     qdone_hit;
    logic                     retire_hit;
    logic [PageCountBits-1:0] pages_next;
    logic [PageCountBits-1:0] retires_next;
    logic [PageCountBits-1:0] retires_inc_q;
    logic                     load_q;

    // complete already in the cycle of the last page event, to save a cycle per iteration
    // the retire count keeps its successor, so no adder follows the retire input
    assign qdone_hit = qdone_valid_i && (qdone_i.tag == seq_tag_t'(t));
    assign retire_hit = retire_valid_i && (retire_tag_i == seq_tag_t'(t));
    assign pages_next = qdone_hit ? qdone_i.pages : tag_pages_q[t];
    assign retires_next = retire_hit ? retires_inc_q : tag_retires_q[t];
    assign tag_complete[t] = tag_busy_q[t] && (tag_qdone_q[t] || qdone_hit)
                          && (retires_next == pages_next);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tag_busy_q[t]  <= 1'b0;
        tag_qdone_q[t] <= 1'b0;
        tag_pages_q[t] <= '0;
      end else if (job_take || (state_q == StDrainClear)) begin
        tag_busy_q[t]  <= 1'b0;
        tag_qdone_q[t] <= 1'b0;
      end else if (qry_load && (next_tag_q == seq_tag_t'(t))) begin
        tag_busy_q[t]  <= 1'b1;
        tag_qdone_q[t] <= 1'b0;
      end else begin
        if (tag_release[t]) begin
          tag_busy_q[t] <= 1'b0;
        end
        if (qdone_hit) begin
          tag_qdone_q[t] <= 1'b1;
          tag_pages_q[t] <= qdone_i.pages;
        end
      end
    end

    // the retire count restarts in the cycle after its query is issued, before any page of
    // the query can retire
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        load_q <= 1'b0;
        tag_retires_q[t] <= '0;
        retires_inc_q <= PageCountBits'(1);
      end else begin
        load_q <= qry_load && (next_tag_q == seq_tag_t'(t));
        if (load_q || job_start_q || (state_q == StDrainClear)) begin
          tag_retires_q[t] <= '0;
          retires_inc_q <= PageCountBits'(1);
        end else if (retire_hit) begin
          tag_retires_q[t] <= retires_inc_q;
          retires_inc_q <= retires_inc_q + 1'b1;
        end
      end
    end
  end

  always_comb begin
    tag_release = '0;
    if ((state_q == StIterate) && !qry_valid_q && tag_complete[cur_tag_q]) begin
      tag_release[cur_tag_q] = 1'b1;
    end
    if ((state_q == StGroup) && fin_wait_q && fin_ready_i) begin
      tag_release[fin_tag_q] = 1'b1;
    end
  end

  assign group_end = (state_q == StGroup) && (fins_q == job_q.m) && !ing_cmd_valid_q;

  // ball bound is min(r^2, largest distance) + 1, registered in two steps
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      radius_clamped_q <= '0;
      group_bound_q <= '0;
    end else begin
      radius_clamped_q <= (job_q.radius_sq > MaxSqDist) ? MaxSqDist : job_q.radius_sq;
      group_bound_q <= (job_q.mode == ModeKnn) ? DistInit : radius_clamped_q + 1'b1;
    end
  end

  // completion status
  always_comb begin
    if (fatal_q) begin
      final_status = fatal_status_q;
    end else if (error_job_q) begin
      final_status = status_e'(job_q.status);
    end else if (few_points_q) begin
      final_status = StatusFewPoints;
    end else if ((crop_q != '0) || (nan_q != '0)) begin
      final_status = StatusOkDrops;
    end else begin
      final_status = StatusOk;
    end
  end

  // next state
  always_comb begin
    state_d = state_q;
    if (fatal) begin
      state_d = StDrain;
    end else begin
      unique case (state_q)
        StIdle: begin
          if (job_take) begin
            state_d = (job_i.status != '0) ? StFinish : StClear;
          end
        end

        StClear: begin
          state_d = StClearWait;
        end

        StClearWait: begin
          if (clear_idle) begin
            state_d = StBuild;
          end
        end

        StBuild: begin
          if (ing_done_q && bld_done_q) begin
            state_d = StFence;
          end
        end

        StFence: begin
          if (!wr_pending_i[WrPortBuild]) begin
            if (!bld_start_found_i || (admitted_q < job_q.m)) begin
              state_d = StFinish;
            end else begin
              state_d = StOutCmd;
            end
          end
        end

        StOutCmd: begin
          if (out_cmd_take) begin
            state_d = single_sample_q ? StDrop : StIterate;
          end
        end

        StIterate: begin
          if (!qry_valid_q && tag_complete[cur_tag_q]) begin
            state_d = StWalk;
          end
        end

        StWalk: begin
          if (sample_take) begin
            if (checkpoint_hit_q) begin
              state_d = StFlush;
            end else if (last_hit_q) begin
              state_d = StDrop;
            end else begin
              state_d = StIterate;
            end
          end
        end

        StFlush: begin
          state_d = StFlushWait;
        end

        StFlushWait: begin
          if (cache_quiet) begin
            state_d = StPaused;
          end
        end

        StPaused: begin
          if (resume_i) begin
            state_d = pause_last_q ? StDrop : StIterate;
          end
        end

        StDrop: begin
          state_d = StDropWait;
        end

        StDropWait: begin
          if (cache_quiet && !smp_valid_q) begin
            state_d = (grouping_q && !group_done_q) ? StGroupCmd : StFinish;
          end
        end

        StGroupCmd: begin
          if (out_cmd_take) begin
            state_d = StGroup;
          end
        end

        StGroup: begin
          if (group_end) begin
            state_d = StDrop;
          end
        end

        StFinish: begin
          if (commit) begin
            state_d = StCpl;
          end
        end

        StCpl: begin
          if (cpl_take) begin
            state_d = StCplWait;
          end
        end

        StCplWait: begin
          if (cpl_done_i) begin
            state_d = StIdle;
          end
        end

        StDrain: begin
          if (drained_q) begin
            state_d = StDrainClear;
          end
        end

        StDrainClear: begin
          state_d = StDrainWait;
        end

        StDrainWait: begin
          if (clear_idle) begin
            state_d = StFinish;
          end
        end

        default: begin
          state_d = StIdle;
        end
      endcase
    end
  end

  // the drop after grouping reports the finish phase
  function automatic phase_e phase_of(state_e state, logic group_pending);
    unique case (state)
      StIdle: return PhaseIdle;
      StClear, StClearWait: return PhaseClear;
      StBuild, StFence, StOutCmd: return PhaseBuild;
      StIterate, StWalk, StFlush, StFlushWait, StPaused: return PhaseSample;
      StDrop, StDropWait: return group_pending ? PhaseGroup : PhaseFinish;
      StGroupCmd, StGroup: return PhaseGroup;
      StDrain, StDrainClear, StDrainWait: return PhaseDrain;
      default: return PhaseFinish;
    endcase
  endfunction

  // group_done_q is set in the cycle that StGroup moves on
  assign phase_d = phase_of(state_d, grouping_q && !group_done_q && (state_q != StGroup));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_ready_q <= 1'b1;
      job_active_q <= 1'b0;
      paused_q <= 1'b0;
      clear_q <= 1'b0;
      discard_q <= 1'b0;
      err_clear_q <= 1'b0;
      cache_flush_q <= 1'b0;
      cache_drop_q <= 1'b0;
      walk_state_q <= 1'b0;
      group_state_q <= 1'b0;
      query_state_q <= 1'b0;
      phase_q <= PhaseIdle;
    end else begin
      job_ready_q <= (state_d == StIdle);
      job_active_q <= (state_d != StIdle);
      paused_q <= (state_d == StPaused);
      clear_q <= (state_d == StClear) || (state_d == StDrainClear);
      discard_q <= (state_d == StDrain) || (state_d == StDrainClear);
      err_clear_q <= (state_d == StClear);
      cache_flush_q <= (state_d == StFlush);
      cache_drop_q <= (state_d == StDrop);
      walk_state_q <= (state_d == StWalk);
      group_state_q <= (state_d == StGroup);
      query_state_q <= (state_d == StOutCmd) || (state_d == StWalk) || (state_d == StPaused)
                    || (state_d == StGroup);
      phase_q <= phase_d;
    end
  end

  // own copy of the build command, so that the builder's decode does not load job_q
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bld_cmd_q <= '0;
    end else if (job_take) begin
      bld_cmd_q <= '0;
      bld_cmd_q.split <= job_i.split;
      bld_cmd_q.start <= job_i.start;
      bld_cmd_q.page_coord_addr <= job_i.page_coord_addr;
      bld_cmd_q.page_dist_addr <= job_i.page_dist_addr;
    end
  end

  // the drain ends once every client is empty under discard and the port idle in the same
  // cycle, sampled from the second drain cycle on because a client may register its discard
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_armed_q <= 1'b0;
      drained_q <= 1'b0;
    end else begin
      drain_armed_q <= (state_q == StDrain) && !drained_q;
      drained_q <= drain_armed_q && (state_q == StDrain) && mem_idle_i && !ing_busy_i
                && !bld_busy_i && !cache_busy_i && !out_busy_i;
    end
  end

  // phase sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      job_q <= '0;
      error_job_q <= 1'b0;
      last_iteration_q <= '0;
      single_sample_q <= 1'b0;
      grouping_q <= 1'b0;
      admitted_q <= '0;
      crop_q <= '0;
      nan_q <= '0;
      ing_done_q <= 1'b0;
      bld_done_q <= 1'b0;
      few_points_q <= 1'b0;
      group_done_q <= 1'b0;
      cycles_q <= '0;
      fatal_q <= 1'b0;
      fatal_status_q <= StatusOk;
      fatal_client_q <= ClientDesc;
      ing_cmd_valid_q <= 1'b0;
      ing_cmd_q <= '0;
      bld_cmd_valid_q <= 1'b0;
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
      cpl_valid_q <= 1'b0;
      cpl_q <= '0;
      job_start_q <= 1'b0;
      iteration_done_q <= 1'b0;
      iteration_q <= '0;
      checkpoint_hit_q <= 1'b0;
      last_hit_q <= 1'b0;
      pause_last_q <= 1'b0;
      next_tag_q <= '0;
      cur_tag_q <= '0;
      fin_tag_q <= '0;
      queries_q <= '0;
      fins_q <= '0;
      finish_ok_q <= 1'b0;
      finish_ok_2q <= 1'b0;
      commit_q <= 1'b0;
      job_cycle_q <= 1'b0;
    end else begin
      commit_q <= (state_d == StFinish) && finish_ok && finish_ok_q;
      job_cycle_q <= (state_d != StIdle) && (state_d != StCpl) && (state_d != StCplWait);
      state_q <= state_d;
      job_start_q <= job_take;
      iteration_done_q <= 1'b0;
      cache_cmd_valid_q <= 1'b0;
      finish_ok_q <= finish_ok;
      finish_ok_2q <= finish_ok_q;
      checkpoint_hit_q <= checkpoint_valid_i && (checkpoint_i == iteration_q + 1'b1);
      last_hit_q <= (iteration_q + 1'b1 == last_iteration_q);

      // the counts restart in the cycle after the job is taken
      if (job_start_q) begin
        queries_q <= '0;
        fins_q <= '0;
        cycles_q <= 32'(job_cycle_q && !commit);
      end else if (job_cycle_q && !commit) begin
        cycles_q <= cycles_q + 1'b1;
      end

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
      if (ing_cmd_valid_q && ing_cmd_ready_i) begin
        ing_cmd_valid_q <= 1'b0;
      end
      if (bld_cmd_valid_q && bld_cmd_ready_i) begin
        bld_cmd_valid_q <= 1'b0;
      end
      if (cpl_take) begin
        cpl_valid_q <= 1'b0;
      end

      // the first done of a job is the build read, kept even if a fault ends the job there
      if (ing_done_i && !ing_done_q && (state_q != StIdle)) begin
        ing_done_q <= 1'b1;
        admitted_q <= ing_admitted_i;
        crop_q <= ing_crop_i;
        nan_q <= ing_nan_i;
      end

      // the query register follows the next query while its valid is low, so its wide enable
      // waits for no handshake, and a checkpoint keeps the walk's sample for the resume
      if (!qry_valid_q && query_state_q) begin
        qry_q <= qry_next;
      end

      if (qry_load) begin
        qry_valid_q <= 1'b1;
        cur_tag_q   <= next_tag_q;
        next_tag_q  <= next_tag_q + 1'b1;
      end

      if (fatal) begin
        fatal_q <= 1'b1;
        fatal_status_q <= cause_status_q;
        if (cause_status_q == StatusBusError) begin
          fatal_client_q <= cause_client_q;
        end
      end else begin
        case (state_q)
          StIdle: begin
            if (job_take) begin
              job_q <= job_i;
              error_job_q <= (job_i.status != '0);
              last_iteration_q <= job_i.m - 1'b1;
              single_sample_q <= (job_i.m == CountBits'(1));
              grouping_q <= (job_i.mode != ModeFps);
              admitted_q <= '0;
              crop_q <= '0;
              nan_q <= '0;
              ing_done_q <= 1'b0;
              bld_done_q <= 1'b0;
              few_points_q <= 1'b0;
              group_done_q <= 1'b0;
              fatal_q <= 1'b0;
              fatal_client_q <= ClientDesc;
              iteration_q <= '0;
              fin_wait_q <= 1'b0;
            end
          end

          // units raise clear_busy the cycle after the pulse, and a command register loads in
          // every cycle of the state that sends it, while its valid is low, so that its wide
          // enable waits for no input
          StClearWait: begin
            cache_cmd_q.mode <= ModeFps;
            cache_cmd_q.page_coord_addr <= job_q.page_coord_addr;
            cache_cmd_q.page_dist_addr <= job_q.page_dist_addr;
            ing_cmd_q.addr <= job_q.input_addr;
            ing_cmd_q.count <= job_q.n;
            ing_cmd_q.format <= job_q.format;
            ing_cmd_q.scale <= job_q.scale;
            ing_cmd_q.ox <= job_q.ox;
            ing_cmd_q.oy <= job_q.oy;
            ing_cmd_q.oz <= job_q.oz;
            ing_cmd_q.readback <= 1'b0;
            if (clear_idle) begin
              cache_cmd_valid_q <= 1'b1;
              bld_cmd_valid_q   <= 1'b1;
            end
          end

          // points flow only once the builder holds its command
          StBuild: begin
            if (bld_cmd_valid_q && bld_cmd_ready_i) begin
              ing_cmd_valid_q <= 1'b1;
            end
            if (bld_done_i) begin
              bld_done_q <= 1'b1;
            end
          end

          // pages and distance records must be visible before the first fill
          StFence: begin
            out_cmd_q.mode <= ModeFps;
            out_cmd_q.m <= job_q.m;
            out_cmd_q.k <= job_q.k;
            out_cmd_q.ox <= job_q.ox;
            out_cmd_q.oy <= job_q.oy;
            out_cmd_q.oz <= job_q.oz;
            out_cmd_q.sample_addr <= job_q.sample_addr;
            out_cmd_q.coord_out_addr <= job_q.coord_out_addr;
            out_cmd_q.group_addr <= job_q.group_addr;
            if (!wr_pending_i[WrPortBuild]) begin
              if (!bld_start_found_i || (admitted_q < job_q.m)) begin
                few_points_q <= 1'b1;
              end else begin
                out_cmd_valid_q <= 1'b1;
              end
            end
          end

          // sample 0 is the start point
          StOutCmd: begin
            if (out_cmd_take) begin
              smp_valid_q <= 1'b1;
              smp_q.index <= job_q.start;
              smp_q.pos   <= bld_start_i.pos;
            end
          end

          StIterate: begin
            if (!qry_valid_q && tag_complete[cur_tag_q]) begin
              walk_valid_q <= 1'b1;
            end
          end

          StWalk: begin
            if (sample_take) begin
              iteration_q <= iteration_q + 1'b1;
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
            ing_cmd_q.addr <= job_q.coord_out_addr;
            ing_cmd_q.count <= job_q.m;
            ing_cmd_q.format <= FmtInt16;
            ing_cmd_q.scale <= '0;
            ing_cmd_q.readback <= 1'b1;
            if (out_cmd_take) begin
              cache_cmd_valid_q <= 1'b1;
              ing_cmd_valid_q <= 1'b1;
              fin_tag_q <= next_tag_q;
            end
          end

          StGroup: begin
            if (ctr_take) begin
              queries_q <= queries_q + 1'b1;
            end
            if (!fin_valid_q && !fin_wait_q && tag_complete[fin_tag_q]) begin
              fin_valid_q <= 1'b1;
            end
            if (fin_wait_q && fin_ready_i) begin
              fin_wait_q <= 1'b0;
              fin_tag_q <= fin_tag_q + 1'b1;
              fins_q <= fins_inc_q;
            end
            if (group_end) begin
              group_done_q <= 1'b1;
            end
          end

          // the status is committed here, an abort from now on has no effect
          StFinish: begin
            if (commit) begin
              cpl_valid_q <= 1'b1;
              cpl_q <= '0;
              cpl_q.tag <= job_q.tag;
              cpl_q.status <= final_status;
              cpl_q.client <= (fatal_q && fatal_status_q == StatusBusError) ? fatal_client_q : ClientDesc;
              cpl_q.admitted <= 32'(admitted_q);
              cpl_q.crop_drops <= 32'(crop_q);
              cpl_q.nan_drops <= 32'(nan_q);
              cpl_q.samples <= (final_status == StatusOk || final_status == StatusOkDrops)
                             ? 32'(job_q.m) : '0;
              cpl_q.cycles <= job_start_q ? '0 : cycles_q;
            end
          end

          StDrainClear: begin
            qry_valid_q <= 1'b0;
            walk_valid_q <= 1'b0;
            smp_valid_q <= 1'b0;
            fin_valid_q <= 1'b0;
            fin_wait_q <= 1'b0;
            out_cmd_valid_q <= 1'b0;
            ing_cmd_valid_q <= 1'b0;
            bld_cmd_valid_q <= 1'b0;
          end

          default: begin
          end
        endcase
      end
    end
  end

  // outputs
  assign job_active_o = job_active_q;
  assign job_start_o = job_start_q;
  assign err_clear_o = err_clear_q;
  assign clear_o = clear_q;
  assign discard_o = discard_q;
  assign paused_o = paused_q;
  assign phase_o = phase_q;
  assign iteration_o = iteration_q;
  assign iteration_done_o = iteration_done_q;
  assign busy_o = job_active_q;

  assign ing_cmd_valid_o = ing_cmd_valid_q;
  assign ing_cmd_o = ing_cmd_q;
  assign bld_cmd_valid_o = bld_cmd_valid_q;
  assign bld_cmd_o = bld_cmd_q;
  assign cache_cmd_valid_o = cache_cmd_valid_q;
  assign cache_cmd_o = cache_cmd_q;
  assign cache_flush_o = cache_flush_q;
  assign cache_drop_o = cache_drop_q;
  assign out_cmd_valid_o = out_cmd_valid_q;
  assign out_cmd_o = out_cmd_q;
  assign qry_valid_o = qry_valid_q;
  assign qry_o = qry_q;
  assign walk_valid_o = walk_valid_q;
  assign sample_ready_o = (walk_state_q && !smp_valid_q) || discard_q;
  assign smp_valid_o = smp_valid_q;
  assign smp_o = smp_q;
  assign ctr_ready_o = (group_state_q && !qry_valid_q && !tag_busy_q[next_tag_q]
                        && (queries_q != job_q.m)) || discard_q;
  assign fin_valid_o = fin_valid_q;
  assign fin_tag_o = fin_tag_q;
  assign cpl_valid_o = cpl_valid_q;
  assign cpl_o = cpl_q;


  // the row count is stepped from a registered increment, because the step
  // enable decodes the state; rows finish at least three cycles apart
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fins_inc_q <= '0;
    end else begin
      fins_inc_q <= fins_q + 1'b1;
    end
  end

`ifndef SYNTHESIS
  logic [1:0] records_q;
  logic       mem_quiet;
  logic       abort_taken;

  assign mem_quiet   = !rd_pending_i && (wr_pending_i == '0);
  assign abort_taken = fatal && (cause_status_q == StatusAborted);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      records_q <= '0;
    end else if (job_take) begin
      records_q <= '0;
    end else if (cpl_take && records_q != '1) begin
      records_q <= records_q + 1'b1;
    end
  end

  a_fins_step_fresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fin_wait_q && fin_ready_i |-> fins_inc_q == fins_q + 1'b1);
  a_one_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni) records_q <= 2'd1);
  a_qry_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    qry_valid_o && !qry_ready_i |=> qry_valid_o && $stable(
      qry_o
  ));
  a_walk_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    walk_valid_o && !walk_ready_i && !clear_o |=> walk_valid_o);
  a_smp_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    smp_valid_o && !smp_ready_i && !clear_o |=> smp_valid_o && $stable(
      smp_o
  ));
  a_fin_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fin_valid_o && !fin_ready_i && !clear_o |=> fin_valid_o && $stable(
      fin_tag_o
  ));
  a_out_cmd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_cmd_valid_o && !out_cmd_ready_i && !clear_o |=> out_cmd_valid_o && $stable(
      out_cmd_o
  ));
  a_ing_cmd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ing_cmd_valid_o && !ing_cmd_ready_i && !clear_o |=> ing_cmd_valid_o && $stable(
      ing_cmd_o
  ));
  a_cpl_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_valid_o && !cpl_ready_i |=> cpl_valid_o && $stable(
      cpl_o
  ));
  a_cpl_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == StCplWait |-> $stable(cpl_o));
  a_build_cmd_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_active_o && $past(
      job_active_o
  ) && !job_take |-> $stable(
      bld_cmd_o
  ));
  a_cache_cmd_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) phase_o == PhaseSample |-> $stable(
      cache_cmd_o
  ));
  a_no_query_paused :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    paused_o |-> !qry_valid_o && !walk_valid_o);
  a_retire_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !discard_o |-> !(tag_qdone_q[cur_tag_q] && tag_retires_q[cur_tag_q] > tag_pages_q[cur_tag_q]));
  a_qdone_known_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    qdone_valid_i && !discard_o |-> tag_busy_q[qdone_i.tag]);
  a_retire_known_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    retire_valid_i && !discard_o |-> tag_busy_q[retire_tag_i]);
  a_sample_after_walk :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sample_valid_i && !discard_o |-> state_q == StWalk && !walk_valid_q);
  a_discard_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == StDrainClear |-> mem_quiet);
  a_drain_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == StDrainClear |-> mem_idle_i && !ing_busy_i && !bld_busy_i && !cache_busy_i
                             && !out_busy_i);
  a_controls_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_ready_o == (state_q == StIdle) && job_active_o == (state_q != StIdle)
    && paused_o == (state_q == StPaused) && err_clear_o == (state_q == StClear)
    && clear_o == (state_q == StClear || state_q == StDrainClear)
    && discard_o == (state_q == StDrain || state_q == StDrainClear)
    && cache_flush_o == (state_q == StFlush) && cache_drop_o == (state_q == StDrop)
    && walk_state_q == (state_q == StWalk) && group_state_q == (state_q == StGroup));
  for (genvar t = 0; t < Tags; t++) begin : g_tag_check
    a_retires_inc :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      g_tag[t].retires_inc_q == tag_retires_q[t] + 1'b1);
    a_no_retire_at_load :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      g_tag[t].load_q |-> !(retire_valid_i && retire_tag_i == seq_tag_t'(t))
                         && !(qdone_valid_i && qdone_i.tag == seq_tag_t'(t)));
  end
  a_query_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    qry_load |-> !qry_valid_q && query_state_q);
  a_commit_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    commit == ((state_q == StFinish) && finish_ok_q && finish_ok_2q));
  a_job_cycle_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_cycle_q == (state_q != StIdle && !cpl_valid_q && state_q != StCplWait));
  a_phase_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) phase_o == phase_of(
      state_q, grouping_q && !group_done_q
  ));
  a_start_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == StFence && bld_start_found_i |-> bld_start_i.index == job_q.start);
  a_fps_one_query :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == StIterate || state_q == StWalk |-> $countones(
      tag_busy_q
  ) <= 1);

  // cover points
  cp_abort_clear :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_taken && phase_o == PhaseClear);
  cp_abort_build :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_taken && phase_o == PhaseBuild);
  cp_abort_sample :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_taken && phase_o == PhaseSample);
  cp_abort_group :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_taken && phase_o == PhaseGroup);
  cp_abort_finish :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_taken && phase_o == PhaseFinish);
  cp_checkpoint_pause :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == StFlushWait && state_d == StPaused);
  cp_checkpoint_resume :
  cover property (@(posedge clk_i) disable iff (!rst_ni) state_q == StPaused && resume_i && !fatal);
`endif

endmodule
