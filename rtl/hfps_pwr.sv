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
    input  logic job_active_i,
    input  logic wr_pending_i,
    input  logic rd_pending_i,
    output logic fetch_block_o,
    output logic qstopped_o,

    // clock enables
    input  logic [Units-1:0] unit_busy_i,
    input  logic [Units-1:0] unit_wake_i,
    output logic [Units-1:0] unit_en_o,

    // performance events
    input  logic                  job_start_i,
    input  phase_e                phase_i,
    input  logic                  rd_beat_i,
    input  logic   [         5:0] wr_bytes_i,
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

  assign idle = !job_active_i && !desc_pending_i && !rd_pending_i && !wr_pending_i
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
  assign qactive_o = job_active_i || desc_pending_i || rd_pending_i || wr_pending_i || regs_busy_i
                  || axil_pending_i;

  assign fetch_block_o = !qreqn_sync || (state_q != QRun);

  // clock-gate enables
  // every unit clock runs during reset, so that a flop whose asynchronous reset saw no edge after
  // power-up still takes its reset value at a clock edge
  assign unit_en_o = unit_busy_i | unit_wake_i | {Units{!rst_ni}};

  // each counter's step is registered, so the counters run a cycle behind
  localparam int unsigned StepBits = 8;

  logic                                  job_start_q;
  logic                                  counting_q;
  logic [PerfCounters-1:0][StepBits-1:0] step_q;
  logic [PerfCounters-1:0]               step_on_q;
  logic [PerfCounters-1:0][StepBits-1:0] step;
  logic                                  counting;
  logic                                  phase_build;
  logic                                  phase_sample;
  logic                                  phase_group;
  logic                                  phase_finish;
  logic [    StepBits-1:0]               read_bytes;
  logic [    StepBits-1:0]               write_bytes;

  // clear counts as build
  assign counting = (phase_i != PhaseIdle);
  assign phase_build = (phase_i == PhaseClear) || (phase_i == PhaseBuild);
  assign phase_sample = (phase_i == PhaseSample);
  assign phase_group = (phase_i == PhaseGroup);
  assign phase_finish = (phase_i == PhaseFinish) || (phase_i == PhaseDrain);
  assign read_bytes = rd_beat_i ? StepBits'(BeatBytes) : '0;
  assign write_bytes = StepBits'(wr_bytes_i);

  always_comb begin
    step = '0;
    step[PerfCyclesBuild] = StepBits'(phase_build);
    step[PerfCyclesSample] = StepBits'(phase_sample);
    step[PerfCyclesGroup] = StepBits'(phase_group);
    step[PerfCyclesFinish] = StepBits'(phase_finish);
    step[PerfReadBuild] = phase_build ? read_bytes : '0;
    step[PerfReadSample] = phase_sample ? read_bytes : '0;
    step[PerfReadGroup] = phase_group ? read_bytes : '0;
    step[PerfWriteBuild] = phase_build ? write_bytes : '0;
    step[PerfWriteSample] = phase_sample ? write_bytes : '0;
    step[PerfWriteGroup] = phase_group ? write_bytes : '0;
    step[PerfWriteFinish] = phase_finish ? write_bytes : '0;
    step[PerfDistEvals] = counting ? StepBits'(dist_evals_i) : '0;
    step[PerfCacheHits] = StepBits'(cache_hit_i && counting);
    step[PerfCacheMisses] = StepBits'(cache_miss_i && counting);
    step[PerfIterations] = StepBits'(iteration_i && counting);
    step[PerfCyclesJob] = StepBits'(counting);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_start_q <= 1'b0;
      counting_q <= 1'b0;
      step_q <= '0;
      step_on_q <= '0;
    end else begin
      job_start_q <= job_start_i;
      counting_q <= counting;
      step_q <= step;
      for (int i = 0; i < PerfCounters; i++) begin
        step_on_q[i] <= (step[i] != '0);
      end
    end
  end

  // performance counters
  // the upper bits are incremented apart from the narrow step add, whose carry only picks between
  // the two. This keeps the full carry chain out of the cycle.
  logic [PerfCounters-1:0][CounterBits-1:0] perf_q;
  logic [PerfCounters-1:0][CounterBits-1:0] perf_next;
  logic [PerfCounters-1:0][StepBits:0] low_sum;
  logic [PerfCounters-1:0][CounterBits-StepBits-1:0] high;
  logic [PerfCounters-1:0][CounterBits-StepBits-1:0] high_up;

  always_comb begin
    for (int i = 0; i < PerfCounters; i++) begin
      low_sum[i] = {1'b0, perf_q[i][StepBits-1:0]} + {1'b0, step_q[i]};
      high[i] = perf_q[i][CounterBits-1:StepBits];
      high_up[i] = high[i] + 1'b1;
      perf_next[i] = {low_sum[i][StepBits] ? high_up[i] : high[i], low_sum[i][StepBits-1:0]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perf_q <= '0;
    end else begin
      for (int i = 0; i < PerfCounters; i++) begin
        if (job_start_q) begin
          perf_q[i] <= CounterBits'(step_q[i]);
        end else if (step_on_q[i]) begin
          perf_q[i] <= perf_next[i];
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
    qstopped_o |-> !job_active_i && !desc_pending_i && !rd_pending_i && !wr_pending_i);
  a_stay_stopped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == QStopped && !qreqn_sync |=> state_q == QStopped);
  a_stay_denied :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == QDenied && !qreqn_sync |=> state_q == QDenied);
  a_frozen_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !counting_q && !job_start_q |=> $stable(
      perf_q
  ));
  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        qreqn_sync,
        job_active_i,
        desc_pending_i,
        rd_pending_i,
        wr_pending_i,
        regs_busy_i,
        axil_pending_i,
        job_start_i,
        phase_i
      }
  ));

  // cover points
  cp_qch_deny_job :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == QRun && !qreqn_sync && job_active_i);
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
