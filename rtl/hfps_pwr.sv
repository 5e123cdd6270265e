module hfps_pwr
  import hfps_pkg::*;
#(
    // shadows the package default
    /* verilator lint_off VARHIDDEN */
    parameter cfg_t CFG = hfps_pkg::CFG,
    /* verilator lint_on VARHIDDEN */
    localparam int unsigned EvalBits = $clog2(CFG.lanes) + 1
) (
    input logic clk_i,
    // sampled by disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // q-channel interface
    input  logic qreqn_i,
    output logic qacceptn_o,
    output logic qdeny_o,
    output logic qactive_o,

    // activity inputs
    input  logic axil_pending_i,
    input  logic regs_busy_i,
    input  logic desc_pending_i,
    input  logic jobs_held_i,
    input  logic wr_pending_i,
    input  logic rd_pending_i,
    output logic fetch_block_o,
    output logic qstopped_o,

    // clock enables
    input  logic [Units-1:0] unit_busy_i,
    input  logic [Units-1:0] unit_wake_i,
    output logic [Units-1:0] unit_en_o,

    // performance events
    input  logic                  bld_start_i,
    input  phase_e                bld_phase_i,
    input  logic                  handoff_i,
    input  phase_e                smp_phase_i,
    input  logic                  cpl_done_i,
    input  logic                  rd_beat_bld_i,
    input  logic                  rd_beat_smp_i,
    input  logic   [         5:0] wr_bytes_bld_i,
    input  logic   [         5:0] wr_bytes_smp_i,
    input  logic   [EvalBits-1:0] dist_evals_i,
    input  logic                  cache_hit_i,
    input  logic                  cache_miss_i,
    input  logic                  iteration_i,
    output perf_t                 perf_o
);

  localparam int unsigned CounterBits = 32;
  localparam int unsigned BeatBytes = CFG.data_bits / 8;

  typedef enum logic [1:0] {
    QRun,
    QStopped,
    QDenied
  } q_state_e;

  // request synchronizer
  logic qreqn_sync;

  hfps_sync #(
      .RESET_VALUE(1'b1)
  ) u_qreqn_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (qreqn_i),
      .q_o   (qreqn_sync)
  );

  // q-channel handshake
  q_state_e state_q;
  logic     idle;

  assign idle = !jobs_held_i && !desc_pending_i && !rd_pending_i && !wr_pending_i
             && !regs_busy_i && !axil_pending_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= QRun;
    end else begin
      case (state_q)
        QRun: begin
          if (!qreqn_sync) begin
            state_q <= idle ? QStopped : QDenied;
          end
        end
        QStopped, QDenied: begin
          if (qreqn_sync) begin
            state_q <= QRun;
          end
        end
        default: begin
          state_q <= QRun;
        end
      endcase
    end
  end

  assign qacceptn_o = (state_q != QStopped);
  assign qdeny_o = (state_q == QDenied);
  assign qstopped_o = (state_q == QStopped);

  // the slave valids pass without a clock edge, so a stopped block can be woken
  assign qactive_o = jobs_held_i || desc_pending_i || rd_pending_i || wr_pending_i || regs_busy_i
                  || axil_pending_i;

  assign fetch_block_o = !qreqn_sync || (state_q != QRun);

  // clock-gate enables
  // every unit clock runs during reset, so that a flop whose asynchronous reset saw no edge after
  // power-up still takes its reset value at a clock edge
  assign unit_en_o = unit_busy_i | unit_wake_i | {Units{!rst_ni}};

  // each counter's step is registered, so the counters run a cycle behind
  localparam int unsigned StepBits = 8;

  typedef logic [PerfCounters-1:0][StepBits-1:0] step_t;
  typedef logic [PerfCounters-1:0][CounterBits-1:0] count_t;

  // counters whose step is a single event per cycle
  localparam logic [PerfCounters-1:0] SingleStep = (PerfCounters'(1) << PerfCyclesBuild)
      | (PerfCounters'(1) << PerfCyclesSample) | (PerfCounters'(1) << PerfCyclesGroup)
      | (PerfCounters'(1) << PerfCyclesFinish) | (PerfCounters'(1) << PerfCacheHits)
      | (PerfCounters'(1) << PerfCacheMisses) | (PerfCounters'(1) << PerfIterations)
      | (PerfCounters'(1) << PerfCyclesJob);

  // clear and wait count as build, drain as finish
  function automatic step_t phase_step(phase_e phase, logic rd_beat, logic [5:0] wr_bytes,
                                       logic [EvalBits-1:0] evals, logic hit, logic miss,
                                       logic iteration);
    logic           counting;
    logic           build;
    logic           sample;
    logic           group;
    logic           finish;
    logic [StepBits-1:0] read_bytes;
    logic [StepBits-1:0] write_bytes;
    step_t          step;

    counting = (phase != PhaseIdle);
    build = (phase == PhaseClear) || (phase == PhaseBuild) || (phase == PhaseWait);
    sample = (phase == PhaseSample);
    group = (phase == PhaseGroup);
    finish = (phase == PhaseFinish) || (phase == PhaseDrain);
    read_bytes = rd_beat ? StepBits'(BeatBytes) : '0;
    write_bytes = StepBits'(wr_bytes);

    step = '0;
    step[PerfCyclesBuild] = StepBits'(build);
    step[PerfCyclesSample] = StepBits'(sample);
    step[PerfCyclesGroup] = StepBits'(group);
    step[PerfCyclesFinish] = StepBits'(finish);
    step[PerfReadBuild] = build ? read_bytes : '0;
    step[PerfReadSample] = sample ? read_bytes : '0;
    step[PerfReadGroup] = group ? read_bytes : '0;
    step[PerfWriteBuild] = build ? write_bytes : '0;
    step[PerfWriteSample] = sample ? write_bytes : '0;
    step[PerfWriteGroup] = group ? write_bytes : '0;
    step[PerfWriteFinish] = finish ? write_bytes : '0;
    step[PerfDistEvals] = counting ? StepBits'(evals) : '0;
    step[PerfCacheHits] = StepBits'(hit && counting);
    step[PerfCacheMisses] = StepBits'(miss && counting);
    step[PerfIterations] = StepBits'(iteration && counting);
    step[PerfCyclesJob] = StepBits'(counting);
    return step;
  endfunction

  // the upper bits are incremented apart from the narrow step add, whose carry only picks between
  // the two. This keeps the full carry chain out of the cycle.
  function automatic logic [CounterBits-1:0] count_add(logic [CounterBits-1:0] count,
                                                       logic [StepBits-1:0] step, logic carry);
    logic [StepBits:0] low_sum;
    logic [CounterBits-StepBits-1:0] high;
    logic [CounterBits-StepBits-1:0] high_up;

    low_sum = {1'b0, count[StepBits-1:0]} + {1'b0, step} + (StepBits + 1)'(carry);
    high = count[CounterBits-1:StepBits];
    high_up = high + 1'b1;
    return {low_sum[StepBits] ? high_up : high, low_sum[StepBits-1:0]};
  endfunction

  // slot events
  step_t bld_step;
  step_t smp_step;

  assign bld_step = phase_step(bld_phase_i, rd_beat_bld_i, wr_bytes_bld_i, '0, 1'b0, 1'b0, 1'b0);
  assign smp_step = phase_step(smp_phase_i, rd_beat_smp_i, wr_bytes_smp_i, dist_evals_i,
                               cache_hit_i, cache_miss_i, iteration_i);

  logic                    bld_start_q;
  logic                    handoff_q;
  step_t                   bld_step_q;
  step_t                   smp_step_q;
  logic [PerfCounters-1:0] bld_step_on_q;
  logic [PerfCounters-1:0] smp_step_on_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bld_start_q <= 1'b0;
      handoff_q <= 1'b0;
      bld_step_q <= '0;
      smp_step_q <= '0;
      bld_step_on_q <= '0;
      smp_step_on_q <= '0;
    end else begin
      bld_start_q <= bld_start_i;
      handoff_q <= handoff_i;
      bld_step_q <= bld_step;
      smp_step_q <= smp_step;
      for (int i = 0; i < PerfCounters; i++) begin
        bld_step_on_q[i] <= (bld_step[i] != '0);
        smp_step_on_q[i] <= (smp_step[i] != '0);
      end
    end
  end

  // build, sample and visible sets
  // the visible set takes the sample set with its registered step, and the single events of the
  // completion cycle itself as carry, so that its values are final at the completion edge
  count_t bld_q;
  count_t smp_q;
  count_t perf_q;
  count_t bld_next;
  count_t smp_next;
  count_t smp_final;

  always_comb begin
    for (int i = 0; i < PerfCounters; i++) begin
      bld_next[i] = count_add(bld_q[i], bld_step_q[i], 1'b0);
      smp_next[i] = count_add(smp_q[i], smp_step_q[i], 1'b0);
      smp_final[i] = count_add(smp_q[i], smp_step_q[i], SingleStep[i] && smp_step[i][0]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bld_q <= '0;
      smp_q <= '0;
      perf_q <= '0;
    end else begin
      for (int i = 0; i < PerfCounters; i++) begin
        if (bld_start_q) begin
          bld_q[i] <= CounterBits'(bld_step_q[i]);
        end else if (bld_step_on_q[i]) begin
          bld_q[i] <= bld_next[i];
        end

        if (handoff_q) begin
          smp_q[i] <= bld_next[i];
        end else if (smp_step_on_q[i]) begin
          smp_q[i] <= smp_next[i];
        end

        if (cpl_done_i) begin
          perf_q[i] <= smp_final[i];
        end
      end
    end
  end

  if (BeatBytes >= 2 ** StepBits || EvalBits > StepBits) begin : g_step_check
    $error("counter step wider than StepBits");
  end

  assign perf_o = perf_q;

`ifndef SYNTHESIS
  a_accept_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == QRun && !qreqn_sync && !idle |=> state_q == QDenied);
  a_one_answer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(qdeny_o && !qacceptn_o));
  a_stopped_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    qstopped_o |-> !jobs_held_i && !desc_pending_i && !rd_pending_i && !wr_pending_i);
  a_stay_stopped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == QStopped && !qreqn_sync |=> state_q == QStopped);
  a_stay_denied :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == QDenied && !qreqn_sync |=> state_q == QDenied);
  a_visible_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !cpl_done_i |=> $stable(perf_q));
  a_sample_frozen :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !handoff_q && smp_step_q == '0 |=> $stable(smp_q));
  a_build_frozen :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !bld_start_q && bld_step_q == '0 |=> $stable(bld_q));
  // a job starts building only after the previous one has left the build slot
  a_start_after_handoff :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(bld_start_i && handoff_i));
  // the sample set takes the build set a cycle after the handoff, so the sample slot must be
  // idle at the handoff and its record come two cycles later at the earliest
  a_handoff_to_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) handoff_i |-> smp_phase_i == PhaseIdle);
  a_record_after_handoff :
  assert property (@(posedge clk_i) disable iff (!rst_ni) handoff_i |=> !cpl_done_i);
  // wide steps never fall in the completion cycle, since the record is the job's last write
  for (genvar i = 0; i < PerfCounters; i++) begin : g_final_single
    if (!SingleStep[i]) begin : g_wide
      a_final_single :
      assert property (@(posedge clk_i) disable iff (!rst_ni) cpl_done_i |-> smp_step[i] == '0);
    end
  end
  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        qreqn_sync,
        jobs_held_i,
        desc_pending_i,
        rd_pending_i,
        wr_pending_i,
        regs_busy_i,
        axil_pending_i,
        bld_start_i,
        handoff_i,
        cpl_done_i,
        bld_phase_i,
        smp_phase_i
      }
  ));

  // cover points
  cp_qch_deny_job :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == QRun && !qreqn_sync && jobs_held_i);
  cp_qch_deny_desc :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == QRun && !qreqn_sync && desc_pending_i);
  cp_qch_deny_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == QRun && !qreqn_sync && wr_pending_i);
  cp_qch_accept :
  cover property (@(posedge clk_i) disable iff (!rst_ni) state_q == QRun && !qreqn_sync && idle);
`endif

endmodule
