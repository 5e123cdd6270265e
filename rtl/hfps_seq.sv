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
    output logic                                         busy_o
);

  import hfps_pkg::*;

  localparam int unsigned TagW = CFG.tag_bits;
  localparam int unsigned Tags = 1 << CFG.tag_bits;
  localparam int unsigned PageCountBits = CFG.page_bits + 1;
  localparam int unsigned QuietCycles = 4;
  localparam int unsigned QuietBits = $clog2(QuietCycles + 1);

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

  // job
  job_t                                           job_q;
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
  logic                                           fatal;
  logic        [QuietBits-1:0]                    quiet_q;
  logic                                           mem_quiet;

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
  logic                                           commit;
  logic                                           qry_load;
  query_t                                         qry_next;
  logic                                           fps_first;
  logic                                           fps_next;
  logic                                           fps_resume;
  logic                                           group_end;
  status_e                                        final_status;

  assign job_ready_o = (state_q == StIdle);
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
  assign mem_quiet = !rd_pending_i && (wr_pending_i == '0);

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
  assign commit = (state_q == StFinish) && finish_ok && finish_ok_q;
  assign fatal = running && !fatal_q && !commit && (bus_fatal || build_fatal || abort_i);

  // next query
  assign fps_first = (state_q == StOutCmd) && out_cmd_take && !single_sample_q;
  assign fps_next = (state_q == StWalk) && sample_take && !checkpoint_hit_q && !last_hit_q;
  assign fps_resume = (state_q == StPaused) && resume_i && !pause_last_q;
  assign qry_load = !fatal && (fps_first || fps_next || fps_resume || ctr_take);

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

    // complete already in the cycle of the last page event, to save a cycle per iteration
    assign qdone_hit = qdone_valid_i && (qdone_i.tag == seq_tag_t'(t));
    assign retire_hit = retire_valid_i && (retire_tag_i == seq_tag_t'(t));
    assign pages_next = qdone_hit ? qdone_i.pages : tag_pages_q[t];
    assign retires_next = tag_retires_q[t] + PageCountBits'(retire_hit);
    assign tag_complete[t] = tag_busy_q[t] && (tag_qdone_q[t] || qdone_hit)
                          && (retires_next == pages_next);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tag_busy_q[t] <= 1'b0;
        tag_qdone_q[t] <= 1'b0;
        tag_pages_q[t] <= '0;
        tag_retires_q[t] <= '0;
      end else if (job_take || (state_q == StDrainClear)) begin
        tag_busy_q[t] <= 1'b0;
        tag_qdone_q[t] <= 1'b0;
        tag_retires_q[t] <= '0;
      end else if (qry_load && (next_tag_q == seq_tag_t'(t))) begin
        tag_busy_q[t] <= 1'b1;
        tag_qdone_q[t] <= 1'b0;
        tag_retires_q[t] <= '0;
      end else begin
        if (tag_release[t]) begin
          tag_busy_q[t] <= 1'b0;
        end
        if (qdone_hit) begin
          tag_qdone_q[t] <= 1'b1;
          tag_pages_q[t] <= qdone_i.pages;
        end
        if (retire_hit) begin
          tag_retires_q[t] <= retires_next;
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
      quiet_q <= '0;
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
    end else begin
      job_start_q <= job_take;
      iteration_done_q <= 1'b0;
      cache_cmd_valid_q <= 1'b0;
      finish_ok_q <= finish_ok;
      checkpoint_hit_q <= checkpoint_valid_i && (checkpoint_i == iteration_q + 1'b1);
      last_hit_q <= (iteration_q + 1'b1 == last_iteration_q);

      if (state_q != StIdle && !commit && !cpl_valid_q && (state_q != StCplWait)) begin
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

      if (qry_load) begin
        qry_valid_q <= 1'b1;
        qry_q <= qry_next;
        cur_tag_q <= next_tag_q;
        next_tag_q <= next_tag_q + 1'b1;
      end

      if (fatal) begin
        fatal_q <= 1'b1;
        if (bus_fatal) begin
          fatal_status_q <= StatusBusError;
          fatal_client_q <= bus_err_i.client;
        end else if (build_fatal) begin
          fatal_status_q <= bld_status_i;
        end else begin
          fatal_status_q <= StatusAborted;
        end
        quiet_q <= '0;
        state_q <= StDrain;
      end else begin
        unique case (state_q)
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
              cycles_q <= '0;
              fatal_q <= 1'b0;
              fatal_client_q <= ClientDesc;
              iteration_q <= '0;
              queries_q <= '0;
              fins_q <= '0;
              fin_wait_q <= 1'b0;
              state_q <= (job_i.status != '0) ? StFinish : StClear;
            end
          end

          StClear: begin
            state_q <= StClearWait;
          end

          // units raise clear_busy the cycle after the pulse
          StClearWait: begin
            if (clear_idle) begin
              cache_cmd_valid_q <= 1'b1;
              cache_cmd_q.mode <= ModeFps;
              cache_cmd_q.page_coord_addr <= job_q.page_coord_addr;
              cache_cmd_q.page_dist_addr <= job_q.page_dist_addr;
              bld_cmd_valid_q <= 1'b1;
              ing_cmd_q.addr <= job_q.input_addr;
              ing_cmd_q.count <= job_q.n;
              ing_cmd_q.format <= job_q.format;
              ing_cmd_q.scale <= job_q.scale;
              ing_cmd_q.ox <= job_q.ox;
              ing_cmd_q.oy <= job_q.oy;
              ing_cmd_q.oz <= job_q.oz;
              ing_cmd_q.readback <= 1'b0;
              state_q <= StBuild;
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
            if (ing_done_q && bld_done_q) begin
              state_q <= StFence;
            end
          end

          // pages and distance records must be visible before the first fill
          StFence: begin
            if (!wr_pending_i[WrPortBuild]) begin
              if (!bld_start_found_i || (admitted_q < job_q.m)) begin
                few_points_q <= 1'b1;
                state_q <= StFinish;
              end else begin
                out_cmd_valid_q <= 1'b1;
                out_cmd_q.mode <= ModeFps;
                out_cmd_q.m <= job_q.m;
                out_cmd_q.k <= job_q.k;
                out_cmd_q.ox <= job_q.ox;
                out_cmd_q.oy <= job_q.oy;
                out_cmd_q.oz <= job_q.oz;
                out_cmd_q.sample_addr <= job_q.sample_addr;
                out_cmd_q.coord_out_addr <= job_q.coord_out_addr;
                out_cmd_q.group_addr <= job_q.group_addr;
                state_q <= StOutCmd;
              end
            end
          end

          // sample 0 is the start point
          StOutCmd: begin
            if (out_cmd_take) begin
              smp_valid_q <= 1'b1;
              smp_q.index <= job_q.start;
              smp_q.pos <= bld_start_i.pos;
              state_q <= single_sample_q ? StDrop : StIterate;
            end
          end

          StIterate: begin
            if (!qry_valid_q && tag_complete[cur_tag_q]) begin
              walk_valid_q <= 1'b1;
              state_q <= StWalk;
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
              if (checkpoint_hit_q) begin
                qry_q   <= qry_next;
                state_q <= StFlush;
              end else if (last_hit_q) begin
                state_q <= StDrop;
              end else begin
                state_q <= StIterate;
              end
            end
          end

          // dirty distance records go out before the pause is reported
          StFlush: begin
            state_q <= StFlushWait;
          end

          StFlushWait: begin
            if (cache_quiet) begin
              state_q <= StPaused;
            end
          end

          StPaused: begin
            if (resume_i) begin
              state_q <= pause_last_q ? StDrop : StIterate;
            end
          end

          StDrop: begin
            state_q <= StDropWait;
          end

          StDropWait: begin
            if (cache_quiet && !smp_valid_q) begin
              if (grouping_q && !group_done_q) begin
                out_cmd_valid_q <= 1'b1;
                out_cmd_q.mode <= job_q.mode;
                state_q <= StGroupCmd;
              end else begin
                state_q <= StFinish;
              end
            end
          end

          // the group command is taken once the sample coordinates are written
          StGroupCmd: begin
            if (out_cmd_take) begin
              cache_cmd_valid_q <= 1'b1;
              cache_cmd_q.mode <= job_q.mode;
              ing_cmd_valid_q <= 1'b1;
              ing_cmd_q.addr <= job_q.coord_out_addr;
              ing_cmd_q.count <= job_q.m;
              ing_cmd_q.format <= FmtInt16;
              ing_cmd_q.scale <= '0;
              ing_cmd_q.readback <= 1'b1;
              fin_tag_q <= next_tag_q;
              state_q <= StGroup;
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
              fins_q <= fins_q + 1'b1;
            end
            if (group_end) begin
              group_done_q <= 1'b1;
              state_q <= StDrop;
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
              cpl_q.cycles <= cycles_q;
              state_q <= StCpl;
            end
          end

          StCpl: begin
            if (cpl_take) begin
              state_q <= StCplWait;
            end
          end

          StCplWait: begin
            if (cpl_done_i) begin
              state_q <= StIdle;
            end
          end

          // held requests get a few cycles to be taken before the pending flags are trusted
          StDrain: begin
            if (!mem_quiet) begin
              quiet_q <= '0;
            end else if (quiet_q != QuietBits'(QuietCycles)) begin
              quiet_q <= quiet_q + 1'b1;
            end else begin
              state_q <= StDrainClear;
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
            state_q <= StDrainWait;
          end

          StDrainWait: begin
            if (clear_idle) begin
              state_q <= StFinish;
            end
          end

          default: begin
            state_q <= StIdle;
          end
        endcase
      end
    end
  end

  // outputs
  assign job_active_o = (state_q != StIdle);
  assign job_start_o = job_start_q;
  assign err_clear_o = (state_q == StClear);
  assign clear_o = (state_q == StClear) || (state_q == StDrainClear);
  assign discard_o = (state_q == StDrain) || (state_q == StDrainClear);
  assign paused_o = (state_q == StPaused);
  assign iteration_o = iteration_q;
  assign iteration_done_o = iteration_done_q;
  assign busy_o = (state_q != StIdle);

  assign ing_cmd_valid_o = ing_cmd_valid_q;
  assign ing_cmd_o = ing_cmd_q;
  assign bld_cmd_valid_o = bld_cmd_valid_q;
  always_comb begin
    bld_cmd_o = '0;
    bld_cmd_o.split = job_q.split;
    bld_cmd_o.start = job_q.start;
    bld_cmd_o.page_coord_addr = job_q.page_coord_addr;
    bld_cmd_o.page_dist_addr = job_q.page_dist_addr;
  end
  assign cache_cmd_valid_o = cache_cmd_valid_q;
  assign cache_cmd_o = cache_cmd_q;
  assign cache_flush_o = (state_q == StFlush);
  assign cache_drop_o = (state_q == StDrop);
  assign out_cmd_valid_o = out_cmd_valid_q;
  assign out_cmd_o = out_cmd_q;
  assign qry_valid_o = qry_valid_q;
  assign qry_o = qry_q;
  assign walk_valid_o = walk_valid_q;
  assign sample_ready_o = ((state_q == StWalk) && !smp_valid_q) || discard_o;
  assign smp_valid_o = smp_valid_q;
  assign smp_o = smp_q;
  assign ctr_ready_o = ((state_q == StGroup) && !qry_valid_q && !tag_busy_q[next_tag_q]
                        && (queries_q != job_q.m)) || discard_o;
  assign fin_valid_o = fin_valid_q;
  assign fin_tag_o = fin_tag_q;
  assign cpl_valid_o = cpl_valid_q;
  assign cpl_o = cpl_q;

  always_comb begin
    unique case (state_q)
      StIdle: phase_o = PhaseIdle;
      StClear, StClearWait: phase_o = PhaseClear;
      StBuild, StFence, StOutCmd: phase_o = PhaseBuild;
      StIterate, StWalk, StFlush, StFlushWait, StPaused: phase_o = PhaseSample;
      StDrop, StDropWait: phase_o = (grouping_q && !group_done_q) ? PhaseGroup : PhaseFinish;
      StGroupCmd, StGroup: phase_o = PhaseGroup;
      StDrain, StDrainClear, StDrainWait: phase_o = PhaseDrain;
      default: phase_o = PhaseFinish;
    endcase
  end

`ifndef SYNTHESIS
  logic [1:0] records_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      records_q <= '0;
    end else if (job_take) begin
      records_q <= '0;
    end else if (cpl_take && records_q != '1) begin
      records_q <= records_q + 1'b1;
    end
  end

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
  a_start_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == StFence && bld_start_found_i |-> bld_start_i.index == job_q.start);
  a_fps_one_query :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == StIterate || state_q == StWalk |-> $countones(
      tag_busy_q
  ) <= 1);
`endif

endmodule
