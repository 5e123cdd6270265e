/* verilator coverage_off */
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
  int late_pct;
  int rebusy_pct;
  int serial_pct;
  int halt_pct;
  int halt_abort_pct;
  int held_abort_pct;
  int near_pct;
  int second_pct;
  int gap_max;
  int pause_max;
  int build_max;
  bit trace;
  longint watchdog;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // dut ports
  logic                 job_valid;
  logic                 job_ready;
  job_t                 job;
  logic                 abort;
  logic                 checkpoint_valid;
  logic [CountBits-1:0] checkpoint;
  logic                 resume;
  logic                 halted;
  logic                 cpl_done;
  logic                 cpl_err;
  seq_status_t          status;
  logic [CountBits-1:0] iteration;
  logic                 iteration_done;
  logic                 busy;

  logic                 bld_clear;
  logic                 bld_discard;
  logic                 bld_err_clear;
  bank_t                bld_bank;
  logic                 bld_clear_busy;
  logic                 ing_cmd_valid;
  logic                 ing_cmd_ready;
  ingest_cmd_t          ing_cmd;
  logic                 ing_done;
  logic [CountBits-1:0] ing_admitted;
  logic [CountBits-1:0] ing_crop;
  logic [CountBits-1:0] ing_nan;
  logic                 bld_cmd_valid;
  logic                 bld_cmd_ready;
  build_cmd_t           bld_cmd;
  logic                 bld_done;
  logic                 bld_fault;
  status_e              bld_status;
  logic                 bld_start_found;
  point_t               bld_start_point;
  bus_err_t             bld_bus_err;
  logic                 bld_idle;
  logic                 ing_bld_busy;
  logic                 bld_busy;

  logic                 smp_clear;
  logic                 smp_discard;
  logic                 smp_err_clear;
  bank_t                smp_bank;
  split_t               smp_split;
  logic                 cache_clear_busy;
  logic                 max_clear_busy;
  logic                 topk_clear_busy;
  logic                 rbk_cmd_valid;
  logic                 rbk_cmd_ready;
  ingest_cmd_t          rbk_cmd;
  logic                 ctr_valid;
  logic                 ctr_ready;
  point_t               ctr;
  logic                 qry_valid;
  logic                 qry_ready;
  query_t               qry;
  logic                 qdone_valid;
  qdone_t               qdone;
  logic                 retire_valid;
  tag_t                 retire_tag;
  logic                 walk_valid;
  logic                 walk_ready;
  logic                 sample_valid;
  logic                 sample_ready;
  sample_t              sample;
  logic                 fin_valid;
  logic                 fin_ready;
  tag_t                 fin_tag;
  logic                 cache_cmd_valid;
  cache_cmd_t           cache_cmd;
  logic                 cache_flush;
  logic                 cache_drop;
  logic                 cache_idle;
  logic                 out_cmd_valid;
  logic                 out_cmd_ready;
  out_cmd_t             out_cmd;
  logic                 smp_valid;
  logic                 smp_ready;
  out_sample_t          smp;
  logic                 cpl_valid;
  logic                 cpl_ready;
  cpl_t                 cpl;
  bus_err_t             cpl_buserr;
  bus_err_t             smp_bus_err;
  logic                 smp_idle;
  logic                 ing_rbk_busy;
  logic                 cache_busy;
  logic                 out_busy;
  logic                 rd_pending;
  logic [  WrPorts-1:0] wr_pending;

  logic                 bld_start;
  logic                 handoff;
  phase_e               bld_phase;
  phase_e               smp_phase;

  hfps_seq #(
      .CFG         (CFG),
      .job_t       (job_t),
      .job_ctx_t   (job_ctx_t),
      .seq_status_t(seq_status_t),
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
      .halted_i          (halted),
      .cpl_done_i        (cpl_done),
      .cpl_err_i         (cpl_err),
      .status_o          (status),
      .iteration_o       (iteration),
      .iteration_done_o  (iteration_done),
      .busy_o            (busy),
      .bld_clear_o       (bld_clear),
      .bld_discard_o     (bld_discard),
      .bld_err_clear_o   (bld_err_clear),
      .bld_bank_o        (bld_bank),
      .bld_clear_busy_i  (bld_clear_busy),
      .ing_cmd_valid_o   (ing_cmd_valid),
      .ing_cmd_ready_i   (ing_cmd_ready),
      .ing_cmd_o         (ing_cmd),
      .ing_done_i        (ing_done),
      .ing_admitted_i    (ing_admitted),
      .ing_crop_i        (ing_crop),
      .ing_nan_i         (ing_nan),
      .bld_cmd_valid_o   (bld_cmd_valid),
      .bld_cmd_ready_i   (bld_cmd_ready),
      .bld_cmd_o         (bld_cmd),
      .bld_done_i        (bld_done),
      .bld_fault_i       (bld_fault),
      .bld_status_i      (bld_status),
      .bld_start_found_i (bld_start_found),
      .bld_start_i       (bld_start_point),
      .bld_bus_err_i     (bld_bus_err),
      .bld_idle_i        (bld_idle),
      .ing_bld_busy_i    (ing_bld_busy),
      .bld_busy_i        (bld_busy),
      .smp_clear_o       (smp_clear),
      .smp_discard_o     (smp_discard),
      .smp_err_clear_o   (smp_err_clear),
      .smp_bank_o        (smp_bank),
      .smp_split_o       (smp_split),
      .cache_clear_busy_i(cache_clear_busy),
      .max_clear_busy_i  (max_clear_busy),
      .topk_clear_busy_i (topk_clear_busy),
      .rbk_cmd_valid_o   (rbk_cmd_valid),
      .rbk_cmd_ready_i   (rbk_cmd_ready),
      .rbk_cmd_o         (rbk_cmd),
      .ctr_valid_i       (ctr_valid),
      .ctr_ready_o       (ctr_ready),
      .ctr_i             (ctr),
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
      .cpl_buserr_o      (cpl_buserr),
      .smp_bus_err_i     (smp_bus_err),
      .smp_idle_i        (smp_idle),
      .ing_rbk_busy_i    (ing_rbk_busy),
      .cache_busy_i      (cache_busy),
      .out_busy_i        (out_busy),
      .rd_pending_i      (rd_pending),
      .wr_pending_i      (wr_pending),
      .bld_start_o       (bld_start),
      .handoff_o         (handoff),
      .bld_phase_o       (bld_phase),
      .smp_phase_o       (smp_phase)
  );

  function automatic void fail(string msg);
    $error("%0d: %s", cycle, msg);
    errors++;
  endfunction

  function automatic bit chance(int pct);
    return ($urandom_range(99) < pct);
  endfunction

  function automatic int unsigned mix(int unsigned h);
    h = h ^ (h >> 16);
    h = h * 32'h7feb_352d;
    h = h ^ (h >> 15);
    h = h * 32'h846c_a68b;
    h = h ^ (h >> 16);
    return h;
  endfunction

  // fault kinds
  localparam int FaultNone = 0;
  localparam int FaultBus = 1;
  localparam int FaultBuild = 2;
  localparam int FaultAbort = 3;
  localparam int FaultCommitAbort = 4;

  localparam int SlotBuild = 0;
  localparam int SlotSample = 1;
  localparam int SlotBuilt = 2;
  localparam int SlotHeld = 3;

  // aborts planned around a record write error
  localparam int AbortNone = 0;
  localparam int AbortDrain = 1;
  localparam int AbortDrainClear = 2;
  localparam int AbortHold = 3;
  localparam longint Never = 64'h7fff_ffff_ffff;

  // first offers of the next job around a failing record response, in cycles after it
  localparam int NearFirst = -6;
  localparam int NearLast = 2;
  localparam int NearSpan = NearLast - NearFirst + 1;

  // one job from its descriptor to its record
  class seq_job;
    int         id;
    job_t       desc;
    int         m;
    int         admitted;
    int         crop;
    int         nan;
    bit         start_found;
    bit         few;
    longint     few_at;
    coord_t     start_pos;
    int unsigned seed;
    bit         error_job;
    bit         serial;

    // fault plan
    int         fault;
    int         fault_slot;
    phase_e     fault_phase;
    int         fault_delay;
    bit         fault_paused;
    int         commit_offset;
    bit         second;
    int         second_delay;
    bit         ckpt;
    int         ckpt_iter;

    // causes in the order they reached the dut
    status_e    cause_status  [$];
    longint     cause_cycle   [$];
    bit         cause_maybe   [$];
    int         cause_slot    [$];
    bus_err_t   bld_err;
    bus_err_t   smp_err;
    longint     smp_err_cycle;
    bit         halt_drain_expected;
    bit         halt_drain_banned;
    bit         halt_drained;

    // build slot
    longint     take_cycle;
    longint     start_cycle;
    longint     restart_cycle;
    bit         started;
    bit         waiting;
    int         starts;
    bank_t      bank;
    bit         banked;
    bit         bld_clear_seen;
    bit         bld_cmd_taken;
    bit         ing_cmd_taken;
    bit         ing_done_sent;
    longint     ing_done_cycle;
    bit         bld_done_sent;
    bit         bld_drained;
    bit         bld_discard_seen;
    bit         bld_injected;
    bit         fence_wait;
    longint     halt_deadline;
    bit         held;
    longint     halt_stop_cycle;
    int         halt_abort;
    int         halt_abort_delay;
    longint     quiet_at;
    bit         near;
    longint     offer_cycle;
    longint     near_resp_cycle;
    bit         near_aborted;

    // sample slot
    bit         in_smp;
    longint     handoff_cycle;
    bit         smp_clear_seen;
    bit         smp_drained;
    bit         smp_discard_seen;
    bit         smp_injected;
    bit         cache_cmd_seen;
    bit         out_cmd_seen;
    bit         group_cmd_seen;
    bit         flush_seen;
    bit         drop_seen;
    bit         paused_seen;
    int         pauses;
    int         queries_seen;
    int         smp_seen;
    int         fins_seen;
    int         iterations_seen;
    int         out_expected;
    int         out_received;
    int         rows_done;
    int         smp_phase_rank;
    bit         drain_phase_seen;

    // record
    int         records;
    cpl_t       record;
    longint     cpl_valid_cycle;
    bus_err_t   buserr_seen;
    bit         done;

    function new(int id);
      this.id = id;
    endfunction

    function sample_t sample_at(int i);
      sample_t s;
      int unsigned h;
      if (i == 0) return '{key: '{dval: DistInit, nindex: ~desc.start}, pos: start_pos, page: '0};
      h = mix(seed ^ (32'(i) * 32'h9e37_79b9));
      s.key.dval = mix(h + 1);
      s.key.nindex = IdxBits'(mix(h + 2));
      s.pos.x = XBits'(mix(h + 3));
      s.pos.y = YBits'(mix(h + 4));
      s.pos.z = ZBits'(mix(h + 5));
      s.page = page_t'(mix(h + 6));
      return s;
    endfunction

    function void add_cause(status_e st, longint at, bit maybe, int slot);
      cause_status.push_back(st);
      cause_cycle.push_back(at);
      cause_maybe.push_back(maybe);
      cause_slot.push_back(slot);
    endfunction

    // a cause counts when the dut saw it before the commit of the record
    function bit effective(int i);
      return (cpl_valid_cycle == 0) || (cause_cycle[i] < cpl_valid_cycle - 3);
    endfunction

    function int first_cause();
      for (int i = 0; i < cause_status.size(); i++) begin
        if (effective(i)) return i;
      end
      return -1;
    endfunction

    // causes that come close together, or may not apply, leave the status open
    function void allowed(ref status_e list[$]);
      list.delete();
      if (error_job) begin
        list.push_back(status_e'(desc.status));
        return;
      end
      for (int i = 0; i < cause_status.size(); i++) begin
        if (!effective(i)) continue;
        list.push_back(cause_status[i]);
        if (!cause_maybe[i]) begin
          for (int j = i + 1; j < cause_status.size(); j++) begin
            if (effective(j) && cause_cycle[j] - cause_cycle[i] <= 2) list.push_back(cause_status[j]);
          end
          return;
        end
      end
      list.push_back((crop != 0 || nan != 0) ? StatusOkDrops : StatusOk);
    endfunction

    // the first cause decides the slot that must drain, unless its time or slot is open
    function int drain_slot();
      int i = first_cause();
      if (i < 0 || cause_maybe[i] || cause_status[i] == StatusFewPoints) return -1;
      for (int j = i + 1; j < cause_status.size(); j++) begin
        if (effective(j) && cause_cycle[j] - cause_cycle[i] <= 2) return -1;
      end
      return (cause_slot[i] == SlotBuilt || cause_slot[i] == SlotHeld) ? -1 : cause_slot[i];
    endfunction

    function bit has_cause();
      return cause_status.size() != 0;
    endfunction

    // a job that failed well before its handoff goes straight to its record
    function bit failed_before(longint at);
      foreach (cause_cycle[i]) begin
        if (!cause_maybe[i] && cause_cycle[i] < at - 3) return 1'b1;
      end
      return 1'b0;
    endfunction
  endclass

  seq_job all_jobs     [$];
  seq_job bld_job;
  seq_job smp_job;
  seq_job offered;
  seq_job last_built;
  seq_job wait_for     [$];
  int     created;
  int     recorded;
  longint last_record_cycle;

  // statistics checked at the end
  int     overlaps;
  int     build_waits;
  int     serial_waits;
  int     bld_faults_during_smp;
  int     smp_faults_during_bld;
  int     both_aborted;
  int     held_aborts;
  int     second_causes;
  int     halt_restarts;
  int     halt_waits;
  int     held_takes;
  int     held_restarts;
  int     restart_aborts;
  int     drain_aborts;
  int     hold_aborts;
  int     builds_while_paused;
  int     late_issues;
  int     rebusy_clears;
  int     walk_latency_max;
  int     query_latency_max;

  // job port and register block
  bit     offer_hold;
  longint offer_at;
  longint halt_until;
  bit     halt_next;
  bit     idle_abort;
  bit     take_error_abort;
  longint restart_abort_at;
  int     halt_abort_turn;
  bit     near_offer;
  bit     near_armed;
  longint near_resp;
  longint near_abort_at;
  int     near_turn;
  int     near_cases [NearSpan];
  int     near_errors;

  // build slot models
  int     bld_clear_count;
  longint ing_done_at;
  longint bld_done_at;
  bit     build_open;
  longint bld_rd_until;
  longint bld_wr_until;
  longint bld_client_until [2];
  bit     bld_client_late  [2];
  bit     bld_quiet;
  bus_err_t bld_cap;

  // sample slot models
  int     smp_clear_count  [3];
  longint smp_rd_until;
  longint cache_wr_until;
  longint out_wr_until;
  longint smp_client_until [3];
  bit     smp_client_late  [3];
  bit     smp_quiet;
  bus_err_t smp_cap;
  bit     ctr_active;
  int     ctr_sent;
  longint ctr_next_at;
  longint sample_at;
  bit     sample_armed;
  int     sample_next;
  longint idle_until;
  bit     resume_pending;
  longint resume_at;
  bit     qry_valid_prev;
  bit     walk_valid_prev;
  longint last_sample_take;

  typedef struct {
    longint at;
    tag_t tag;
    logic [PageBits:0] pages;
  } event_t;

  event_t retire_events  [$];
  event_t qdone_events   [$];
  int     tag_events     [Queries];
  bit     tag_live       [Queries];
  longint tag_last_event [Queries];
  tag_t   query_tags     [$];
  int     cur_query_tag;

  bit     out_open;
  longint out_busy_until;
  bit     topk_busy;
  longint topk_until;
  tag_t   topk_tag;
  longint cpl_done_at;
  bit     cpl_pending;
  bit     cpl_err_next;
  bus_err_t buserr_at_cpl;

  // slot occupancy seen by the status checks
  longint bld_empty_since;
  longint smp_empty_since;
  bank_t  smp_bank_held;
  bank_t  bld_bank_held;
  bit     paused_prev;

  assign cpl_ready = !out_open && (cycle >= out_busy_until) && !smp_discard;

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

  function automatic dist_t edge_radius_sq(logic [1:0] pick);
    case (pick)
      0: return '0;
      1: return MaxSqDist;
      2: return MaxSqDist + 1'b1;
      default: return '1;
    endcase
  endfunction

  function automatic dist_t expected_group_bound(job_t d);
    if (d.mode == ModeKnn) return DistInit;
    return ((d.radius_sq > MaxSqDist) ? MaxSqDist : d.radius_sq) + 1;
  endfunction

  function automatic int smp_wr_pending_bits();
    return int'(wr_pending[WrPortCache]) + int'(wr_pending[WrPortOut]);
  endfunction

  // descriptor and scenario of a new job
  function automatic seq_job new_job(int n, bit plain);
    seq_job j = new(n);
    j.desc = '0;
    j.desc.mode = chance(group_pct) ? mode_e'($urandom_range(2, 1)) : ModeFps;
    j.desc.format = fmt_e'($urandom_range(1));
    j.desc.split = '{sx: 4'd7, sy: 4'd7, sz: 4'd3};
    j.desc.scale = 8'($urandom_range(255));
    j.m = chance(15) ? 1 : (chance(15) ? 2 : $urandom_range(m_max, 1));
    j.desc.n = CountBits'(j.m + $urandom_range(50));
    j.desc.m = CountBits'(j.m);
    j.desc.start = IdxBits'($urandom_range(int'(j.desc.n) - 1));
    j.desc.k = KBits'($urandom_range(64, 1));
    // the edge is picked from K to leave the random sequence of the other fields as it was
    j.desc.radius_sq = chance(20) ? edge_radius_sq(j.desc.k[1:0]) : $urandom();
    j.desc.ox = -16'($urandom_range(32768));
    j.desc.oy = -16'($urandom_range(32768));
    j.desc.oz = 16'($urandom_range(63488) - 32768);
    j.desc.tag = $urandom();
    j.desc.input_addr = AddrBits'({$urandom(), 8'h00});
    j.desc.page_coord_addr = AddrBits'({$urandom(), 12'h000});
    j.desc.page_dist_addr = AddrBits'({$urandom(), 12'h000});
    j.desc.sample_addr = AddrBits'({$urandom(), 8'h00});
    j.desc.coord_out_addr = AddrBits'({$urandom(), 8'h00});
    j.desc.group_addr = AddrBits'({$urandom(), 8'h00});
    j.error_job = !plain && chance(error_job_pct);
    if (j.error_job) begin
      j.desc.status = chance(50) ? 8'(StatusDescError) : 8'(StatusBusError);
      if (j.desc.status == StatusBusError) begin
        j.desc.tag = '0;
        j.desc.page_dist_addr = '0;
      end
    end

    j.crop = chance(30) ? $urandom_range(9, 1) : 0;
    j.nan = chance(20) ? $urandom_range(9, 1) : 0;
    j.admitted = int'(j.desc.n) - j.crop - j.nan;
    if (j.admitted < j.m) j.admitted = j.m;
    j.start_found = 1'b1;
    j.few = chance(few_pct);
    if (j.few) begin
      if (chance(50)) j.start_found = 1'b0;
      else j.admitted = j.m - 1;
    end
    j.start_pos = '{x: XBits'($urandom()), y: YBits'($urandom()), z: ZBits'($urandom())};
    j.seed = $urandom();
    j.ckpt = chance(ckpt_pct) && j.m > 1;
    j.ckpt_iter = j.ckpt ? $urandom_range(j.m - 1, 1) : 0;

    j.fault = FaultNone;
    j.fault_slot = SlotBuild;
    j.fault_phase = PhaseIdle;
    if (!plain && chance(fatal_pct)) begin
      if (chance(50)) begin
        automatic phase_e phases[2] = '{PhaseClear, PhaseBuild};
        j.fault_slot = SlotBuild;
        j.fault = $urandom_range(FaultAbort, FaultBus);
        j.fault_phase = phases[$urandom_range(1)];
        // no build traffic is out during the clear, so only an abort can come then
        if (j.fault_phase == PhaseClear && j.fault != FaultAbort) j.fault_phase = PhaseBuild;
      end else begin
        automatic phase_e phases[4] = '{PhaseBuild, PhaseSample, PhaseGroup, PhaseFinish};
        j.fault_slot = SlotSample;
        j.fault = chance(50) ? FaultBus : FaultAbort;
        j.fault_phase = phases[$urandom_range(3)];
      end
      j.fault_delay = chance(50) ? 0 : $urandom_range(60);
    end else if (!plain && chance(commit_abort_pct)) begin
      j.fault = FaultCommitAbort;
      j.fault_slot = SlotSample;
      j.commit_offset = $urandom_range(5);
    end
    j.fault_paused = 1'b0;
    if (j.ckpt && !plain && chance(pause_fault_pct)) begin
      j.fault = chance(50) ? FaultAbort : FaultBus;
      j.fault_slot = SlotSample;
      j.fault_paused = 1'b1;
      j.fault_delay = $urandom_range(10);
    end
    j.second = (j.fault != FaultNone) && chance(second_pct);
    j.second_delay = $urandom_range(20, 3);
    j.smp_err = '0;
    j.bld_err = '0;
    return j;
  endfunction

  // serial in the wanted share of the jobs offered while the sample slot is busy
  function automatic void offer_job();
    seq_job j = new_job(created, near_offer);
    created++;
    j.serial = status.smp_busy && !j.error_job && !near_offer && chance(serial_pct);
    j.desc.serial = j.serial;
    j.near = near_offer;
    j.offer_cycle = cycle + 1;
    if (near_offer && near_resp != 0) j.near_resp_cycle = near_resp;
    near_offer = 1'b0;
    all_jobs.push_back(j);
    offered = j;
  endfunction

  // an abort reaches every job that has started, with an open window around the start
  function automatic void apply_abort(longint at);
    if (bld_job != null && !bld_job.error_job) begin
      if (bld_job.started) begin
        automatic longint lag = at + 1 - bld_job.start_cycle;
        if (lag >= 0) begin
          bld_job.add_cause(StatusAborted, at, lag < 2,
                            bld_job.held ? SlotHeld : (bld_job.bld_done_sent ? SlotBuilt : SlotBuild));
        end
      end
    end
    if (smp_job != null && !smp_job.error_job && smp_job.cpl_valid_cycle == 0) begin
      smp_job.add_cause(StatusAborted, at, 1'b0, SlotSample);
    end
    if (bld_job != null && bld_job.waiting) held_aborts++;
    if (bld_job != null && smp_job != null && bld_job.started && !bld_job.error_job
        && !smp_job.error_job && smp_job.cpl_valid_cycle == 0) begin
      both_aborted++;
    end
  endfunction

  // aborts timed against a failing record response: a job taken with it, an abort with it, and
  // aborts in the drain, at the drain clear and in the wait for the restart that follow it
  function automatic void plan_halt_abort();
    if (bld_job == null && offered == null && created < jobs && near_pct > 0 && chance(near_pct)) begin
      // the next job is offered from 6 cycles before the failing response to 2 after it, in turn
      near_turn = (near_turn + 1) % NearSpan;
      cpl_done_at = cycle + $urandom_range(30, 8);
      offer_at = cpl_done_at + NearFirst + near_turn;
      near_offer = 1'b1;
      near_armed = 1'b1;
      near_resp = 0;
      if (trace) $display("%0d: next job offered %0d cycles from the response", cycle, NearFirst + near_turn);
    end else if (bld_job == null && offered == null && created < jobs) begin
      offer_at = cpl_done_at;
      take_error_abort = chance(held_abort_pct);
    end else if (bld_job != null && bld_job.started && !bld_job.error_job && !bld_job.has_cause()
                 && !bld_job.bld_done_sent && bld_job.halt_abort == AbortNone) begin
      halt_abort_turn = (halt_abort_turn + 1) % 4;
      case (halt_abort_turn)
        0: begin
          restart_abort_at = cpl_done_at;
        end
        1: begin
          bld_job.halt_abort = AbortDrain;
          bld_job.halt_abort_delay = $urandom_range(8);
        end
        2: begin
          // the drain clear comes two cycles after the first quiet cycle driven in the drain
          bld_job.halt_abort = AbortDrainClear;
          bld_job.halt_abort_delay = chance(50) ? 2 : $urandom_range(3, 1);
        end
        default: begin
          bld_job.halt_abort = AbortHold;
          bld_job.halt_abort_delay = $urandom_range(80, 5);
        end
      endcase
      if (trace) $display("%0d: job %0d: abort %0d planned at the response", cycle, bld_job.id, bld_job.halt_abort);
    end
  endfunction

  function automatic void bound_bld(longint now);
    longint limit = now + $urandom_range(60, 1);
    if (bld_rd_until > limit) bld_rd_until = limit;
    if (bld_wr_until > limit) bld_wr_until = now + $urandom_range(60, 1);
    build_open = 1'b0;
    ing_done_at = 0;
    bld_done_at = 0;
  endfunction

  function automatic void bound_smp(longint now);
    longint limit = now + $urandom_range(60, 1);
    if (smp_rd_until > limit) smp_rd_until = limit;
    if (cache_wr_until > limit) cache_wr_until = now + $urandom_range(60, 1);
    if (out_wr_until > limit) out_wr_until = now + $urandom_range(60, 1);
  endfunction

  function automatic void reset_smp_model();
    retire_events.delete();
    qdone_events.delete();
    for (int t = 0; t < Queries; t++) begin
      tag_events[t] = 0;
      tag_live[t]   = 1'b0;
    end
    query_tags.delete();
    ctr_active = 1'b0;
    sample_armed = 1'b0;
    topk_busy = 1'b0;
    out_open = 1'b0;
    sample_next = 1;
    last_sample_take = 0;
  endfunction

  // final checks of a job, once its record has its response
  function automatic void check_record(seq_job j);
    status_e ok[$];
    string   text;
    bit      match;
    int      slot;
    longint  measured;
    cpl_t    r = j.record;

    j.allowed(ok);
    match = 1'b0;
    text  = "";
    foreach (ok[i]) begin
      match |= (r.status == 8'(ok[i]));
      text = {text, $sformatf(" %0d", ok[i])};
    end
    if (j.records != 1) fail($sformatf("job %0d: %0d completion records", j.id, j.records));
    if (!match) fail($sformatf("job %0d: status %0d, expected one of%s", j.id, r.status, text));
    if (r.tag != j.desc.tag) fail($sformatf("job %0d: record tag %h, expected %h", j.id, r.tag, j.desc.tag));

    // drains belong to the slot of the first cause
    slot = j.error_job ? -1 : j.drain_slot();
    if (slot == SlotBuild && !j.bld_drained) fail($sformatf("job %0d: no build-slot drain", j.id));
    if (slot == SlotSample && !j.smp_drained) fail($sformatf("job %0d: no sample-slot drain", j.id));
    if (slot == SlotBuild && j.smp_drained) fail($sformatf("job %0d: sample-slot drain after a build fault", j.id));
    if (j.smp_drained && !j.smp_discard_seen) fail($sformatf("job %0d: drain clear without discard", j.id));
    if (!j.has_cause() && !j.halt_drained && (j.bld_drained || j.smp_drained))
      fail($sformatf("job %0d: drained without a cause", j.id));

    // bus error reported for the job
    if (r.status == StatusBusError && !j.error_job) begin
      if (!j.buserr_seen.valid) begin
        fail($sformatf("job %0d: bus error status without cpl_buserr", j.id));
      end else begin
        if (r.client != j.buserr_seen.client) fail($sformatf("job %0d: record client", j.id));
        if (r.err_addr != j.buserr_seen.addr[31:0]) fail($sformatf("job %0d: record word 7", j.id));
      end
    end else if (r.status != StatusBusError) begin
      if (r.client != '0) fail($sformatf("job %0d: client set without a bus error", j.id));
      if (r.err_addr != '0) fail($sformatf("job %0d: word 7 set without a bus error", j.id));
    end else if (r.err_addr != '0) begin
      fail($sformatf("job %0d: word 7 of a fetch error record", j.id));
    end
    if (!j.error_job) begin
      if (j.buserr_seen.valid) begin
        automatic bus_err_t want = j.bld_err.valid ? j.bld_err : j.smp_err;
        if (!want.valid) fail($sformatf("job %0d: cpl_buserr without an error of the job", j.id));
        else if (j.buserr_seen != want)
          fail($sformatf("job %0d: cpl_buserr %p, expected %p", j.id, j.buserr_seen, want));
      end else if (j.bld_err.valid || (j.smp_err.valid && j.smp_err_cycle < j.cpl_valid_cycle - 3)) begin
        fail($sformatf("job %0d: bus error of the job missing from cpl_buserr", j.id));
      end
    end

    // counts, samples and cycles
    if ((r.status == StatusOk || r.status == StatusOkDrops) != (r.samples == 32'(j.m)))
      fail($sformatf("job %0d: record samples", j.id));
    if (r.status != StatusOk && r.status != StatusOkDrops && r.samples != 0)
      fail($sformatf("job %0d: samples of a failed job", j.id));
    // the end of the input counts only if it came before the first cause and before a halt stopped the build
    if (!j.error_job && j.ing_done_sent
        && ((j.has_cause() && j.cause_cycle[0] <= j.ing_done_cycle)
            || (j.halt_stop_cycle != 0 && j.halt_stop_cycle <= j.ing_done_cycle))
        && r.admitted == 0 && r.crop_drops == 0 && r.nan_drops == 0) begin
    end else if (!j.error_job && j.ing_done_sent) begin
      if (r.admitted != 32'(j.admitted) || r.crop_drops != 32'(j.crop) || r.nan_drops != 32'(j.nan))
        fail($sformatf("job %0d: record counts %0d %0d %0d, ingest reported %0d %0d %0d", j.id, r.admitted,
                       r.crop_drops, r.nan_drops, j.admitted, j.crop, j.nan));
    end else if (r.admitted != 0 || r.crop_drops != 0 || r.nan_drops != 0) begin
      fail($sformatf("job %0d: counts %0d %0d %0d of a job whose input was not read", j.id, r.admitted,
                     r.crop_drops, r.nan_drops));
    end
    if (j.error_job) begin
      if (j.bld_clear_seen || j.bld_cmd_taken || j.ing_cmd_taken || j.smp_clear_seen
          || j.out_cmd_seen || j.cache_cmd_seen || j.queries_seen != 0)
        fail($sformatf("job %0d: error job did work", j.id));
      if (r.cycles > 8) fail($sformatf("job %0d: error job record cycles %0d", j.id, r.cycles));
    end else begin
      automatic bit fits = 1'b0;
      measured = j.cpl_valid_cycle - j.start_cycle;
      fits = r.cycles <= 32'(measured) && r.cycles + 4 >= 32'(measured);
      if (j.restart_cycle != 0) begin
        measured = j.cpl_valid_cycle - j.restart_cycle;
        fits |= r.cycles <= 32'(measured) && r.cycles + 4 >= 32'(measured);
      end
      if (!fits) fail($sformatf("job %0d: record cycles %0d, measured %0d", j.id, r.cycles, measured));
    end
    if (r.status == StatusOk || r.status == StatusOkDrops) begin
      if (j.smp_seen != j.m) fail($sformatf("job %0d: %0d samples written of %0d", j.id, j.smp_seen, j.m));
      if (j.iterations_seen != j.m - 1) fail($sformatf("job %0d: iteration count", j.id));
      if (!j.drop_seen) fail($sformatf("job %0d: no drop", j.id));
      if (j.ckpt && j.pauses == 0) fail($sformatf("job %0d: checkpoint never paused", j.id));
      if (j.desc.mode != ModeFps && j.fins_seen != j.m)
        fail($sformatf("job %0d: %0d fins of %0d", j.id, j.fins_seen, j.m));
      if (j.desc.mode != ModeFps && j.queries_seen != 2 * j.m - 1)
        fail($sformatf("job %0d: group query count", j.id));
    end
    // a near job aborted in the halt counts from its take, whether it was taken before the
    // failing response, with it or after the resume
    if (j.near) begin
      automatic longint offset = j.offer_cycle - j.near_resp_cycle;
      automatic longint since_take = j.cpl_valid_cycle - j.take_cycle;
      if (j.near_resp_cycle == 0 || offset < NearFirst || offset > NearLast) begin
        fail($sformatf("job %0d: near job offered %0d cycles from the failing response", j.id, offset));
      end else begin
        if (offset <= 0 && j.take_cycle != j.offer_cycle)
          fail($sformatf("job %0d: near job offered in cycle %0d, taken in %0d", j.id, j.offer_cycle, j.take_cycle));
        if (offset > 0 && j.take_cycle <= j.near_resp_cycle)
          fail($sformatf("job %0d: near job taken before the failing response", j.id));
        if (j.near_aborted) begin
          if (offset <= 0 && r.status != StatusAborted)
            fail($sformatf("job %0d: offered %0d cycles from the failing response and aborted in the halt, status %0d",
                           j.id, offset, r.status));
          if (r.cycles > 32'(since_take) || r.cycles + 4 < 32'(since_take))
            fail($sformatf("job %0d: offered %0d cycles from the failing response, record cycles %0d, %0d since the take",
                           j.id, offset, r.cycles, since_take));
          near_cases[offset - NearFirst]++;
        end
      end
    end
    if (j.halt_drained && !j.has_cause() && j.starts < 2)
      fail($sformatf("job %0d: no restart after the halt drain", j.id));
    if (j.halt_drain_expected && !j.halt_drained) fail($sformatf("job %0d: building job not drained on the halt", j.id));
    if (j.halt_drain_banned && j.halt_drained) fail($sformatf("job %0d: built job drained on the halt", j.id));
    $display("job %0d: mode %0d m %0d serial %0d fault %0d slot %0d phase %0d%s ckpt %0d bank %0d status %0d cycles %0d",
             j.id, j.desc.mode, j.m, j.serial, j.has_cause() ? j.fault : 0, j.fault_slot,
             j.fault_phase, j.fault_paused ? " paused" : "", j.ckpt_iter, j.bank, r.status, r.cycles);
  endfunction

  // environment: every responder in one block so that the order of updates is fixed
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog || (rst_n && cycle - last_record_cycle > 200000)) begin
      $error("watchdog expired at cycle %0d, %0d records of %0d jobs", cycle, recorded, jobs);
      $display("TEST FAILED");
      $finish;
    end
    if (!rst_n) begin
      job_valid <= 1'b0;
      job <= '0;
      checkpoint_valid <= 1'b0;
      checkpoint <= '0;
      halted <= 1'b0;
      cpl_done <= 1'b0;
      cpl_err <= 1'b0;
      bld_clear_busy <= 1'b0;
      ing_cmd_ready <= 1'b0;
      ing_done <= 1'b0;
      bld_cmd_ready <= 1'b0;
      bld_done <= 1'b0;
      bld_fault <= 1'b0;
      bld_bus_err <= '0;
      bld_idle <= 1'b1;
      ing_bld_busy <= 1'b0;
      bld_busy <= 1'b0;
      cache_clear_busy <= 1'b0;
      max_clear_busy <= 1'b0;
      topk_clear_busy <= 1'b0;
      rbk_cmd_ready <= 1'b0;
      ctr_valid <= 1'b0;
      qry_ready <= 1'b0;
      qdone_valid <= 1'b0;
      retire_valid <= 1'b0;
      walk_ready <= 1'b0;
      sample_valid <= 1'b0;
      fin_ready <= 1'b1;
      cache_idle <= 1'b1;
      out_cmd_ready <= 1'b0;
      smp_ready <= 1'b0;
      smp_bus_err <= '0;
      smp_idle <= 1'b1;
      ing_rbk_busy <= 1'b0;
      cache_busy <= 1'b0;
      out_busy <= 1'b0;
      rd_pending <= 1'b0;
      wr_pending <= '0;
      resume <= 1'b0;
      last_record_cycle <= 0;
    end else begin
      automatic longint now = cycle;
      automatic event_t ev;

      // handoff: the sample slot must be empty, the queue running and the build fenced
      if (handoff) begin
        if (bld_job == null) begin
          fail("handoff with an empty build slot");
        end else begin
          automatic seq_job j = bld_job;
          if (smp_job != null) fail($sformatf("job %0d: handoff while job %0d holds the sample slot", j.id, smp_job.id));
          if (halted) fail($sformatf("job %0d: handoff while the queue is halted", j.id));
          if (j.waiting) fail($sformatf("job %0d: handoff of a job that never started", j.id));
          if (!j.error_job && !j.has_cause()) begin
            if (!j.bld_done_sent) fail($sformatf("job %0d: handoff before the build finished", j.id));
            if (wr_pending[WrPortBuild] || now < bld_wr_until)
              fail($sformatf("job %0d: handoff before the build writes were answered", j.id));
          end
          if (bld_discard) fail($sformatf("job %0d: handoff during a build-slot drain", j.id));
          j.in_smp = 1'b1;
          j.handoff_cycle = now;
          smp_job = j;
          bld_job = null;
          bld_empty_since = now;
          reset_smp_model();
        end
      end

      // record response
      cpl_done <= 1'b0;
      cpl_err <= 1'b0;
      if (cpl_done) begin
        automatic seq_job j = smp_job;
        if (j == null) begin
          fail("record response without a job in the sample slot");
        end else begin
          check_record(j);
          j.done = 1'b1;
          recorded++;
          last_record_cycle <= now;
          smp_job = null;
          smp_empty_since = now;
        end
        if (cpl_err) halt_next = 1'b1;

        // a near job not yet at the port or still waiting there is aborted later in the halt
        if (cpl_err && near_armed) begin
          near_armed = 1'b0;
          near_resp = now;
          if (bld_job != null && bld_job.near) bld_job.near_resp_cycle = now;
          else if (!(job_valid && job_ready)) near_abort_at = now + $urandom_range(40, 2);
        end

        // a job held by the region rule starts after this response, unless the queue halts
        if (bld_job != null && bld_job.waiting) begin
          if (cpl_err) begin
            halt_waits++;
          end else begin
            bld_job.waiting = 1'b0;
            bld_job.started = 1'b1;
            bld_job.start_cycle = now + 1;
          end
        end

        // a building job is drained on a record error, a built one waits
        if (cpl_err && bld_job != null && bld_job.started && !bld_job.error_job && !bld_job.has_cause()) begin
          bld_job.halt_stop_cycle = now;
          if (!bld_job.bld_done_sent || bld_wr_until > now + 3) begin
            bld_job.halt_drain_expected = 1'b1;
            bld_job.halt_deadline = now + 6;
          end else if (bld_wr_until + 3 < now) begin
            bld_job.halt_drain_banned = 1'b1;
            halt_waits++;
          end
        end
      end
      if (cpl_pending && now >= cpl_done_at) begin
        cpl_pending = 1'b0;
        cpl_done <= 1'b1;
        cpl_err <= cpl_err_next;
        if (cpl_err_next && !smp_cap.valid) begin
          smp_cap.valid = 1'b1;
          smp_cap.client = ClientOut;
          smp_cap.resp = RespSlvErr;
          smp_cap.addr = AddrBits'({$urandom(), 5'h0});
        end
      end

      // halt: raised by the register block after a failed record, lowered by the host later
      if (halt_next && halted) halt_next = 1'b0;
      if (cpl_done && cpl_err) begin
        halted <= 1'b1;
        halt_until = now + $urandom_range(400, 2);
        // a planned abort in the wait for the restart needs a halt longer than the drain
        if (bld_job != null && bld_job.halt_abort == AbortHold) halt_until = now + $urandom_range(400, 150);
        if (near_resp == now) halt_until = now + $urandom_range(400, 150);
      end else if (halted && now >= halt_until && !halt_next) begin
        halted <= 1'b0;
        if (bld_job != null && bld_job.waiting && smp_job == null) begin
          bld_job.waiting = 1'b0;
          bld_job.started = 1'b1;
          bld_job.start_cycle = now + 1;
        end
      end
      // the start pulse of a job taken with the failing response comes after the halt rises
      if (halted && bld_start && !(bld_job != null && now == bld_job.take_cycle + 1))
        fail("build started while the queue is halted");

      // job port: a descriptor is fetched only while the build slot is empty
      if (job_valid && job_ready) begin
        if (bld_job != null) fail("job taken while the build slot holds a job");
        bld_job = offered;
        offered = null;
        bld_job.take_cycle = now;
        if (bld_job.serial && (smp_job != null || (cpl_done && cpl_err))) begin
          bld_job.waiting = 1'b1;
          serial_waits++;
        end else begin
          bld_job.started = 1'b1;
          bld_job.start_cycle = now;
        end

        // taken with a failing record response, the job starts and is held until the queue resumes
        if (cpl_done && cpl_err && !bld_job.error_job && !bld_job.serial) begin
          bld_job.held = 1'b1;
          held_takes++;
          if (take_error_abort) begin
            bld_job.halt_abort = AbortHold;
            bld_job.halt_abort_delay = $urandom_range(30);
          end
        end
        take_error_abort = 1'b0;

        // a near job is aborted in its halt drain, or in its hold when taken with the response
        if (bld_job.near) begin
          if (near_resp == 0) begin
            bld_job.halt_abort = AbortDrain;
            bld_job.halt_abort_delay = $urandom_range(3);
          end else begin
            bld_job.near_resp_cycle = near_resp;
            if (bld_job.held) begin
              bld_job.halt_abort = AbortHold;
              bld_job.halt_abort_delay = $urandom_range(30);
            end
          end
        end
        if (smp_job != null && !bld_job.error_job) overlaps++;
        offer_hold = 1'b0;
        offer_at = now + (chance(50) ? 0 : $urandom_range(gap_max));
      end
      if (job_ready && bld_job != null && now > bld_job.take_cycle + 1)
        fail("job_ready while the build slot holds a job");
      if (offered == null && bld_job == null && !status.bld_busy && created < jobs
          && ((!halted && !halt_next) || near_offer) && now >= offer_at) begin
        offer_job();
      end
      job_valid <= (offered != null) && !(job_valid && job_ready);
      if (offered != null) job <= offered.desc;
      if (job_valid && !job_ready && job != offered.desc) fail("job changed while offered");

      // checkpoint of the job that samples next. A value for the next job is written only once
      // the sampling job is past it, so that it cannot pause the sampling job.
      if (smp_job != null && !smp_job.drop_seen && !smp_job.has_cause() && !smp_job.error_job) begin
        if (smp_job.ckpt && smp_job.iterations_seen < smp_job.ckpt_iter + 2) begin
          checkpoint_valid <= 1'b1;
          checkpoint <= CountBits'(smp_job.ckpt_iter);
        end else if (bld_job != null && bld_job.ckpt && smp_job.iterations_seen > bld_job.ckpt_iter) begin
          checkpoint_valid <= 1'b1;
          checkpoint <= CountBits'(bld_job.ckpt_iter);
        end else begin
          checkpoint_valid <= 1'b0;
        end
      end else if (bld_job != null) begin
        checkpoint_valid <= bld_job.ckpt;
        checkpoint <= CountBits'(bld_job.ckpt_iter);
      end

      if (bld_job != null && smp_job != null && bld_job.bld_done_sent && !bld_job.has_cause()
          && !bld_job.fence_wait && now > bld_wr_until + 3) begin
        bld_job.fence_wait = 1'b1;
        build_waits++;
      end

      // build slot: start, clear and drain
      if (bld_start) begin
        if (bld_job == null || !bld_job.started) begin
          fail("bld_start without a started job in the build slot");
        end else begin
          automatic seq_job j = bld_job;
          if (j.error_job) begin
          end else if (j.starts > 0) begin
            if (!j.halt_drained && !j.held) fail($sformatf("job %0d: build started again without a halt", j.id));
            if (j.held) held_restarts++;
            else halt_restarts++;
            j.held = 1'b0;
            j.halt_stop_cycle = 0;
            j.bld_err = '0;
            j.restart_cycle = now;
            j.bld_clear_seen = 1'b0;
            j.bld_cmd_taken = 1'b0;
            j.ing_cmd_taken = 1'b0;
            j.ing_done_sent = 1'b0;
            j.bld_done_sent = 1'b0;
            j.bld_discard_seen = 1'b0;
            j.bld_drained = 1'b0;
          end
          if (!j.error_job && now - j.start_cycle > 3 && j.starts == 0 && j.restart_cycle == 0)
            fail($sformatf("job %0d: bld_start %0d cycles after the start", j.id, now - j.start_cycle));
          j.starts++;
          if (smp_job != null) begin
            if (status.paused) builds_while_paused++;
          end
        end
      end
      if (bld_job != null && bld_job.started && !bld_job.error_job && bld_job.starts == 0
          && now == bld_job.start_cycle + 5)
        fail($sformatf("job %0d: no bld_start", bld_job.id));

      if (bld_clear) begin
        if (bld_job == null) begin
          fail("bld_clear with an empty build slot");
        end else if (bld_discard) begin
          automatic seq_job j = bld_job;
          automatic bit build_cause = 1'b0;
          if (!bld_quiet) fail("build-slot drain clear right after build traffic");
          if (now < bld_rd_until || now < bld_wr_until) fail("build-slot drain clear with build traffic outstanding");
          for (int c = 0; c < 2; c++) begin
            if (bld_client_until[c] > now) fail($sformatf("build-slot drain clear while client %0d is busy", c));
          end
          j.bld_drained = 1'b1;
          // too few points is decided at the fence, so a drain of a job with no other cause is the halt's
          foreach (j.cause_status[i]) begin
            if (j.cause_status[i] != StatusFewPoints) build_cause = 1'b1;
          end
          if (j.halt_drain_expected || (!build_cause && j.bld_discard_seen)) j.halt_drained = 1'b1;
        end else begin
          automatic seq_job j = bld_job;
          if (j.waiting) fail($sformatf("job %0d: bld_clear while it waits under the region rule", j.id));
          if (j.error_job) fail($sformatf("job %0d: bld_clear of an error job", j.id));
          if (j.bld_clear_seen) fail($sformatf("job %0d: second start clear in the build slot", j.id));
          if (!bld_err_clear) fail($sformatf("job %0d: build start clear without bld_err_clear", j.id));
          if (halted) fail($sformatf("job %0d: build start clear while halted", j.id));
          j.bld_clear_seen = 1'b1;
          bld_cap = '0;

          // bank: not the sample slot's, and the one after the last job's
          if (smp_job != null && smp_job.banked && bld_bank == smp_job.bank)
            fail($sformatf("job %0d: build bank %0d is held by job %0d", j.id, bld_bank, smp_job.id));
          if (!j.banked) begin
            if (last_built != null && last_built.id == j.id - 1 && bld_bank == last_built.bank)
              fail($sformatf("job %0d: build bank %0d repeats the last job's", j.id, bld_bank));
            j.bank = bld_bank;
            j.banked = 1'b1;
            last_built = j;
          end else if (bld_bank != j.bank) begin
            if (smp_job == null || smp_job.bank != bld_bank) j.bank = bld_bank;
          end
          bld_bank_held = bld_bank;
          bld_done_at = 0;
          ing_done_at = 0;
          build_open = 1'b0;
          for (int c = 0; c < 2; c++) begin
            bld_client_until[c] = 0;
            bld_client_late[c]  = 1'b0;
          end
        end
        bld_clear_count = chance(30) ? 0 : $urandom_range(40, 1);
        bld_fault <= 1'b0;
      end
      if (bld_err_clear && !bld_clear) fail("bld_err_clear without the start clear");
      bld_quiet = (now >= bld_rd_until) && (now >= bld_wr_until);
      if (bld_job != null && bld_job.few_at != 0 && now >= bld_job.few_at) begin
        bld_job.add_cause(StatusFewPoints, now, 1'b0, SlotBuild);
        bld_job.few_at = 0;
      end
      bld_clear_busy <= (bld_clear_count > 0);
      if (bld_clear_count > 0) bld_clear_count--;

      // build-slot commands wait for the start, the clear and, for a held job, the earlier record
      if ((bld_cmd_valid || ing_cmd_valid) && !bld_discard) begin
        if (bld_job == null) fail("build-slot command with an empty build slot");
        else if (bld_job.waiting) fail($sformatf("job %0d: build-slot command under the region rule", bld_job.id));
        else if (!bld_job.bld_clear_seen || bld_clear_busy) fail("build-slot command before the clear finished");
      end
      if (bld_discard && bld_job == null) fail("bld_discard with an empty build slot");
      if (bld_discard && bld_job != null && !bld_job.bld_discard_seen) begin
        automatic seq_job j = bld_job;
        automatic bit reason = j.halt_drain_expected || halted || halt_next || cpl_done;
        foreach (j.cause_cycle[i]) begin
          if (j.cause_slot[i] != SlotSample && j.cause_status[i] != StatusFewPoints) begin
            if (!reason && !j.cause_maybe[i] && j.cause_slot[i] == SlotBuild && now - j.cause_cycle[i] > 3)
              fail($sformatf("job %0d: build-slot discard %0d cycles after the cause", j.id, now - j.cause_cycle[i]));
            reason = 1'b1;
          end
        end
        if (!reason) fail($sformatf("job %0d: build-slot discard without a build-slot cause", j.id));
        j.bld_discard_seen = 1'b1;
        bound_bld(now);
        for (int c = 0; c < 2; c++) begin
          bld_client_until[c] = now + $urandom_range(late_pct > 0 ? 90 : 30, 0);
          bld_client_late[c]  = chance(late_pct);
        end
      end
      if (!bld_discard && bld_job != null && bld_job.bld_discard_seen && !bld_job.bld_drained)
        fail("bld_discard fell before the drain clear");
      if (bld_job != null && bld_job.halt_drain_expected && !bld_job.bld_discard_seen
          && now == bld_job.halt_deadline)
        fail($sformatf("job %0d: building job not discarded after the record error", bld_job.id));

      // build responder
      if (bld_job != null && bld_job.bld_cmd_taken && !bld_discard && bld_cmd_valid)
        fail($sformatf("job %0d: second build command", bld_job.id));
      if (bld_cmd_valid && bld_cmd_ready && !bld_discard && bld_job != null) begin
        automatic seq_job j = bld_job;
        if (bld_cmd.split != j.desc.split || bld_cmd.start != j.desc.start
            || bld_cmd.page_coord_addr != j.desc.page_coord_addr
            || bld_cmd.page_dist_addr != j.desc.page_dist_addr) begin
          fail($sformatf("job %0d: build command fields", j.id));
        end
        j.bld_cmd_taken = 1'b1;
        build_open = 1'b1;
        bld_wr_until = Never;
      end
      if (bld_job != null && bld_job.bld_cmd_taken && bld_bank != bld_bank_held && !bld_job.has_cause())
        fail($sformatf("job %0d: build bank changed during the build", bld_job.id));
      bld_cmd_ready <= chance(ready_pct) || bld_discard;
      bld_done <= 1'b0;
      if (bld_done_at != 0 && now >= bld_done_at) begin
        bld_done_at = 0;
        if (bld_job != null && !bld_job.bld_discard_seen) begin
          automatic seq_job j = bld_job;
          bld_done <= 1'b1;
          j.bld_done_sent = 1'b1;
          bld_start_found <= j.start_found;
          bld_start_point <= '{index: j.desc.start, pos: j.start_pos};
          if (build_open) bld_wr_until = now + $urandom_range(40);
          build_open = 1'b0;
          // too few points is decided at the build fence, once every build write is answered
          if (j.few) j.few_at = (bld_wr_until > now) ? bld_wr_until : now;
        end
      end

      // ingest, build context
      ing_done <= 1'b0;
      if (ing_cmd_valid && ing_cmd_ready && !bld_discard && bld_job != null) begin
        automatic seq_job j = bld_job;
        if (!j.bld_cmd_taken) fail($sformatf("job %0d: ingest command before the build command", j.id));
        if (ing_cmd.addr != j.desc.input_addr || ing_cmd.count != j.desc.n || ing_cmd.format != j.desc.format
            || ing_cmd.scale != j.desc.scale || ing_cmd.ox != j.desc.ox || ing_cmd.oy != j.desc.oy
            || ing_cmd.oz != j.desc.oz) begin
          fail($sformatf("job %0d: ingest command fields", j.id));
        end
        if (j.ing_cmd_taken) fail($sformatf("job %0d: second ingest command", j.id));
        j.ing_cmd_taken = 1'b1;
        ing_done_at = now + $urandom_range(build_max, 3);
        bld_rd_until = ing_done_at;
      end
      ing_cmd_ready <= chance(ready_pct) || bld_discard;
      if (ing_done_at != 0 && now >= ing_done_at) begin
        ing_done_at = 0;
        if (bld_job != null && !bld_job.bld_discard_seen) begin
          automatic seq_job j = bld_job;
          ing_done <= 1'b1;
          j.ing_done_sent = 1'b1;
          j.ing_done_cycle = now;
          ing_admitted <= CountBits'(j.admitted);
          ing_crop <= CountBits'(j.crop);
          ing_nan <= CountBits'(j.nan);
          bld_done_at = now + $urandom_range(30, 2);
        end
      end

      // sample slot: entry clear and drain
      if (smp_clear) begin
        if (smp_job == null) begin
          fail("smp_clear with an empty sample slot");
        end else if (smp_discard) begin
          automatic seq_job j = smp_job;
          if (!smp_quiet) fail("sample-slot drain clear right after traffic");
          if (now < smp_rd_until || now < cache_wr_until || now < out_wr_until || smp_wr_pending_bits() != 0)
            fail("sample-slot drain clear with traffic outstanding");
          if (ing_rbk_busy || cache_busy || out_busy) rebusy_clears++;
          for (int c = 0; c < 3; c++) begin
            if (smp_client_until[c] > now) fail($sformatf("sample-slot drain clear while client %0d is busy", c));
          end
          j.smp_drained = 1'b1;
          reset_smp_model();
          sample_valid <= 1'b0;
          ctr_valid <= 1'b0;
        end else begin
          automatic seq_job j = smp_job;
          if (j.smp_clear_seen) fail($sformatf("job %0d: second sample-slot entry clear", j.id));
          if (j.error_job) fail($sformatf("job %0d: sample-slot clear of an error job", j.id));
          if (!smp_err_clear) fail($sformatf("job %0d: sample-slot clear without smp_err_clear", j.id));
          j.smp_clear_seen = 1'b1;
          smp_cap = '0;
        end
        for (int u = 0; u < 3; u++) smp_clear_count[u] = chance(30) ? 0 : $urandom_range(40, 1);
      end
      if (smp_err_clear && !smp_clear) fail("smp_err_clear without the entry clear");
      smp_quiet = (now >= smp_rd_until) && (now >= cache_wr_until) && (now >= out_wr_until);
      cache_clear_busy <= (smp_clear_count[0] > 0);
      max_clear_busy <= (smp_clear_count[1] > 0);
      topk_clear_busy <= (smp_clear_count[2] > 0);
      for (int u = 0; u < 3; u++) begin
        if (smp_clear_count[u] > 0) smp_clear_count[u]--;
      end
      if (smp_discard && smp_job == null) fail("smp_discard with an empty sample slot");
      if (smp_discard && smp_job != null && !smp_job.smp_discard_seen) begin
        automatic seq_job j = smp_job;
        automatic bit reason = 1'b0;
        foreach (j.cause_cycle[i]) begin
          if (j.cause_slot[i] == SlotSample) begin
            reason = 1'b1;
            if (now - j.cause_cycle[i] > 3 && !j.smp_discard_seen && !j.smp_injected)
              fail($sformatf("job %0d: discard %0d cycles after the cause", j.id, now - j.cause_cycle[i]));
          end
        end
        if (!reason) fail($sformatf("job %0d: sample-slot discard without a sample-slot cause", j.id));
        j.smp_discard_seen = 1'b1;
        bound_smp(now);
        for (int c = 0; c < 3; c++) begin
          smp_client_until[c] = now + $urandom_range(late_pct > 0 ? 90 : 30, 0);
          smp_client_late[c]  = chance(late_pct);
        end
      end

      // sample-slot commands wait for the entry clear
      if ((cache_cmd_valid || out_cmd_valid || qry_valid || rbk_cmd_valid) && !smp_discard) begin
        if (smp_job == null) begin
          fail("sample-slot command with an empty sample slot");
        end else if (smp_job.error_job || smp_job.failed_before(smp_job.handoff_cycle)) begin
          fail($sformatf("job %0d: sample-slot command for a job that failed before it", smp_job.id));
        end else if (!smp_job.smp_clear_seen || cache_clear_busy || max_clear_busy || topk_clear_busy) begin
          fail("sample-slot command before the clear finished");
        end
      end
      if (smp_job != null && now == smp_job.handoff_cycle + 1) begin
        if (smp_job.banked && smp_bank != smp_job.bank)
          fail($sformatf("job %0d: sample bank %0d, built in bank %0d", smp_job.id, smp_bank, smp_job.bank));
        smp_bank_held = smp_bank;
      end
      if (smp_job != null && now > smp_job.handoff_cycle + 1 && smp_job.smp_clear_seen && smp_split != smp_job.desc.split)
        fail($sformatf("job %0d: sample-slot split is not the job's", smp_job.id));
      if (smp_job != null && now > smp_job.handoff_cycle + 1 && smp_bank != smp_bank_held)
        fail($sformatf("job %0d: sample bank changed while the job holds the slot", smp_job.id));
      if (smp_job != null && bld_job != null && bld_job.started && !bld_job.error_job && !bld_job.waiting
          && smp_job.banked && bld_job.banked && bld_bank == smp_bank)
        fail($sformatf("jobs %0d and %0d hold bank %0d together", bld_job.id, smp_job.id, smp_bank));

      if (cache_cmd_valid && smp_job != null) begin
        automatic seq_job j = smp_job;
        if (!j.cache_cmd_seen) begin
          if (cache_cmd.mode != ModeFps) fail("first cache command not in fps mode");
          j.cache_cmd_seen = 1'b1;
        end else begin
          if (!j.group_cmd_seen) fail("second cache command before the group phase");
          if (cache_cmd.mode != j.desc.mode) fail("group cache command mode");
        end
        if (cache_cmd.page_coord_addr != j.desc.page_coord_addr || cache_cmd.page_dist_addr != j.desc.page_dist_addr)
          fail("cache command regions");
      end

      // readback context of the ingest unit
      if (rbk_cmd_valid && rbk_cmd_ready && !smp_discard && smp_job != null) begin
        automatic seq_job j = smp_job;
        if (!j.group_cmd_seen) fail("readback before the group output command");
        if (rbk_cmd.addr != j.desc.coord_out_addr || rbk_cmd.count != CountBits'(j.m)
            || rbk_cmd.format != FmtInt16 || rbk_cmd.scale != 0 || rbk_cmd.ox != j.desc.ox
            || rbk_cmd.oy != j.desc.oy || rbk_cmd.oz != j.desc.oz) begin
          fail("readback command fields");
        end
        ctr_active = 1'b1;
        ctr_sent = 0;
        ctr_next_at = now + $urandom_range(20, 2);
        smp_rd_until = Never;
      end
      rbk_cmd_ready <= chance(ready_pct) || smp_discard;
      if (ctr_valid && ctr_ready) begin
        ctr_valid <= 1'b0;
        ctr_sent++;
        ctr_next_at = now + (chance(50) ? 1 : $urandom_range(8));
        if (smp_job != null && ctr_sent == smp_job.m) begin
          ctr_active = 1'b0;
          smp_rd_until = now + 2;
        end
      end else if (ctr_active && !ctr_valid && now >= ctr_next_at && smp_job != null && !smp_job.smp_discard_seen) begin
        ctr_valid <= 1'b1;
        ctr <= '{index: IdxBits'(ctr_sent), pos: smp_job.sample_at(ctr_sent).pos};
      end
      if (smp_job != null && smp_job.smp_discard_seen && !ctr_valid) ctr_active = 1'b0;

      // query responder, pages retire in any order around qdone
      if (qry_valid && qry_ready && smp_job != null) begin
        automatic seq_job j = smp_job;
        automatic int pages = $urandom_range(6, 1);
        automatic query_t q = qry;
        if (!j.smp_discard_seen) begin
          if (tag_live[q.tag]) fail($sformatf("query reuses live tag %0d", q.tag));
          if (j.group_cmd_seen) begin
            automatic int row = j.queries_seen - (j.m - 1);
            if (q.mode != j.desc.mode) fail("group query mode");
            if (q.bound != expected_group_bound(j.desc)) fail($sformatf("group bound %h", q.bound));
            if (q.center.pos != j.sample_at(row).pos) fail($sformatf("group query %0d center", row));
            query_tags.push_back(q.tag);
          end else begin
            if (q.mode != ModeFps) fail("fps query mode");
            if (j.queries_seen == 0) begin
              if (q.center.index != j.desc.start || q.center.pos != j.start_pos || q.bound != DistInit)
                fail("first query is not the start point with an open bound");
            end else begin
              automatic sample_t s = j.sample_at(j.queries_seen);
              if (q.center.index != ~s.key.nindex || q.center.pos != s.pos || q.bound != s.key.dval)
                fail($sformatf("query %0d center or bound", j.queries_seen));
            end
            if (j.queries_seen != j.iterations_seen) fail("query before the previous sample");
            if (status.paused) fail("query while paused");
          end
          if (q.k != j.desc.k) fail("query k");
          j.queries_seen++;
          tag_live[q.tag] = 1'b1;
          tag_events[q.tag] = pages + 1;
          tag_last_event[q.tag] = 0;
          cur_query_tag = q.tag;
          for (int p = 0; p < pages; p++) begin
            retire_events.push_back('{at: now + $urandom_range(40, 1), tag: q.tag, pages: '0});
          end
          qdone_events.push_back('{at: now + $urandom_range(30, 1), tag: q.tag, pages: (PageBits + 1)'(pages)});
        end
      end
      qry_ready <= chance(ready_pct) || smp_discard;

      retire_valid <= 1'b0;
      qdone_valid <= 1'b0;
      if (smp_job != null && !smp_job.smp_drained) begin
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
      if (smp_job != null && !smp_job.smp_discard_seen) begin
        automatic seq_job j = smp_job;
        if (walk_valid && tag_events[cur_query_tag] != 0) fail("walk before every page of the query retired");
        if (qry_valid && !qry_valid_prev && !j.group_cmd_seen && last_sample_take != 0) begin
          if (now - last_sample_take > query_latency_max) query_latency_max = now - last_sample_take;
        end
        if (walk_valid && !walk_valid_prev) begin
          if (now - tag_last_event[cur_query_tag] > walk_latency_max)
            walk_latency_max = now - tag_last_event[cur_query_tag];
        end
      end
      qry_valid_prev  = qry_valid;
      walk_valid_prev = walk_valid;
      if (walk_valid && walk_ready && smp_job != null && !smp_job.smp_discard_seen) begin
        tag_live[cur_query_tag] = 1'b0;
        sample_at = now + $urandom_range(20, 2);
        sample_armed = 1'b1;
      end
      walk_ready <= chance(ready_pct) || smp_discard;
      if (sample_valid && sample_ready) begin
        sample_valid <= 1'b0;
        if (!smp_discard && smp_job != null) begin
          smp_job.iterations_seen++;
          sample_next++;
          last_sample_take = now;
        end
      end else if (sample_armed && now >= sample_at && !sample_valid && smp_job != null) begin
        sample_armed = 1'b0;
        sample_valid <= 1'b1;
        sample <= smp_job.sample_at(sample_next);
      end

      if (iteration_done) begin
        if (smp_job == null) fail("iteration_done with an empty sample slot");
        else if (iteration != CountBits'(smp_job.iterations_seen))
          fail($sformatf("iteration %0d, %0d samples taken", iteration, smp_job.iterations_seen));
      end

      // checkpoint: flush, pause once quiet, resume later
      if (cache_flush && smp_job != null) begin
        automatic seq_job j = smp_job;
        if (!j.ckpt || j.iterations_seen != j.ckpt_iter) fail($sformatf("flush after iteration %0d", j.iterations_seen));
        if (j.drop_seen) fail("flush after the drop");
        j.flush_seen = 1'b1;
        last_sample_take = 0;
        idle_until = now + $urandom_range(25, 1);
        cache_wr_until = now + $urandom_range(40, 2);
      end
      if (cache_drop && smp_job != null) begin
        automatic seq_job j = smp_job;
        if (j.drop_seen && !j.group_cmd_seen) fail("second drop before grouping");
        if (j.iterations_seen != j.m - 1) fail("drop before the last iteration");
        if (j.ckpt && !j.flush_seen) fail("drop before the checkpoint flush");
        j.drop_seen = 1'b1;
        idle_until = now + $urandom_range(25, 1);
        cache_wr_until = now + $urandom_range(40, 2);
      end
      cache_idle <= (now >= idle_until);
      if (status.paused) begin
        if (smp_job == null) begin
          fail("paused with an empty sample slot");
        end else if (!smp_job.paused_seen) begin
          automatic seq_job j = smp_job;
          j.paused_seen = 1'b1;
          j.pauses++;
          if (!j.flush_seen) fail("paused without a flush");
          if (!cache_idle || wr_pending[WrPortCache]) fail("paused before the flush finished");
          if (iteration != CountBits'(j.ckpt_iter)) fail("paused at the wrong iteration");
          resume_pending = 1'b1;
          resume_at = now + $urandom_range(pause_max, 3);
        end
        if (qry_valid || walk_valid) fail("query or walk while paused");
        if (bld_job != null && (bld_cmd_valid && bld_cmd_ready || ing_cmd_valid && ing_cmd_ready || ing_done
            || bld_done || bld_clear)) begin
          builds_while_paused++;
        end
      end
      resume <= 1'b0;
      if (resume_pending && now >= resume_at) begin
        resume_pending = 1'b0;
        resume <= 1'b1;
      end

      // output responder
      if (out_cmd_valid && out_cmd_ready && smp_job != null) begin
        automatic seq_job j = smp_job;
        if (out_cmd.m != CountBits'(j.m) || out_cmd.k != j.desc.k || out_cmd.ox != j.desc.ox
            || out_cmd.oy != j.desc.oy || out_cmd.oz != j.desc.oz || out_cmd.sample_addr != j.desc.sample_addr
            || out_cmd.coord_out_addr != j.desc.coord_out_addr || out_cmd.group_addr != j.desc.group_addr) begin
          fail("output command fields");
        end
        if (!smp_discard) begin
          if (out_cmd.mode == ModeFps) begin
            if (j.group_cmd_seen || j.out_expected != 0) fail("second sample command");
            j.out_cmd_seen = 1'b1;
            j.out_expected = j.m;
            j.out_received = 0;
            out_open = 1'b1;
          end else begin
            if (j.desc.mode == ModeFps || out_cmd.mode != j.desc.mode) fail("group command mode");
            if (out_open || now < out_busy_until) fail("group command before the samples were written");
            if (!j.drop_seen || cache_idle == 1'b0) fail("group command before the fps drop");
            j.group_cmd_seen = 1'b1;
            j.rows_done = 0;
            out_open = 1'b1;
          end
        end
      end
      out_cmd_ready <= (chance(ready_pct) && !out_open && now >= out_busy_until) || smp_discard;

      if (smp_valid && smp_ready && !smp_discard && smp_job != null) begin
        automatic seq_job j = smp_job;
        automatic out_sample_t want;
        automatic sample_t s = j.sample_at(j.out_received);
        if (!out_open || j.group_cmd_seen) fail("sample outside the sample command");
        want.index = (j.out_received == 0) ? j.desc.start : ~s.key.nindex;
        want.pos   = s.pos;
        if (smp != want) fail($sformatf("sample %0d: %h, expected %h", j.out_received, smp, want));
        j.out_received++;
        j.smp_seen++;
        out_busy_until = now + $urandom_range(30, 1);
        out_wr_until = out_busy_until;
        if (j.out_received == j.m) out_open = 1'b0;
      end
      smp_ready <= chance(ready_pct) || smp_discard;

      // selectors: a fin drains, emits its row, then frees the tag
      if (fin_valid && smp_job != null && !smp_job.smp_discard_seen && tag_events[fin_tag] != 0)
        fail("fin before every page of the tag retired");
      if (fin_valid && fin_ready && !smp_discard && smp_job != null) begin
        if (query_tags.size() == 0) begin
          fail("fin without a query");
        end else begin
          automatic tag_t want_tag = query_tags.pop_front();
          if (fin_tag != want_tag) fail($sformatf("fin tag %0d, expected %0d", fin_tag, want_tag));
        end
        smp_job.fins_seen++;
        topk_busy  = 1'b1;
        topk_tag   = fin_tag;
        topk_until = now + $urandom_range(20, 1);
      end
      if (topk_busy && now >= topk_until && smp_job != null) begin
        topk_busy = 1'b0;
        tag_live[topk_tag] = 1'b0;
        smp_job.rows_done++;
        out_busy_until = now + $urandom_range(30, 1);
        out_wr_until = out_busy_until;
        if (smp_job.rows_done == smp_job.m) out_open = 1'b0;
      end
      fin_ready <= !topk_busy || smp_discard;

      // completion record
      if (cpl_valid && smp_job == null) fail("cpl_valid with an empty sample slot");
      if (cpl_valid && smp_job != null && smp_job.cpl_valid_cycle == 0) begin
        smp_job.cpl_valid_cycle = now;
        buserr_at_cpl = cpl_buserr;
      end
      if ((cpl_valid || cpl_pending) && cpl_buserr != buserr_at_cpl)
        fail("cpl_buserr changed before the record's response");
      if (cpl_valid && cpl_ready && smp_job != null) begin
        automatic seq_job j = smp_job;
        j.records++;
        j.record = cpl;
        j.buserr_seen = cpl_buserr;
        cpl_pending = 1'b1;
        cpl_done_at = now + $urandom_range(30, 3);
        cpl_err_next = chance(halt_pct);
        if (cpl_err_next && chance(halt_abort_pct)) plan_halt_abort();
        if (smp_wr_pending_bits() != 0) fail("completion with sample-slot writes outstanding");
        if (!j.smp_drained && !j.error_job && j.out_expected != 0 && j.smp_seen != j.m)
          fail("completion before every sample");
      end

      // memory port: captures and pending flags per slot
      if (bld_err_clear) bld_cap = '0;
      if (smp_err_clear) smp_cap = '0;
      for (int c = 0; c < 2; c++) begin
        if (bld_job != null && bld_job.bld_discard_seen && bld_client_late[c] && now + 1 == bld_client_until[c]) begin
          bld_client_late[c] = 1'b0;
          late_issues++;
          if (c == 0) begin
            if (bld_rd_until < now + 2) bld_rd_until = now + 1 + $urandom_range(20, 1);
          end else begin
            if (bld_wr_until < now + 2) bld_wr_until = now + 1 + $urandom_range(20, 1);
          end
        end
      end
      for (int c = 0; c < 3; c++) begin
        if (smp_job != null && smp_job.smp_discard_seen && smp_client_late[c] && now + 1 == smp_client_until[c]) begin
          smp_client_late[c] = 1'b0;
          late_issues++;
          if (c == 0) begin
            if (smp_rd_until < now + 2) smp_rd_until = now + 1 + $urandom_range(20, 1);
          end else if (c == 1) begin
            if (cache_wr_until < now + 2) cache_wr_until = now + 1 + $urandom_range(20, 1);
          end else begin
            if (out_wr_until < now + 2) out_wr_until = now + 1 + $urandom_range(20, 1);
          end
        end
      end
      begin
        automatic bit bld_drain = bld_job != null && bld_job.bld_discard_seen && !bld_job.bld_drained;
        automatic bit smp_drain = smp_job != null && smp_job.smp_discard_seen && !smp_job.smp_drained;
        ing_bld_busy <= bld_drain ? ((now < bld_client_until[0]) || (bld_discard && chance(rebusy_pct))) : chance(50);
        bld_busy <= bld_drain ? ((now < bld_client_until[1]) || (bld_discard && chance(rebusy_pct))) : chance(50);
        ing_rbk_busy <= smp_drain ? ((now < smp_client_until[0]) || (smp_discard && chance(rebusy_pct))) : chance(50);
        cache_busy <= smp_drain ? ((now < smp_client_until[1]) || (smp_discard && chance(rebusy_pct))) : chance(50);
        out_busy <= smp_drain ? ((now < smp_client_until[2]) || (smp_discard && chance(rebusy_pct))) : chance(50);
      end
      bld_bus_err <= bld_cap;
      smp_bus_err <= smp_cap;
      rd_pending <= (now < bld_rd_until) || (now < smp_rd_until);
      wr_pending[WrPortBuild] <= (now < bld_wr_until);
      wr_pending[WrPortCache] <= (now < cache_wr_until);
      wr_pending[WrPortOut] <= (now < out_wr_until);
      bld_idle <= (now >= bld_rd_until) && (now >= bld_wr_until);
      smp_idle <= (now >= smp_rd_until) && (now >= cache_wr_until) && (now >= out_wr_until);

      // phase order per slot
      if (smp_job != null && smp_job.in_smp && now > smp_job.handoff_cycle + 1) begin
        automatic seq_job j = smp_job;
        automatic int r = phase_order(smp_phase);
        if (smp_phase == PhaseDrain) begin
          if (!j.smp_discard_seen && !smp_discard) fail("sample-slot drain phase without discard");
          j.drain_phase_seen = 1'b1;
        end else if (j.drain_phase_seen) begin
          if (smp_phase != PhaseFinish) fail("sample-slot phase after the drain is not finish");
        end else if (smp_phase == PhaseIdle || smp_phase == PhaseClear || smp_phase == PhaseWait) begin
          fail($sformatf("sample-slot phase %0d while a job holds it", smp_phase));
        end else if (r < j.smp_phase_rank) begin
          fail($sformatf("sample-slot phase %0d after %0d", r, j.smp_phase_rank));
        end
        j.smp_phase_rank = r;
      end
      if (smp_job == null && now > smp_empty_since + 1 && smp_phase != PhaseIdle)
        fail($sformatf("sample-slot phase %0d while empty", smp_phase));
      if (bld_job != null && now > bld_job.take_cycle + 1) begin
        automatic seq_job j = bld_job;
        if (bld_phase == PhaseDrain && !bld_discard && !j.bld_discard_seen) fail("build-slot drain phase without discard");
        if (j.waiting && bld_phase != PhaseWait) fail($sformatf("job %0d: build-slot phase %0d under the region rule", j.id, bld_phase));
        // a job whose descriptor failed counts its wait as finish, as in release 1.0
        if (bld_phase == PhaseFinish ? !j.error_job
                                     : (bld_phase inside {PhaseIdle, PhaseSample, PhaseGroup}))
          fail($sformatf("build-slot phase %0d while a job holds it", bld_phase));
        if (j.error_job && bld_phase != PhaseFinish)
          fail($sformatf("job %0d: build-slot phase %0d for a failed descriptor", j.id, bld_phase));
      end
      if (bld_job == null && now > bld_empty_since + 1 && bld_phase != PhaseIdle)
        fail($sformatf("build-slot phase %0d while empty", bld_phase));

      // status for the register block
      if (bld_job != null && now > bld_job.take_cycle && !status.bld_busy) fail("status bld_busy low while the build slot holds a job");
      if (bld_job == null && now > bld_empty_since + 1 && status.bld_busy) fail("status bld_busy high with an empty build slot");
      if (smp_job != null && now > smp_job.handoff_cycle && !status.smp_busy) fail("status smp_busy low while the sample slot holds a job");
      if (smp_job == null && now > smp_empty_since + 1 && status.smp_busy) fail("status smp_busy high with an empty sample slot");
      if (handoff && !status.bld_busy && !status.smp_busy) fail("both slots shown empty at the handoff");
      if (bld_job != null && now > bld_job.take_cycle + 1) begin
        if (status.bld_tag != bld_job.desc.tag) fail("BUILD_TAG is not the build slot's job");
        if (bld_job.waiting && !status.bld_serial) fail("region wait not shown in the status");
      end
      if (status.bld_serial && (bld_job == null || !bld_job.waiting) && !(bld_job != null && now <= bld_job.start_cycle + 2))
        fail("region wait shown without a held job");
      if (status.phase == PhaseWait) fail("oldest job shown in phase 7");
      if (smp_job != null && now > smp_job.handoff_cycle + 1) begin
        if (!status.active) fail("status active low while the sample slot holds a job");
        if (status.tag != smp_job.desc.tag) fail("JOB_TAG is not the sample slot's job");
        if (status.dbg_dist_addr != smp_job.desc.page_dist_addr) fail("debug page distance region is not the sample slot's");
      end else if (smp_job == null && now > smp_empty_since + 1 && bld_job != null && bld_job.started
                   && now > bld_job.start_cycle + 1) begin
        if (!status.active) fail("status active low while the build slot's job runs");
        if (status.tag != bld_job.desc.tag) fail("JOB_TAG is not the build slot's running job");
      end
      if (smp_job == null && now > smp_empty_since + 1 && bld_job != null && bld_job.started && !bld_job.error_job
          && !bld_job.serial && bld_phase == PhaseWait && $past(bld_phase) == PhaseWait && status.phase != PhaseBuild)
        fail($sformatf("job %0d: waiting in the build slot shown as phase %0d", bld_job.id, status.phase));
      if (smp_job == null && bld_job == null && now > smp_empty_since + 1 && now > bld_empty_since + 1) begin
        if (status.active || status.bld_busy || status.smp_busy) fail("status shows a job with both slots empty");
      end
      if (handoff && $past(handoff)) fail("handoff longer than one cycle");
      if (bld_start && $past(bld_start)) fail("bld_start longer than one cycle");
      if (status.paused && !paused_prev && smp_job == null) fail("pause without a job");
      paused_prev = status.paused;
    end

    // faults are injected last in this block, so that in every simulator they see this edge's take,
    // handoff and record response
    inject_faults();
  end

  // event trace for failure analysis
  always @(posedge clk) begin
    if (trace && rst_n) begin
      if (job_valid && job_ready) $display("%0d: take tag %h serial %0d status %0d", cycle, job.tag, job.serial, job.status);
      if (bld_start) $display("%0d: bld_start bank %0d", cycle, bld_bank);
      if (bld_clear) $display("%0d: bld_clear discard %0d", cycle, bld_discard);
      if (bld_discard && !$past(bld_discard)) $display("%0d: bld_discard rises", cycle);
      if (bld_done) $display("%0d: bld_done", cycle);
      if (handoff) $display("%0d: handoff bank %0d", cycle, smp_bank);
      if (smp_clear) $display("%0d: smp_clear discard %0d", cycle, smp_discard);
      if (smp_discard && !$past(smp_discard)) $display("%0d: smp_discard rises", cycle);
      if (cpl_valid && cpl_ready) $display("%0d: record tag %h status %0d", cycle, cpl.tag, cpl.status);
      if (cpl_done) $display("%0d: response err %0d", cycle, cpl_err);
      if (halted != $past(halted)) $display("%0d: halted %0d", cycle, halted);
      if (abort) $display("%0d: abort", cycle);
      if (bld_phase != $past(bld_phase)) $display("%0d: bld_phase %0d", cycle, bld_phase);
      if (smp_phase != $past(smp_phase)) $display("%0d: smp_phase %0d", cycle, smp_phase);
    end
  end

  // fault injection, per slot, abort into both
  task automatic inject_faults();
    if (rst_n && bld_job != null && bld_job.started && !bld_job.error_job && !bld_job.bld_injected
        && bld_job.fault_slot == SlotBuild && bld_job.fault != FaultNone && !bld_job.has_cause()
        && bld_job.bld_clear_seen && !bld_job.bld_done_sent && !bld_job.bld_discard_seen
        && (bld_job.fault_phase == PhaseClear || bld_job.bld_cmd_taken)) begin
      if (bld_job.fault_delay > 0) begin
        bld_job.fault_delay--;
      end else begin
        bld_job.bld_injected = 1'b1;
        if (smp_job != null) bld_faults_during_smp++;
        inject(bld_job, SlotBuild, bld_job.fault);
      end
    end else if (rst_n && bld_job != null && bld_job.bld_injected && bld_job.second && bld_job.in_smp == 1'b0) begin
      if (bld_job.second_delay > 0) begin
        bld_job.second_delay--;
      end else begin
        bld_job.second = 1'b0;
        second_causes++;
        inject(bld_job, SlotBuild, bld_job.fault == FaultAbort ? FaultBus : FaultAbort);
      end
    end
    if (rst_n && smp_job != null && !smp_job.error_job && !smp_job.smp_injected && smp_job.fault_slot == SlotSample
        && smp_job.fault != FaultNone && smp_job.fault != FaultCommitAbort && !smp_job.has_cause()
        && smp_job.smp_clear_seen && smp_job.cpl_valid_cycle == 0
        && (smp_job.fault_paused ? status.paused : (smp_phase == smp_job.fault_phase))) begin
      if (smp_job.fault_delay > 0) begin
        smp_job.fault_delay--;
      end else begin
        smp_job.smp_injected = 1'b1;
        if (bld_job != null && bld_job.started) smp_faults_during_bld++;
        inject(smp_job, SlotSample, smp_job.fault);
      end
    end else if (rst_n && smp_job != null && smp_job.smp_injected && smp_job.second && smp_job.cpl_valid_cycle == 0) begin
      if (smp_job.second_delay > 0) begin
        smp_job.second_delay--;
      end else begin
        smp_job.second = 1'b0;
        second_causes++;
        inject(smp_job, SlotSample, smp_job.fault == FaultAbort ? FaultBus : FaultAbort);
      end
    end
    if (abort || !rst_n) abort <= 1'b0;
    if (idle_abort) begin
      idle_abort = 1'b0;
      abort <= 1'b1;
    end

    // near takes: an abort in the halt before the job is taken, and a build error with the
    // failing response, which the record must carry once the job is aborted
    if (rst_n && near_abort_at != 0 && cycle >= near_abort_at) begin
      near_abort_at = 0;
      if (offered != null && offered.near) offered.near_aborted = 1'b1;
      if (trace) $display("%0d: abort in the halt before the near job's take", cycle);
      abort <= 1'b1;
      apply_abort(cycle);
    end
    if (rst_n && cpl_done && cpl_err && bld_job != null && bld_job.near && bld_job.bld_cmd_taken
        && !bld_job.bld_err.valid && chance(50)) begin
      near_errors++;
      inject(bld_job, SlotBuild, FaultBus);
    end

    // aborts around a failing record response
    if (rst_n && cycle == restart_abort_at) begin
      restart_abort_at = 0;
      if (bld_job != null && bld_job.started && !bld_job.error_job && !bld_job.has_cause()) begin
        restart_aborts++;
        inject(bld_job, SlotBuild, FaultAbort);
      end
    end else if (rst_n && bld_job != null && bld_job.halt_abort != AbortNone && !bld_job.has_cause()) begin
      automatic seq_job j = bld_job;
      automatic bit draining = j.bld_discard_seen && !j.bld_drained;
      automatic bit quiet = (cycle >= bld_rd_until) && (cycle >= bld_wr_until)
          && (cycle >= bld_client_until[0]) && (cycle >= bld_client_until[1]);
      automatic bit armed = 1'b0;
      case (j.halt_abort)
        AbortDrain: armed = draining;
        AbortDrainClear: begin
          if (draining && quiet && j.quiet_at == 0) j.quiet_at = cycle;
          armed = (j.quiet_at != 0);
        end
        default: armed = halted && (j.held || (j.halt_drain_expected && j.bld_drained));
      endcase
      if (armed) begin
        if (j.halt_abort_delay > 0) begin
          j.halt_abort_delay--;
        end else begin
          if (trace) $display("%0d: job %0d: planned abort %0d", cycle, j.id, j.halt_abort);
          if (j.halt_abort == AbortHold) hold_aborts++;
          else drain_aborts++;
          if (j.near) j.near_aborted = 1'b1;
          j.halt_abort = AbortNone;
          inject(j, SlotBuild, FaultAbort);
        end
      end
    end

    // abort around the commit of the record, timed from the cycle every sample-slot write is answered
    if (rst_n && smp_job != null && smp_job.fault == FaultCommitAbort && !smp_job.smp_injected
        && smp_job.cpl_valid_cycle == 0 && smp_phase == PhaseFinish) begin
      automatic longint quiet_at = out_busy_until;
      if (cache_wr_until > quiet_at) quiet_at = cache_wr_until;
      if (out_wr_until > quiet_at) quiet_at = out_wr_until;
      if (cycle >= quiet_at + smp_job.commit_offset) begin
        smp_job.smp_injected = 1'b1;
        inject(smp_job, SlotSample, FaultAbort);
      end
    end
  endtask

  // a build-slot error that reaches the sequencer with a failing record response or after it is
  // lost, because the build is stopped for the restart, which clears the capture
  function automatic bit response_stops_build();
    return (cpl_done && cpl_err) || (!cpl_pending && cpl_done_at == cycle && cpl_err_next);
  endfunction

  task automatic inject(seq_job j, int slot, int kind);
    case (kind)
      FaultBus: begin
        automatic bus_err_t e;
        e.valid = 1'b1;
        e.resp = chance(50) ? RespSlvErr : RespDecErr;
        e.addr = AddrBits'({$urandom(), $urandom()});
        if (slot == SlotBuild) begin
          e.client = chance(50) ? ClientIngest : ClientBuild;
          if (!bld_cap.valid) begin
            bld_cap = e;
            bld_bus_err <= e;
            if (!j.bld_err.valid) j.bld_err = e;
          end
        end else begin
          automatic client_e clients[4] = '{ClientReadback, ClientCacheFill, ClientCacheWb, ClientOut};
          e.client = clients[$urandom_range(3)];
          if (!smp_cap.valid) begin
            smp_cap = e;
            smp_bus_err <= e;
            if (!j.smp_err.valid) begin
              j.smp_err = e;
              j.smp_err_cycle = cycle;
            end
          end
        end
        if (slot == SlotSample || !response_stops_build()) j.add_cause(StatusBusError, cycle, 1'b0, slot);
      end
      FaultBuild: begin
        automatic status_e st = chance(50) ? StatusCubeOverflow : StatusPageOverflow;
        bld_fault  <= 1'b1;
        bld_status <= st;
        if (!response_stops_build()) j.add_cause(st, cycle, 1'b0, slot);
      end
      default: begin
        abort <= 1'b1;
        apply_abort(cycle);
      end
    endcase
  endtask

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
    if (!$value$plusargs("SERIAL=%d", serial_pct)) serial_pct = 0;
    if (!$value$plusargs("HALT=%d", halt_pct)) halt_pct = 0;
    if (!$value$plusargs("HALT_ABORT=%d", halt_abort_pct)) halt_abort_pct = 0;
    if (!$value$plusargs("HELD_ABORT=%d", held_abort_pct)) held_abort_pct = 0;
    if (!$value$plusargs("TAKE_NEAR=%d", near_pct)) near_pct = 0;
    if (!$value$plusargs("SECOND=%d", second_pct)) second_pct = 0;
    if (!$value$plusargs("GAP=%d", gap_max)) gap_max = 200;
    if (!$value$plusargs("PAUSE_LEN=%d", pause_max)) pause_max = 50;
    if (!$value$plusargs("BUILD_LEN=%d", build_max)) build_max = 80;
    trace = $test$plusargs("TRACE");
    watchdog = 4000000;
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    idle_abort = 1'b0;
    created = 0;
    recorded = 0;
    bld_job = null;
    smp_job = null;
    offered = null;
    last_built = null;
    offer_at = Never;
    halt_next = 1'b0;
    halt_until = 0;
    take_error_abort = 1'b0;
    restart_abort_at = 0;
    halt_abort_turn = 0;
    near_offer = 1'b0;
    near_armed = 1'b0;
    near_resp = 0;
    near_abort_at = 0;
    near_turn = NearSpan - 1;
    foreach (near_cases[i]) near_cases[i] = 0;
    near_errors = 0;
    bld_rd_until = 0;
    bld_wr_until = 0;
    smp_rd_until = 0;
    cache_wr_until = 0;
    out_wr_until = 0;
    bld_cap = '0;
    smp_cap = '0;
    bld_clear_count = 0;
    for (int u = 0; u < 3; u++) smp_clear_count[u] = 0;
    ing_done_at = 0;
    bld_done_at = 0;
    idle_until = 0;
    out_busy_until = 0;
    cpl_pending = 1'b0;
    buserr_at_cpl = '0;
    build_open = 1'b0;
    reset_smp_model();
    bld_empty_since = 0;
    smp_empty_since = 0;
    paused_prev = 1'b0;
    qry_valid_prev = 1'b0;
    walk_valid_prev = 1'b0;
    bld_start_found = 1'b0;
    bld_start_point = '0;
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
    if (busy || status.active || status.bld_busy || status.smp_busy || !job_ready)
      fail($sformatf("not idle after reset: busy %0d status %p job_ready %0d", busy, status, job_ready));

    // an abort while idle has no effect. Both requests are set between edges, so that the clocked
    // block reads them at the same edge in every simulator.
    @(negedge clk);
    idle_abort = 1'b1;
    repeat (4) @(posedge clk);
    if (busy || bld_discard || smp_discard) fail("abort while idle had an effect");
    @(negedge clk);
    offer_at = cycle;

    while (recorded < jobs) @(posedge clk);

    // a failing last response keeps the queue halted until the host resumes it
    while (halted || halt_next) @(posedge clk);
    repeat (6) @(posedge clk);
    if (busy || status.active || status.bld_busy || status.smp_busy) fail("busy after the last record");

    $display("seq latency: walk %0d cycles after the last page event, query %0d cycles after the sample",
             walk_latency_max, query_latency_max);
    $display("overlapping builds %0d, builds waiting for the sample slot %0d, region waits %0d",
             overlaps, build_waits, serial_waits);
    $display("build-slot faults while sampling %0d, sample-slot faults while building %0d, aborts of two jobs %0d, second causes %0d",
             bld_faults_during_smp, smp_faults_during_bld, both_aborted, second_causes);
    $display("halt restarts %0d, jobs kept waiting over a halt %0d, build events while paused %0d",
             halt_restarts, halt_waits, builds_while_paused);
    $display("aborts while a job waits under the region rule %0d", held_aborts);
    $display("jobs taken with a failing record response %0d, restarted %0d, aborts with the response %0d, in the drain %0d, held %0d",
             held_takes, held_restarts, restart_aborts, drain_aborts, hold_aborts);
    if (walk_latency_max > 3) fail("walk request too late");
    if (query_latency_max > 1) fail("next query too late");
    if (overlaps < jobs / 10) fail("too few builds while the sample slot runs");
    if (late_pct > 0) begin
      $display("requests issued by a client in its last busy cycle of a drain: %0d", late_issues);
      if (late_issues < 5) fail("too few late requests in the drains");
    end
    if (rebusy_pct > 0) begin
      $display("drain clears with a client busy again without traffic: %0d", rebusy_clears);
      if (rebusy_clears < 5) fail("too few clients busy again at the drain clear");
    end
    if (serial_pct > 0 && serial_waits < 5) fail("too few jobs held by the region rule");
    if (fatal_pct >= 50 && serial_pct < 50 && (bld_faults_during_smp < 5 || smp_faults_during_bld < 5))
      fail("too few faults in one slot while the other runs");
    if (second_pct >= 50 && second_causes < 5) fail("too few second causes");
    if (second_pct >= 50 && both_aborted < 3) fail("too few aborts of two running jobs");
    if (serial_pct >= 50 && fatal_pct > 0 && held_aborts < 3) fail("too few aborts while a job waits under the region rule");
    if (halt_pct > 0 && halt_restarts < 3) fail("too few builds restarted after a halt");
    if (halt_pct > 0 && halt_waits < 2) fail("too few jobs kept waiting over a halt");
    if (halt_abort_pct > 0 && (held_takes < 3 || held_restarts < 1 || restart_aborts < 3 || drain_aborts < 3
        || hold_aborts < 3))
      fail("too few aborts around failing record responses");
    if (near_pct > 0) begin
      automatic string text = "";
      automatic bit few = 1'b0;
      foreach (near_cases[i]) begin
        text = {text, $sformatf(" %0d:%0d", NearFirst + i, near_cases[i])};
        if (near_cases[i] < 5) few = 1'b1;
      end
      $display("jobs offered near a failing record response and aborted in the halt, by offset:%s", text);
      $display("build errors with the failing response of a job taken before it: %0d", near_errors);
      if (few) fail("too few jobs aborted in the halt at some offset from the failing response");
      if (near_errors < 3) fail("too few build errors with the failing response of a job taken near it");
    end
    if (gap_max <= 20 && build_waits < 5) fail("too few builds waiting for the sample slot");
    if (ckpt_pct > 0 && pause_max >= 100 && builds_while_paused == 0) fail("no build progress while paused");
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
/* verilator coverage_on */
