module tb_seq;
  import hfps_pkg::*;

  logic clk;
  logic rst_n;
  longint cycle;
  int errors;

  // knobs
  int jobs;
  int ready_pct;
  int fatal_pct;
  int ckpt_pct;
  int group_pct;
  int error_job_pct;
  int few_pct;
  int m_max;
  int commit_abort_pct;
  int pause_fault_pct;
  longint watchdog;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // dut ports
  logic job_valid;
  logic job_ready;
  job_t job;
  logic abort;
  logic checkpoint_valid;
  logic [CountBits-1:0] checkpoint;
  logic resume;
  logic job_active;
  logic job_start;
  logic paused;
  phase_e phase;
  logic [CountBits-1:0] iteration;
  logic iteration_done;
  logic clear;
  logic discard;
  logic err_clear;
  logic [3:0] clear_busy;
  logic ing_cmd_valid;
  logic ing_cmd_ready;
  ingest_cmd_t ing_cmd;
  logic ing_done;
  logic [CountBits-1:0] ing_admitted;
  logic [CountBits-1:0] ing_crop;
  logic [CountBits-1:0] ing_nan;
  logic ctr_valid;
  logic ctr_ready;
  point_t ctr;
  logic bld_cmd_valid;
  logic bld_cmd_ready;
  build_cmd_t bld_cmd;
  logic bld_done;
  logic bld_fault;
  status_e bld_status;
  logic bld_start_found;
  point_t bld_start;
  logic qry_valid;
  logic qry_ready;
  query_t qry;
  logic qdone_valid;
  qdone_t qdone;
  logic retire_valid;
  tag_t retire_tag;
  logic walk_valid;
  logic walk_ready;
  logic sample_valid;
  logic sample_ready;
  sample_t sample;
  logic fin_valid;
  logic fin_ready;
  tag_t fin_tag;
  logic cache_cmd_valid;
  cache_cmd_t cache_cmd;
  logic cache_flush;
  logic cache_drop;
  logic cache_idle;
  logic out_cmd_valid;
  logic out_cmd_ready;
  out_cmd_t out_cmd;
  logic smp_valid;
  logic smp_ready;
  out_sample_t smp;
  logic cpl_valid;
  logic cpl_ready;
  cpl_t cpl;
  logic cpl_done;
  bus_err_t bus_err;
  logic rd_pending;
  logic [WrPorts-1:0] wr_pending;
  logic mem_idle;
  logic [3:0] client_busy;
  logic busy;

  hfps_seq #(
      .CFG         (CFG),
      .job_t       (job_t),
      .ingest_cmd_t(ingest_cmd_t),
      .build_cmd_t (build_cmd_t),
      .cache_cmd_t (cache_cmd_t),
      .out_cmd_t   (out_cmd_t),
      .query_t     (query_t),
      .qdone_t     (qdone_t),
      .sample_t    (sample_t),
      .out_sample_t(out_sample_t),
      .cpl_t       (cpl_t)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .job_valid_i       (job_valid),
      .job_ready_o       (job_ready),
      .job_i             (job),
      .abort_i           (abort),
      .checkpoint_valid_i(checkpoint_valid),
      .checkpoint_i      (checkpoint),
      .resume_i          (resume),
      .job_active_o      (job_active),
      .job_start_o       (job_start),
      .paused_o          (paused),
      .phase_o           (phase),
      .iteration_o       (iteration),
      .iteration_done_o  (iteration_done),
      .clear_o           (clear),
      .discard_o         (discard),
      .err_clear_o       (err_clear),
      .bld_clear_busy_i  (clear_busy[0]),
      .cache_clear_busy_i(clear_busy[1]),
      .max_clear_busy_i  (clear_busy[2]),
      .topk_clear_busy_i (clear_busy[3]),
      .ing_cmd_valid_o   (ing_cmd_valid),
      .ing_cmd_ready_i   (ing_cmd_ready),
      .ing_cmd_o         (ing_cmd),
      .ing_done_i        (ing_done),
      .ing_admitted_i    (ing_admitted),
      .ing_crop_i        (ing_crop),
      .ing_nan_i         (ing_nan),
      .ctr_valid_i       (ctr_valid),
      .ctr_ready_o       (ctr_ready),
      .ctr_i             (ctr),
      .bld_cmd_valid_o   (bld_cmd_valid),
      .bld_cmd_ready_i   (bld_cmd_ready),
      .bld_cmd_o         (bld_cmd),
      .bld_done_i        (bld_done),
      .bld_fault_i       (bld_fault),
      .bld_status_i      (bld_status),
      .bld_start_found_i (bld_start_found),
      .bld_start_i       (bld_start),
      .qry_valid_o       (qry_valid),
      .qry_ready_i       (qry_ready),
      .qry_o             (qry),
      .qdone_valid_i     (qdone_valid),
      .qdone_i           (qdone),
      .retire_valid_i    (retire_valid),
      .retire_tag_i      (retire_tag),
      .walk_valid_o      (walk_valid),
      .walk_ready_i      (walk_ready),
      .sample_valid_i    (sample_valid),
      .sample_ready_o    (sample_ready),
      .sample_i          (sample),
      .fin_valid_o       (fin_valid),
      .fin_ready_i       (fin_ready),
      .fin_tag_o         (fin_tag),
      .cache_cmd_valid_o (cache_cmd_valid),
      .cache_cmd_o       (cache_cmd),
      .cache_flush_o     (cache_flush),
      .cache_drop_o      (cache_drop),
      .cache_idle_i      (cache_idle),
      .out_cmd_valid_o   (out_cmd_valid),
      .out_cmd_ready_i   (out_cmd_ready),
      .out_cmd_o         (out_cmd),
      .smp_valid_o       (smp_valid),
      .smp_ready_i       (smp_ready),
      .smp_o             (smp),
      .cpl_valid_o       (cpl_valid),
      .cpl_ready_i       (cpl_ready),
      .cpl_o             (cpl),
      .cpl_done_i        (cpl_done),
      .bus_err_i         (bus_err),
      .rd_pending_i      (rd_pending),
      .wr_pending_i      (wr_pending),
      .mem_idle_i        (mem_idle),
      .ing_busy_i        (client_busy[0]),
      .bld_busy_i        (client_busy[1]),
      .cache_busy_i      (client_busy[2]),
      .out_busy_i        (client_busy[3]),
      .busy_o            (busy)
  );

  function automatic void fail(string msg);
    $error("%0d: %s", cycle, msg);
    errors++;
  endfunction

  function automatic bit chance(int pct);
    return ($urandom_range(99) < pct);
  endfunction

  // fault kinds
  localparam int FaultNone = 0;
  localparam int FaultBus = 1;
  localparam int FaultBuild = 2;
  localparam int FaultAbort = 3;
  localparam int FaultDescBus = 4;
  localparam int FaultCommitAbort = 5;

  // scenario of the running job
  job_t       jb;
  int         m;
  int         sc_admitted;
  int         sc_crop;
  int         sc_nan;
  bit         sc_start_found;
  int         sc_fault;
  phase_e     sc_fault_phase;
  int         sc_fault_delay;
  int         sc_commit_offset;
  bit         sc_fault_paused;
  bit         idle_abort;
  bit         job_request;
  longint     job_take_edge;
  bit         sc_ckpt;
  int         sc_ckpt_iter;
  sample_t    samples             [      $];
  coord_t     start_pos;

  // progress seen by the monitors
  bit         job_done;
  bit         injected;
  longint     inject_cycle;
  bit         drained;
  bit         discard_seen;
  longint     cpl_valid_cycle;
  int         records;
  cpl_t       record;
  int         queries_seen;
  int         smp_seen;
  int         fins_seen;
  int         iterations_seen;
  bit         clear_seen;
  bit         clear_quiet;
  bit         cache_cmd_seen;
  bit         bld_cmd_taken;
  bit         ing_cmd_taken;
  bit         ing_done_sent;
  bit         bld_done_sent;
  bit         out_cmd_seen;
  bit         group_cmd_seen;
  bit         flush_seen;
  bit         drop_seen;
  bit         paused_seen;
  int         pause_count;
  int         phase_rank;
  bit         resume_pending;
  longint     resume_at;
  int         walk_latency_max;
  bit         qry_valid_prev;
  bit         walk_valid_prev;
  bit         job_active_prev;
  bit         cpl_done_prev;
  bit         drain_phase_seen;
  bit         desc_error_injected;
  build_cmd_t bld_cmd_q_seen;
  client_e    bus_err_client_seen;
  int         query_latency_max;

  // responders
  int         clear_count         [      4];
  longint     ing_done_at;
  longint     bld_done_at;
  longint     rd_until;
  longint     wr_until            [WrPorts];
  longint     client_until        [      4];
  bit         client_late         [      4];
  int         late_pct;
  int         late_issues;
  int         rebusy_pct;
  int         rebusy_clears;
  longint     idle_until;
  bit         build_open;
  bit         ctr_active;
  int         ctr_sent;
  longint     ctr_next_at;
  longint     sample_at;
  bit         sample_armed;
  int         sample_next;

  typedef struct {
    longint at;
    tag_t tag;
    logic [PageBits:0] pages;
  } event_t;

  event_t retire_events    [      $];
  event_t qdone_events     [      $];
  int     tag_events       [Queries];
  bit     tag_live         [Queries];
  longint tag_last_event   [Queries];
  tag_t   query_tags       [      $];
  int     cur_query_tag;
  longint last_sample_take;

  int     out_mode;
  int     out_expected;
  int     out_received;
  longint out_busy_until;
  bit     out_open;
  int     rows_done;
  longint topk_until;
  bit     topk_busy;
  tag_t   topk_tag;
  longint cpl_done_at;
  bit     cpl_pending;

  assign cpl_ready = !out_open && (cycle >= out_busy_until) && !discard;

  function automatic int phase_order(phase_e p);
    case (p)
      PhaseIdle: return 0;
      PhaseClear: return 1;
      PhaseBuild: return 2;
      PhaseSample: return 3;
      PhaseGroup: return 4;
      PhaseFinish: return 6;
      PhaseDrain: return 5;
      default: return 7;
    endcase
  endfunction

  function automatic void bound_pending(longint now);
    longint limit;
    limit = now + $urandom_range(60, 1);
    if (rd_until > limit) rd_until = limit;
    for (int p = 0; p < WrPorts; p++) begin
      if (wr_until[p] > limit) wr_until[p] = now + $urandom_range(60, 1);
    end
    build_open = 1'b0;
  endfunction

  function automatic bit fire_event(ref event_t events[$], input longint now, output event_t ev);
    for (int i = 0; i < events.size(); i++) begin
      if (events[i].at <= now) begin
        ev = events[i];
        events.delete(i);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic dist_t expected_group_bound();
    if (jb.mode == ModeKnn) return DistInit;
    return ((jb.radius_sq > MaxSqDist) ? MaxSqDist : jb.radius_sq) + 1;
  endfunction

  // environment: every responder in one block so that the order of updates is fixed
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog) begin
      $error("watchdog expired at cycle %0d", cycle);
      $display("TEST FAILED");
      $finish;
    end
    if (!rst_n) begin
      job_valid <= 1'b0;
      job <= '0;
      checkpoint_valid <= 1'b0;
      checkpoint <= '0;
      clear_busy <= '0;
      ing_cmd_ready <= 1'b0;
      ing_done <= 1'b0;
      ctr_valid <= 1'b0;
      bld_cmd_ready <= 1'b0;
      bld_done <= 1'b0;
      bld_fault <= 1'b0;
      qry_ready <= 1'b0;
      qdone_valid <= 1'b0;
      retire_valid <= 1'b0;
      walk_ready <= 1'b0;
      sample_valid <= 1'b0;
      fin_ready <= 1'b1;
      cache_idle <= 1'b1;
      out_cmd_ready <= 1'b0;
      smp_ready <= 1'b0;
      cpl_done <= 1'b0;
      bus_err <= '0;
      rd_pending <= 1'b0;
      wr_pending <= '0;
      mem_idle <= 1'b1;
      client_busy <= '0;
      resume <= 1'b0;
    end else begin
      automatic longint now = cycle;
      automatic event_t ev;

      // job port
      if (job_valid && job_ready) begin
        job_request   = 1'b0;
        job_take_edge = now;
      end
      job_valid <= job_request;
      job <= jb;
      checkpoint_valid <= sc_ckpt;
      checkpoint <= CountBits'(sc_ckpt_iter);

      // clear and its busy flags
      if (clear) begin
        if (!job_active) fail("clear outside a job");
        if (discard_seen) begin
          if (rd_pending || wr_pending != '0) fail("clear while memory traffic is outstanding");
          if (!discard) fail("drain clear without discard");
          if (!clear_quiet) fail("drain clear right after traffic");
          if (client_busy != '0) rebusy_clears++;
          for (int c = 0; c < 4; c++) begin
            if (client_until[c] > now) fail($sformatf("drain clear while client %0d is busy", c));
          end
          drained = 1'b1;
          retire_events.delete();
          qdone_events.delete();
          for (int t = 0; t < Queries; t++) begin
            tag_events[t] = 0;
            tag_live[t]   = 1'b0;
          end
          ctr_active = 1'b0;
          sample_armed = 1'b0;
          topk_busy = 1'b0;
          out_open = 1'b0;
          sample_valid <= 1'b0;
          ctr_valid <= 1'b0;
        end else begin
          if (clear_seen) fail("second start clear");
          if (!err_clear) fail("job start clear without err_clear");
          clear_seen = 1'b1;
        end
        for (int u = 0; u < 4; u++) begin
          clear_count[u] = chance(30) ? 0 : $urandom_range(40, 1);
        end
        bld_fault <= 1'b0;
      end
      clear_quiet = !rd_pending && wr_pending == '0;
      for (int u = 0; u < 4; u++) begin
        clear_busy[u] <= (clear_count[u] > 0);
        if (clear_count[u] > 0) clear_count[u]--;
      end

      // discard: every responder drops, outstanding traffic finishes on its own
      if (discard) begin
        if (!discard_seen) begin
          discard_seen = 1'b1;
          if (!injected) fail("discard without a fatal cause");
          // the sequencer registers a cause before it acts on it
          if (now - inject_cycle > 3)
            fail($sformatf("discard %0d cycles after the cause", now - inject_cycle));
          bound_pending(now);
          for (int c = 0; c < 4; c++) begin
            client_until[c] = now + $urandom_range(late_pct > 0 ? 90 : 30, 0);
            client_late[c]  = chance(late_pct);
          end
        end
      end

      // commands must wait for the clear
      if ((cache_cmd_valid || bld_cmd_valid || ing_cmd_valid || out_cmd_valid || qry_valid)
          && !discard_seen && (clear_busy != '0 || !clear_seen)) begin
        fail("command before the clear finished");
      end

      if (cache_cmd_valid) begin
        if (!cache_cmd_seen) begin
          if (cache_cmd.mode != ModeFps) fail("first cache command not in fps mode");
          cache_cmd_seen = 1'b1;
        end else begin
          if (!group_cmd_seen) fail("second cache command before the group phase");
          if (cache_cmd.mode != jb.mode) fail("group cache command mode");
        end
        if (cache_cmd.page_coord_addr != jb.page_coord_addr || cache_cmd.page_dist_addr != jb.page_dist_addr) begin
          fail("cache command regions");
        end
      end

      // build responder
      if (bld_cmd_taken && job_active && bld_cmd != bld_cmd_q_seen)
        fail("build command changed during the job");
      if (bld_cmd_valid && bld_cmd_ready && !discard_seen) begin
        if (bld_cmd.split != jb.split || bld_cmd.start != jb.start
            || bld_cmd.page_coord_addr != jb.page_coord_addr
            || bld_cmd.page_dist_addr != jb.page_dist_addr) begin
          fail("build command fields");
        end
        if (!cache_cmd_seen) fail("build command before the cache command");
        bld_cmd_taken = 1'b1;
        build_open = 1'b1;
        wr_until[WrPortBuild] = 64'h7fff_ffff_ffff;
      end
      bld_cmd_ready <= chance(ready_pct) || discard;
      bld_done <= 1'b0;
      if (bld_done_at != 0 && now >= bld_done_at) begin
        bld_done_at = 0;
        if (!discard_seen) begin
          bld_done <= 1'b1;
          bld_done_sent = 1'b1;
          bld_start_found <= sc_start_found;
          bld_start <= '{index: jb.start, pos: start_pos};
          if (build_open) wr_until[WrPortBuild] = now + $urandom_range(40);
          build_open = 1'b0;
        end
      end

      // ingest responder
      ing_done <= 1'b0;
      if (ing_cmd_valid && ing_cmd_ready && !discard_seen) begin
        if (!ing_cmd.readback) begin
          if (!bld_cmd_taken) fail("ingest command before the build command");
          if (ing_cmd.addr != jb.input_addr || ing_cmd.count != jb.n || ing_cmd.format != jb.format
              || ing_cmd.scale != jb.scale || ing_cmd.ox != jb.ox || ing_cmd.oy != jb.oy
              || ing_cmd.oz != jb.oz) begin
            fail("ingest command fields");
          end
          ing_cmd_taken = 1'b1;
          ing_done_at = now + $urandom_range(80, 3);
          rd_until = ing_done_at;
        end else begin
          if (!group_cmd_seen) fail("readback before the group output command");
          if (ing_cmd.addr != jb.coord_out_addr || ing_cmd.count != CountBits'(m)
              || ing_cmd.format != FmtInt16 || ing_cmd.scale != 0 || ing_cmd.ox != jb.ox
              || ing_cmd.oy != jb.oy || ing_cmd.oz != jb.oz) begin
            fail("readback command fields");
          end
          ctr_active = 1'b1;
          ctr_sent = 0;
          ctr_next_at = now + $urandom_range(20, 2);
          rd_until = now + 64'h7fff_ffff;
        end
      end
      ing_cmd_ready <= chance(ready_pct) || discard;
      if (ing_done_at != 0 && now >= ing_done_at) begin
        ing_done_at = 0;
        if (!discard_seen) begin
          ing_done <= 1'b1;
          ing_done_sent = 1'b1;
          ing_admitted <= CountBits'(sc_admitted);
          ing_crop <= CountBits'(sc_crop);
          ing_nan <= CountBits'(sc_nan);
          bld_done_at = now + $urandom_range(30, 2);
        end
      end

      // sample coordinates read back as query centers
      if (ctr_valid && ctr_ready) begin
        ctr_valid <= 1'b0;
        ctr_sent++;
        ctr_next_at = now + (chance(50) ? 1 : $urandom_range(8));
        if (ctr_sent == m) begin
          ctr_active = 1'b0;
          rd_until   = now + 2;
        end
      end else if (ctr_active && !ctr_valid && now >= ctr_next_at && !discard_seen) begin
        ctr_valid <= 1'b1;
        ctr <= '{
            index: IdxBits'(ctr_sent),
            pos: (ctr_sent == 0) ? start_pos : samples[ctr_sent].pos
        };
      end
      if (discard_seen && !ctr_valid) ctr_active = 1'b0;

      // query responder, pages retire in any order around qdone
      if (qry_valid && qry_ready) begin
        automatic int pages = $urandom_range(6, 1);
        automatic query_t q = qry;
        if (!discard_seen) begin
          if (tag_live[q.tag]) fail($sformatf("query reuses live tag %0d", q.tag));
          if (group_cmd_seen) begin
            if (q.mode != jb.mode) fail("group query mode");
            if (q.bound != expected_group_bound()) fail($sformatf("group bound %h", q.bound));
            if (q.center.pos != ((queries_seen - (m - 1) == 0) ? start_pos : samples[queries_seen - (m - 1)].pos)) begin
              fail($sformatf("group query %0d center", queries_seen - (m - 1)));
            end
            query_tags.push_back(q.tag);
          end else begin
            if (q.mode != ModeFps) fail("fps query mode");
            if (queries_seen == 0) begin
              if (q.center.index != jb.start || q.center.pos != start_pos || q.bound != DistInit) begin
                fail("first query is not the start point with an open bound");
              end
            end else begin
              if (q.center.index != ~samples[queries_seen].key.nindex
                  || q.center.pos != samples[queries_seen].pos
                  || q.bound != samples[queries_seen].key.dval) begin
                fail($sformatf("query %0d center or bound", queries_seen));
              end
            end
            if (queries_seen != iterations_seen) fail("query before the previous sample");
            if (paused) fail("query while paused");
          end
          if (q.k != jb.k) fail("query k");
          queries_seen++;
          tag_live[q.tag] = 1'b1;
          tag_events[q.tag] = pages + 1;
          tag_last_event[q.tag] = 0;
          cur_query_tag = q.tag;
          for (int p = 0; p < pages; p++) begin
            retire_events.push_back('{at: now + $urandom_range(40, 1), tag: q.tag, pages: '0});
          end
          qdone_events.push_back('{at: now + $urandom_range(30, 1), tag: q.tag,
                                 pages: (PageBits + 1)'(pages)});
        end
      end
      qry_ready <= chance(ready_pct) || discard;

      retire_valid <= 1'b0;
      qdone_valid <= 1'b0;
      if (!discard_seen || !drained) begin
        if (fire_event(retire_events, now, ev)) begin
          retire_valid <= 1'b1;
          retire_tag   <= ev.tag;
          tag_events[ev.tag]--;
          if (tag_events[ev.tag] == 0) tag_last_event[ev.tag] = now;
        end
        if (fire_event(qdone_events, now, ev)) begin
          qdone_valid <= 1'b1;
          qdone.tag   <= ev.tag;
          qdone.pages <= ev.pages;
          tag_events[ev.tag]--;
          if (tag_events[ev.tag] == 0) tag_last_event[ev.tag] = now;
        end
      end

      // walk and sample responder
      if (walk_valid && !discard_seen) begin
        if (tag_events[cur_query_tag] != 0) fail("walk before every page of the query retired");
      end
      if (qry_valid && !qry_valid_prev && !group_cmd_seen && !discard_seen && last_sample_take != 0) begin
        if (now - last_sample_take > query_latency_max) query_latency_max = now - last_sample_take;
      end
      if (walk_valid && !walk_valid_prev && !discard_seen) begin
        if (now - tag_last_event[cur_query_tag] > walk_latency_max) begin
          walk_latency_max = now - tag_last_event[cur_query_tag];
        end
      end
      qry_valid_prev  = qry_valid;
      walk_valid_prev = walk_valid;
      if (walk_valid && walk_ready) begin
        if (!discard_seen) begin
          tag_live[cur_query_tag] = 1'b0;
          sample_at = now + $urandom_range(20, 2);
          sample_armed = 1'b1;
        end
      end
      walk_ready <= chance(ready_pct) || discard;
      if (sample_valid && sample_ready) begin
        sample_valid <= 1'b0;
        if (!discard) begin
          iterations_seen++;
          sample_next++;
          last_sample_take = now;
        end
      end else if (sample_armed && now >= sample_at && !sample_valid) begin
        sample_armed = 1'b0;
        sample_valid <= 1'b1;
        sample <= samples[sample_next];
      end

      if (iteration_done) begin
        if (iteration != CountBits'(iterations_seen))
          fail($sformatf("iteration %0d, %0d samples taken", iteration, iterations_seen));
      end

      // checkpoint: flush, pause once quiet, resume later
      if (cache_flush) begin
        if (!sc_ckpt || iterations_seen != sc_ckpt_iter)
          fail($sformatf("flush after iteration %0d", iterations_seen));
        if (drop_seen) fail("flush after the drop");
        flush_seen = 1'b1;
        last_sample_take = 0;
        idle_until = now + $urandom_range(25, 1);
        wr_until[WrPortCache] = now + $urandom_range(40, 2);
      end
      if (cache_drop) begin
        if (drop_seen && !group_cmd_seen) fail("second drop before grouping");
        if (iterations_seen != m - 1) fail("drop before the last iteration");
        if (sc_ckpt && sc_ckpt_iter <= m - 1 && !flush_seen)
          fail("drop before the checkpoint flush");
        drop_seen = 1'b1;
        idle_until = now + $urandom_range(25, 1);
        wr_until[WrPortCache] = now + $urandom_range(40, 2);
      end
      cache_idle <= (now >= idle_until);
      if (paused) begin
        if (!paused_seen) begin
          paused_seen = 1'b1;
          pause_count++;
          if (!flush_seen) fail("paused without a flush");
          if (!cache_idle || wr_pending[WrPortCache]) fail("paused before the flush finished");
          if (iteration != CountBits'(sc_ckpt_iter)) fail("paused at the wrong iteration");
          resume_pending = 1'b1;
          resume_at = now + $urandom_range(50, 3);
        end
        if (qry_valid || walk_valid) fail("query or walk while paused");
      end
      resume <= 1'b0;
      if (resume_pending && now >= resume_at) begin
        resume_pending = 1'b0;
        resume <= 1'b1;
      end

      // output responder
      if (out_cmd_valid && !out_cmd_seen) begin
        out_cmd_seen = 1'b1;
        if (wr_pending[WrPortBuild]) fail("output command before the build writes drained");
      end
      if (out_cmd_valid && out_cmd_ready) begin
        if (out_cmd.m != CountBits'(m) || out_cmd.k != jb.k || out_cmd.ox != jb.ox
            || out_cmd.oy != jb.oy || out_cmd.oz != jb.oz || out_cmd.sample_addr != jb.sample_addr
            || out_cmd.coord_out_addr != jb.coord_out_addr || out_cmd.group_addr != jb.group_addr) begin
          fail("output command fields");
        end
        if (!discard) begin
          if (out_cmd.mode == ModeFps) begin
            if (group_cmd_seen || out_expected != 0) fail("second sample command");
            out_expected = m;
            out_received = 0;
            out_open = 1'b1;
          end else begin
            if (jb.mode == ModeFps || out_cmd.mode != jb.mode) fail("group command mode");
            if (out_open || now < out_busy_until)
              fail("group command before the samples were written");
            if (!drop_seen || cache_idle == 1'b0) fail("group command before the fps drop");
            group_cmd_seen = 1'b1;
            rows_done = 0;
            out_open = 1'b1;
          end
        end
      end
      out_cmd_ready <= (chance(ready_pct) && !out_open && now >= out_busy_until) || discard;

      if (smp_valid && smp_ready && !discard) begin
        automatic out_sample_t want;
        if (!out_open || group_cmd_seen) fail("sample outside the sample command");
        want.index = (out_received == 0) ? jb.start : ~samples[out_received].key.nindex;
        want.pos   = (out_received == 0) ? start_pos : samples[out_received].pos;
        if (smp != want) fail($sformatf("sample %0d: %h, expected %h", out_received, smp, want));
        out_received++;
        smp_seen++;
        out_busy_until = now + $urandom_range(30, 1);
        wr_until[WrPortOut] = out_busy_until;
        if (out_received == m) out_open = 1'b0;
      end
      smp_ready <= chance(ready_pct) || discard;

      // selectors: a fin drains, emits its row, then frees the tag
      if (fin_valid && !discard_seen && tag_events[fin_tag] != 0)
        fail("fin before every page of the tag retired");
      if (fin_valid && fin_ready) begin
        if (!discard) begin
          if (query_tags.size() == 0) begin
            fail("fin without a query");
          end else begin
            automatic tag_t want_tag = query_tags.pop_front();
            if (fin_tag != want_tag)
              fail($sformatf("fin tag %0d, expected %0d", fin_tag, want_tag));
          end
          fins_seen++;
          topk_busy  = 1'b1;
          topk_tag   = fin_tag;
          topk_until = now + $urandom_range(20, 1);
        end
      end
      if (topk_busy && now >= topk_until) begin
        topk_busy = 1'b0;
        tag_live[topk_tag] = 1'b0;
        rows_done++;
        out_busy_until = now + $urandom_range(30, 1);
        wr_until[WrPortOut] = out_busy_until;
        if (rows_done == m) out_open = 1'b0;
      end
      fin_ready <= !topk_busy || discard;

      // completion
      if (cpl_valid && cpl_valid_cycle == 0) cpl_valid_cycle = now;
      if (cpl_valid && cpl_ready) begin
        records++;
        record = cpl;
        cpl_pending = 1'b1;
        cpl_done_at = now + $urandom_range(30, 3);
        if (wr_pending != '0) fail("completion with writes outstanding");
        if (!drained && (smp_seen != ((out_expected == 0) ? 0 : m)))
          fail("completion before every sample");
      end
      cpl_done <= 1'b0;
      if (cpl_pending && now >= cpl_done_at) begin
        cpl_pending = 1'b0;
        cpl_done <= 1'b1;
        job_done = 1'b1;
      end

      // mport pending flags and captured bus error
      if (err_clear) bus_err <= '0;
      // A client may hand the port one more request in its last busy cycle, long after the
      // port went quiet. The port counts it from that cycle.
      for (int c = 0; c < 4; c++) begin
        if (discard_seen && client_late[c] && now + 1 == client_until[c]) begin
          client_late[c] = 1'b0;
          late_issues++;
          if (c == 0) begin
            if (rd_until < now + 2) rd_until = now + 1 + $urandom_range(20, 1);
          end else begin
            automatic int port = (c == 1) ? WrPortBuild : (c == 2) ? WrPortCache : WrPortOut;
            if (wr_until[port] < now + 2) wr_until[port] = now + 1 + $urandom_range(20, 1);
          end
        end
        // a client may be busy again under discard for work that needs no memory traffic,
        // as the cache is for a page return
        if (discard_seen) begin
          client_busy[c] <= (now < client_until[c]) || (discard && chance(rebusy_pct));
        end else begin
          client_busy[c] <= chance(50);
        end
      end
      rd_pending <= (now < rd_until);
      for (int p = 0; p < WrPorts; p++) wr_pending[p] <= (now < wr_until[p]);
      begin
        automatic bit idle = (now >= rd_until);
        for (int p = 0; p < WrPorts; p++) idle &= (now >= wr_until[p]);
        mem_idle <= idle;
      end

      // phase order
      if (job_active) begin
        automatic int r = phase_order(phase);
        if (phase == PhaseDrain) begin
          if (!discard_seen && !discard) fail("drain phase without discard");
          drain_phase_seen = 1'b1;
        end else if (drain_phase_seen) begin
          if (phase != PhaseFinish) fail("phase after the drain is not finish");
        end else if (r < phase_rank) begin
          fail($sformatf("phase %0d after %0d", r, phase_rank));
        end
        phase_rank = r;
      end
      if (job_active_prev && !job_active && !cpl_done_prev) fail("job_active fell before cpl_done");
      job_active_prev = job_active;
      cpl_done_prev   = cpl_done;
    end
  end

  // the build command stays as first issued
  always @(posedge clk) begin
    if (bld_cmd_valid && bld_cmd_ready) bld_cmd_q_seen <= bld_cmd;
  end

  // fault injection
  always @(posedge clk) begin
    if (rst_n && job_active && !injected && !desc_error_injected && sc_fault != FaultNone
        && sc_fault != FaultCommitAbort && (sc_fault_paused ? paused : (phase == sc_fault_phase))) begin
      if (sc_fault_delay > 0) begin
        sc_fault_delay--;
      end else begin
        if (sc_fault == FaultDescBus) begin
          desc_error_injected = 1'b1;
        end else begin
          injected = 1'b1;
          inject_cycle = cycle;
        end
        case (sc_fault)
          FaultBus: begin
            bus_err.valid  <= 1'b1;
            bus_err.client <= client_e'($urandom_range(5, 1));
            bus_err.resp   <= RespSlvErr;
            bus_err.addr   <= AddrBits'($urandom());
          end
          FaultDescBus: begin
            bus_err.valid  <= 1'b1;
            bus_err.client <= ClientDesc;
            bus_err.resp   <= RespDecErr;
          end
          FaultBuild: begin
            bld_fault  <= 1'b1;
            bld_status <= chance(50) ? StatusCubeOverflow : StatusPageOverflow;
          end
          default: begin
            abort <= 1'b1;
          end
        endcase
      end
    end
    if (abort || !rst_n) abort <= 1'b0;
    if (idle_abort) begin
      idle_abort = 1'b0;
      abort <= 1'b1;
    end

    // abort around the commit of the record, timed from the cycle every pending flag falls
    if (rst_n && sc_fault == FaultCommitAbort) begin
      automatic longint quiet_at = out_busy_until;
      for (int p = 0; p < WrPorts; p++) begin
        if (wr_until[p] > quiet_at) quiet_at = wr_until[p];
      end
      if (job_active && phase == PhaseFinish && !injected && cycle >= quiet_at + sc_commit_offset) begin
        abort <= 1'b1;
        injected = 1'b1;
        inject_cycle = cycle;
      end
    end
  end

  function automatic status_e fatal_status();
    case (sc_fault)
      FaultBus: return StatusBusError;
      FaultBuild: return status_e'(bld_status);
      default: return StatusAborted;
    endcase
  endfunction

  task automatic run_job(int n);
    automatic status_e want;
    automatic bit error_job;
    automatic bit few;
    automatic longint start;
    automatic bit fatal_effective;

    // descriptor
    jb = '0;
    jb.mode = chance(group_pct) ? mode_e'($urandom_range(2, 1)) : ModeFps;
    jb.format = fmt_e'($urandom_range(1));
    jb.split = '{sx: 4'd7, sy: 4'd7, sz: 4'd3};
    jb.scale = 8'($urandom_range(255));
    m = chance(15) ? 1 : (chance(15) ? 2 : $urandom_range(m_max, 1));
    jb.n = CountBits'(m + $urandom_range(50));
    jb.m = CountBits'(m);
    jb.start = IdxBits'($urandom_range(int'(jb.n) - 1));
    jb.k = KBits'($urandom_range(64, 1));
    jb.radius_sq = chance(20) ? 32'hffff_ffff : $urandom();
    jb.ox = -16'($urandom_range(32768));
    jb.oy = -16'($urandom_range(32768));
    jb.oz = 16'($urandom_range(63488) - 32768);
    jb.tag = $urandom();
    jb.input_addr = AddrBits'({$urandom(), 8'h00});
    jb.page_coord_addr = AddrBits'({$urandom(), 12'h000});
    jb.page_dist_addr = AddrBits'({$urandom(), 12'h000});
    jb.sample_addr = AddrBits'({$urandom(), 8'h00});
    jb.coord_out_addr = AddrBits'({$urandom(), 8'h00});
    jb.group_addr = AddrBits'({$urandom(), 8'h00});
    error_job = chance(error_job_pct);
    if (error_job) begin
      jb.status = chance(50) ? 8'(StatusDescError) : 8'(StatusBusError);
      if (jb.status == StatusBusError) jb.tag = '0;
    end

    // scenario
    sc_crop = chance(30) ? $urandom_range(9, 1) : 0;
    sc_nan = chance(20) ? $urandom_range(9, 1) : 0;
    sc_admitted = int'(jb.n) - sc_crop - sc_nan;
    if (sc_admitted < m) sc_admitted = m;
    sc_start_found = 1'b1;
    few = chance(few_pct);
    if (few) begin
      if (chance(50)) sc_start_found = 1'b0;
      else sc_admitted = m - 1;
    end
    start_pos = '{x: XBits'($urandom()), y: YBits'($urandom()), z: ZBits'($urandom())};
    samples.delete();
    samples.push_back('{key: '{dval: DistInit, nindex: ~jb.start}, pos: start_pos, page: '0});
    for (int i = 1; i < m; i++) begin
      automatic sample_t s;
      s.key.dval = $urandom();
      s.key.nindex = IdxBits'($urandom());
      s.pos = '{x: XBits'($urandom()), y: YBits'($urandom()), z: ZBits'($urandom())};
      s.page = page_t'($urandom());
      samples.push_back(s);
    end
    sc_ckpt = chance(ckpt_pct) && m > 1;
    sc_ckpt_iter = sc_ckpt ? $urandom_range(m - 1, 1) : 0;
    sc_fault = FaultNone;
    if (chance(fatal_pct)) begin
      automatic phase_e phases[5] = '{PhaseClear, PhaseBuild, PhaseSample, PhaseGroup, PhaseFinish};
      sc_fault = $urandom_range(FaultDescBus, FaultBus);
      sc_fault_phase = phases[$urandom_range(4)];
      sc_fault_delay = chance(50) ? 0 : $urandom_range(60);
    end else if (chance(commit_abort_pct)) begin
      sc_fault = FaultCommitAbort;
      sc_commit_offset = $urandom_range(5);
    end
    if (sc_fault != FaultNone && sc_fault_phase == PhaseClear) sc_fault = FaultAbort;
    sc_fault_paused = 1'b0;
    if (sc_ckpt && chance(pause_fault_pct)) begin
      sc_fault = chance(50) ? FaultAbort : FaultBus;
      sc_fault_paused = 1'b1;
      sc_fault_delay = $urandom_range(10);
    end

    // monitors
    job_done = 1'b0;
    injected = 1'b0;
    desc_error_injected = 1'b0;
    drain_phase_seen = 1'b0;
    inject_cycle = 0;
    drained = 1'b0;
    discard_seen = 1'b0;
    for (int c = 0; c < 4; c++) begin
      client_until[c] = 0;
      client_late[c]  = 1'b0;
    end
    cpl_valid_cycle = 0;
    records = 0;
    queries_seen = 0;
    smp_seen = 0;
    fins_seen = 0;
    iterations_seen = 0;
    clear_seen = 1'b0;
    cache_cmd_seen = 1'b0;
    bld_cmd_taken = 1'b0;
    ing_cmd_taken = 1'b0;
    ing_done_sent = 1'b0;
    bld_done_sent = 1'b0;
    out_cmd_seen = 1'b0;
    group_cmd_seen = 1'b0;
    flush_seen = 1'b0;
    drop_seen = 1'b0;
    paused_seen = 1'b0;
    phase_rank = 0;
    resume_pending = 1'b0;
    sample_next = 1;
    sample_armed = 1'b0;
    out_expected = 0;
    out_received = 0;
    out_open = 1'b0;
    rows_done = 0;
    query_tags.delete();
    last_sample_take = 0;
    // job handshake, driven from the environment block
    job_request = 1'b1;
    while (job_request) @(posedge clk);
    start = job_take_edge;
    repeat (2) @(posedge clk);
    if (!job_active) fail("job_active low after the job handshake");

    while (!job_done) @(posedge clk);
    repeat (3) @(posedge clk);

    // expected record: a cause counts when the dut saw it before the commit cycle
    fatal_effective = injected && (cpl_valid_cycle == 0 || inject_cycle < cpl_valid_cycle - 3);
    if (error_job) begin
      want = status_e'(jb.status);
    end else if (fatal_effective) begin
      want = fatal_status();
    end else if (!sc_start_found || sc_admitted < m) begin
      want = StatusFewPoints;
    end else if (sc_crop != 0 || sc_nan != 0) begin
      want = StatusOkDrops;
    end else begin
      want = StatusOk;
    end

    if (records != 1) fail($sformatf("%0d completion records", records));
    if (record.status != want) fail($sformatf("status %0d, expected %0d", record.status, want));
    if (record.tag != jb.tag) fail("record tag");
    if (drained != (fatal_effective && !error_job))
      fail($sformatf("drain %0d for status %0d", drained, want));
    if (want == StatusBusError && !error_job && record.client != bus_err_client_seen)
      fail("record client");
    if (want != StatusBusError && record.client != '0) fail("client set without a bus error");
    if ((want == StatusOk || want == StatusOkDrops) != (record.samples == 32'(m)))
      fail("record samples");
    if (want != StatusOk && want != StatusOkDrops && record.samples != 0)
      fail("samples of a failed job");
    if (!error_job && ing_done_sent) begin
      if (record.admitted != 32'(sc_admitted) || record.crop_drops != 32'(sc_crop)
          || record.nan_drops != 32'(sc_nan)) begin
        fail("record counts");
      end
    end
    if (error_job) begin
      if (clear_seen || bld_cmd_taken || ing_cmd_taken || out_cmd_seen || queries_seen != 0)
        fail("error job did work");
      if (record.admitted != 0 || record.cycles > 8) fail("error job record");
    end
    if (record.cycles > 32'(cpl_valid_cycle - start) || record.cycles + 4 < 32'(cpl_valid_cycle - start)) begin
      fail($sformatf("record cycles %0d, measured %0d", record.cycles, cpl_valid_cycle - start));
    end
    if (want == StatusOk || want == StatusOkDrops) begin
      if (smp_seen != m) fail($sformatf("%0d samples written of %0d", smp_seen, m));
      if (iterations_seen != m - 1 || iteration != CountBits'(m - 1)) fail("iteration count");
      if (!drop_seen) fail("no drop");
      if (sc_ckpt && pause_count == 0) fail("checkpoint never paused");
      if (jb.mode != ModeFps && fins_seen != m) fail($sformatf("%0d fins of %0d", fins_seen, m));
      if (jb.mode != ModeFps && queries_seen != 2 * m - 1) fail("group query count");
    end
    if (busy || job_active) fail("busy after the job");
    pause_count = 0;
    $display("job %0d: mode %0d m %0d fault %0d in phase %0d%s ckpt %0d status %0d cycles %0d", n,
             jb.mode, m, injected ? sc_fault : 0, sc_fault_phase, sc_fault_paused ? " paused" : "",
             sc_ckpt_iter, record.status, record.cycles);
  endtask

  always @(posedge clk) begin
    if (bus_err.valid && !err_clear) bus_err_client_seen <= bus_err.client;
  end

  initial begin
    if (!$value$plusargs("JOBS=%d", jobs)) jobs = 40;
    if (!$value$plusargs("READY=%d", ready_pct)) ready_pct = 70;
    if (!$value$plusargs("FATAL=%d", fatal_pct)) fatal_pct = 0;
    if (!$value$plusargs("CKPT=%d", ckpt_pct)) ckpt_pct = 20;
    if (!$value$plusargs("GROUP=%d", group_pct)) group_pct = 0;
    if (!$value$plusargs("ERRJOB=%d", error_job_pct)) error_job_pct = 5;
    if (!$value$plusargs("FEW=%d", few_pct)) few_pct = 5;
    if (!$value$plusargs("M_MAX=%d", m_max)) m_max = 40;
    if (!$value$plusargs("COMMIT_ABORT=%d", commit_abort_pct)) commit_abort_pct = 0;
    if (!$value$plusargs("PAUSE_FAULT=%d", pause_fault_pct)) pause_fault_pct = 0;
    if (!$value$plusargs("LATE=%d", late_pct)) late_pct = 0;
    if (!$value$plusargs("REBUSY=%d", rebusy_pct)) rebusy_pct = 0;
    late_issues = 0;
    rebusy_clears = 0;
    watchdog = 3000000;
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    idle_abort = 1'b0;
    job_request = 1'b0;
    sc_fault = FaultNone;
    pause_count = 0;
    qry_valid_prev = 1'b0;
    walk_valid_prev = 1'b0;
    job_active_prev = 1'b0;
    cpl_done_prev = 1'b0;
    desc_error_injected = 1'b0;
    rd_until = 0;
    for (int p = 0; p < WrPorts; p++) wr_until[p] = 0;
    idle_until = 0;
    ing_done_at = 0;
    bld_done_at = 0;
    out_busy_until = 0;
    cpl_pending = 1'b0;
    topk_busy = 1'b0;
    ctr_active = 1'b0;
    build_open = 1'b0;
    walk_latency_max = 0;
    query_latency_max = 0;
    for (int u = 0; u < 4; u++) clear_count[u] = 0;
    for (int t = 0; t < Queries; t++) begin
      tag_events[t] = 0;
      tag_live[t]   = 1'b0;
    end
    bld_start_found = 1'b0;
    bld_start = '0;
    bld_status = StatusOk;
    ing_admitted = '0;
    ing_crop = '0;
    ing_nan = '0;
    ctr = '0;
    sample = '0;
    qdone = '0;
    retire_tag = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    if (busy || job_active || !job_ready) fail("not idle after reset");

    // an abort while idle has no effect
    idle_abort = 1'b1;
    repeat (4) @(posedge clk);
    if (busy || discard) fail("abort while idle had an effect");

    for (int n = 0; n < jobs; n++) begin
      run_job(n);
    end

    $display(
        "seq latency: walk %0d cycles after the last page event, query %0d cycles after the sample",
        walk_latency_max, query_latency_max);
    if (walk_latency_max > 2) fail("walk request too late");
    if (query_latency_max > 1) fail("next query too late");
    if (late_pct > 0) begin
      $display("requests issued by a client in its last busy cycle of a drain: %0d", late_issues);
      if (late_issues < 5) fail("too few late requests in the drains");
    end
    if (rebusy_pct > 0) begin
      $display("drain clears with a client busy again without traffic: %0d", rebusy_clears);
      if (rebusy_clears < 5) fail("too few clients busy again at the drain clear");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
