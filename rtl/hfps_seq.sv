// reset sampled by disable iff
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
    // sample page unused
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
    input  hfps_pkg::bus_err_t                           bus_err_i,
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
  import hfps_seq_pkg::*;

  localparam int unsigned TagW = CFG.tag_bits;

  typedef logic [TagW-1:0] seq_tag_t;

  state_e                      state_q;
  state_e                      state_d;

  // job register
  /* verilator lint_off UNUSEDSIGNAL */
  job_t                        job_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        error_job_q;
  logic        [CountBits-1:0] last_iteration_q;
  logic                        single_sample_q;
  logic                        grouping_q;
  logic        [CountBits-1:0] admitted_q;
  logic        [CountBits-1:0] crop_q;
  logic        [CountBits-1:0] nan_q;
  logic                        ing_done_q;
  logic                        bld_done_q;
  logic                        few_points;
  logic                        few_points_q;
  logic                        group_done_q;
  dist_t                       group_bound;

  // fatal causes and completion
  logic                        fatal;
  logic                        fatal_seen;
  status_e                     fatal_status;
  client_e                     fatal_client;
  logic                        drained;
  logic                        commit;
  logic                        cpl_valid;

  // state decodes
  logic                        walk_state;
  logic                        group_state;
  logic                        query_state;

  // stream registers
  logic                        ing_cmd_valid_q;
  ingest_cmd_t                 ing_cmd_q;
  logic                        bld_cmd_valid_q;
  build_cmd_t                  bld_cmd_q;
  logic                        cache_cmd_valid_q;
  cache_cmd_t                  cache_cmd_q;
  logic                        out_cmd_valid_q;
  out_cmd_t                    out_cmd_q;
  logic                        qry_valid_q;
  query_t                      qry_q;
  logic                        walk_valid_q;
  logic                        smp_valid_q;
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
  seq_tag_t                    next_tag;
  logic                        next_busy;
  logic                        cur_complete;
  logic                        fin_complete;
  logic                        query_open;
  logic                        rows_done;

  // handshakes and events
  logic                        job_take;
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
  logic                        qry_load;
  query_t                      qry_next;
  logic                        fps_first;
  logic                        fps_next;
  logic                        fps_resume;
  logic                        group_end;

  assign job_take = job_valid_i && job_ready_o;
  assign qry_take = qry_valid_q && qry_ready_i;
  assign walk_take = walk_valid_q && walk_ready_i;
  assign sample_take = sample_valid_i && sample_ready_o && !discard_o;
  assign smp_take = smp_valid_q && smp_ready_i;
  assign ctr_take = ctr_valid_i && ctr_ready_o && !discard_o;
  assign fin_take = fin_valid_q && fin_ready_i;
  assign out_cmd_take = out_cmd_valid_q && out_cmd_ready_i;
  assign cpl_take = cpl_valid && cpl_ready_i;

  assign clear_idle = !bld_clear_busy_i && !cache_clear_busy_i && !max_clear_busy_i
                   && !topk_clear_busy_i;
  assign cache_quiet = cache_idle_i && !wr_pending_i[WrPortCache];
  assign few_points = !bld_start_found_i || (admitted_q < job_q.m);

  hfps_seq_state u_state (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .fatal_i         (fatal),
      .job_take_i      (job_take),
      .job_error_i     (job_i.status != '0),
      .clear_idle_i    (clear_idle),
      .ing_done_i      (ing_done_q),
      .bld_done_i      (bld_done_q),
      .build_pending_i (wr_pending_i[WrPortBuild]),
      .few_points_i    (few_points),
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
      .job_ready_o     (job_ready_o),
      .job_active_o    (job_active_o),
      .paused_o        (paused_o),
      .clear_o         (clear_o),
      .discard_o       (discard_o),
      .err_clear_o     (err_clear_o),
      .cache_flush_o   (cache_flush_o),
      .cache_drop_o    (cache_drop_o),
      .walk_state_o    (walk_state),
      .group_state_o   (group_state),
      .query_state_o   (query_state),
      .phase_o         (phase_o)
  );

  hfps_seq_fatal u_fatal (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .state_i       (state_q),
      .error_job_i   (error_job_q),
      .job_take_i    (job_take),
      .commit_i      (commit),
      .abort_i       (abort_i),
      .bus_err_i     (bus_err_i),
      .bld_fault_i   (bld_fault_i),
      .bld_status_i  (bld_status_i),
      .mem_idle_i    (mem_idle_i),
      .ing_busy_i    (ing_busy_i),
      .bld_busy_i    (bld_busy_i),
      .cache_busy_i  (cache_busy_i),
      .out_busy_i    (out_busy_i),
      .fatal_o       (fatal),
      .fatal_seen_o  (fatal_seen),
      .fatal_status_o(fatal_status),
      .fatal_client_o(fatal_client),
      .drained_o     (drained)
  );

  hfps_seq_record #(
      .job_t(job_t),
      .cpl_t(cpl_t)
  ) u_record (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .state_i       (state_q),
      .state_next_i  (state_d),
      .fatal_i       (fatal),
      .fatal_seen_i  (fatal_seen),
      .fatal_status_i(fatal_status),
      .fatal_client_i(fatal_client),
      .job_start_i   (job_start_q),
      .job_i         (job_q),
      .error_job_i   (error_job_q),
      .few_points_i  (few_points_q),
      .admitted_i    (admitted_q),
      .crop_i        (crop_q),
      .nan_i         (nan_q),
      .wr_pending_i  (wr_pending_i),
      .smp_valid_i   (smp_valid_q),
      .commit_o      (commit),
      .cpl_valid_o   (cpl_valid),
      .cpl_ready_i   (cpl_ready_i),
      .cpl_o         (cpl_o)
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
      qry_next.center.pos = bld_start_i.pos;
      qry_next.bound = DistInit;
    end else if (state_q == StWalk) begin
      qry_next.mode = ModeFps;
      qry_next.center.index = ~sample_i.key.nindex;
      qry_next.center.pos = sample_i.pos;
      qry_next.bound = sample_i.key.dval;
    end
  end

  hfps_seq_tags #(
      .CFG    (CFG),
      .qdone_t(qdone_t)
  ) u_tags (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .state_i       (state_q),
      .fatal_i       (fatal),
      .discard_i     (discard_o),
      .job_take_i    (job_take),
      .job_start_i   (job_start_q),
      .qry_load_i    (qry_load),
      .qry_valid_i   (qry_valid_q),
      .out_cmd_take_i(out_cmd_take),
      .fin_wait_i    (fin_wait_q),
      .fin_ready_i   (fin_ready_i),
      .qdone_valid_i (qdone_valid_i),
      .qdone_i       (qdone_i),
      .retire_valid_i(retire_valid_i),
      .retire_tag_i  (retire_tag_i),
      .next_tag_o    (next_tag),
      .next_busy_o   (next_busy),
      .cur_complete_o(cur_complete),
      .fin_tag_o     (fin_tag_o),
      .fin_complete_o(fin_complete)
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

  assign group_end = (state_q == StGroup) && rows_done && !ing_cmd_valid_q;

  hfps_seq_bound u_bound (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .mode_i     (job_q.mode),
      .radius_sq_i(job_q.radius_sq),
      .bound_o    (group_bound)
  );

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

  // phase sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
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
      job_start_q <= 1'b0;
      iteration_done_q <= 1'b0;
      iteration_q <= '0;
      checkpoint_hit_q <= 1'b0;
      last_hit_q <= 1'b0;
      pause_last_q <= 1'b0;
    end else begin
      job_start_q <= job_take;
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
      if (ing_cmd_valid_q && ing_cmd_ready_i) begin
        ing_cmd_valid_q <= 1'b0;
      end
      if (bld_cmd_valid_q && bld_cmd_ready_i) begin
        bld_cmd_valid_q <= 1'b0;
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
      if (!qry_valid_q && query_state) begin
        qry_q <= qry_next;
      end

      if (qry_load) begin
        qry_valid_q <= 1'b1;
      end

      if (!fatal) begin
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

          // points after build command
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
              if (few_points) begin
                few_points_q <= 1'b1;
              end else begin
                out_cmd_valid_q <= 1'b1;
              end
            end
          end

          // start point sample
          StOutCmd: begin
            if (out_cmd_take) begin
              smp_valid_q <= 1'b1;
              smp_q.index <= job_q.start;
              smp_q.pos   <= bld_start_i.pos;
            end
          end

          StIterate: begin
            if (!qry_valid_q && cur_complete) begin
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
              ing_cmd_valid_q   <= 1'b1;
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
            ing_cmd_valid_q <= 1'b0;
            bld_cmd_valid_q <= 1'b0;
          end

          default: begin
          end
        endcase
      end
    end
  end

  // output assignments
  assign job_start_o = job_start_q;
  assign iteration_o = iteration_q;
  assign iteration_done_o = iteration_done_q;
  assign busy_o = job_active_o;

  assign ing_cmd_valid_o = ing_cmd_valid_q;
  assign ing_cmd_o = ing_cmd_q;
  assign bld_cmd_valid_o = bld_cmd_valid_q;
  assign bld_cmd_o = bld_cmd_q;
  assign cache_cmd_valid_o = cache_cmd_valid_q;
  assign cache_cmd_o = cache_cmd_q;
  assign out_cmd_valid_o = out_cmd_valid_q;
  assign out_cmd_o = out_cmd_q;
  assign qry_valid_o = qry_valid_q;
  assign qry_o = qry_q;
  assign walk_valid_o = walk_valid_q;
  assign sample_ready_o = (walk_state && !smp_valid_q) || discard_o;
  assign smp_valid_o = smp_valid_q;
  assign smp_o = smp_q;
  assign ctr_ready_o = (group_state && !qry_valid_q && !next_busy && query_open) || discard_o;
  assign fin_valid_o = fin_valid_q;
  assign cpl_valid_o = cpl_valid;

`ifndef SYNTHESIS
  logic [1:0] records_q;
  logic       mem_quiet;
  logic       drain_over;
  logic       abort_taken;

  assign mem_quiet = !rd_pending_i && (wr_pending_i == '0);
  assign drain_over  = ((state_q == StDrain) && drained) || (state_q == StDrainClear)
                    || (state_q == StDrainWait) || ((state_q == StFinish) && fatal_seen);
  assign abort_taken = fatal && (u_fatal.cause_status_q == StatusAborted);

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
  a_sample_after_walk :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sample_valid_i && !discard_o |-> state_q == StWalk && !walk_valid_q);
  a_discard_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == StDrainClear |-> mem_quiet);
  // a client may be busy again after the drain without memory traffic (a page return to the
  // cache), so only the port is checked from the sample that ended the drain to the commit
  a_drain_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain_over |-> mem_idle_i && mem_quiet);
  a_query_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni) qry_load |-> !qry_valid_q && query_state);
  a_start_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == StFence && bld_start_found_i |-> bld_start_i.index == job_q.start);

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
`endif

endmodule
