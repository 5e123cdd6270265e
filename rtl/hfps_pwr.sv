module hfps_pwr
  import hfps_pkg::*;
#(
    // the parameter shadows the package default on purpose
    /* verilator lint_off VARHIDDEN */
    parameter cfg_t CFG = hfps_pkg::CFG,
    /* verilator lint_on VARHIDDEN */
    localparam int unsigned EvalBits = $clog2(CFG.lanes) + 1
) (
    input logic clk_i,
    // the assertions sample the reset to disable themselves
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // q-channel
    input  logic qreqn_i,
    output logic qacceptn_o,
    output logic qdeny_o,
    output logic qactive_o,

    // activity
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

  // feeds the clock-gate latches, so it stays combinational
  // every unit clock runs during reset, so that a flop whose asynchronous reset saw no edge after
  // power-up still takes its reset value at a clock edge
  assign unit_en_o = unit_busy_i | unit_wake_i | {Units{!rst_ni}};

  // events and the phase decode are registered, so the counters run a cycle behind
  logic                job_start_q;
  logic                counting_q;
  logic                phase_build_q;
  logic                phase_sample_q;
  logic                phase_group_q;
  logic                phase_finish_q;
  logic                rd_beat_q;
  logic [         5:0] wr_bytes_q;
  logic [EvalBits-1:0] dist_evals_q;
  logic                cache_hit_q;
  logic                cache_miss_q;
  logic                iteration_q;
  logic                counting;

  assign counting = (phase_i != PhaseIdle);

  // clear counts as build, drain as finish
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_start_q <= 1'b0;
      counting_q <= 1'b0;
      phase_build_q <= 1'b0;
      phase_sample_q <= 1'b0;
      phase_group_q <= 1'b0;
      phase_finish_q <= 1'b0;
      rd_beat_q <= 1'b0;
      wr_bytes_q <= '0;
      dist_evals_q <= '0;
      cache_hit_q <= 1'b0;
      cache_miss_q <= 1'b0;
      iteration_q <= 1'b0;
    end else begin
      job_start_q <= job_start_i;
      counting_q <= counting;
      phase_build_q <= (phase_i == PhaseClear) || (phase_i == PhaseBuild);
      phase_sample_q <= (phase_i == PhaseSample);
      phase_group_q <= (phase_i == PhaseGroup);
      phase_finish_q <= (phase_i == PhaseFinish) || (phase_i == PhaseDrain);
      rd_beat_q <= rd_beat_i && counting;
      wr_bytes_q <= counting ? wr_bytes_i : '0;
      dist_evals_q <= counting ? dist_evals_i : '0;
      cache_hit_q <= cache_hit_i && counting;
      cache_miss_q <= cache_miss_i && counting;
      iteration_q <= iteration_i && counting;
    end
  end

  // performance counters
  logic [PerfCounters-1:0][CounterBits-1:0] perf_q;
  logic [PerfCounters-1:0][CounterBits-1:0] step;
  logic [ CounterBits-1:0]                  read_bytes;
  logic [ CounterBits-1:0]                  write_bytes;

  assign read_bytes  = rd_beat_q ? BeatBytes : '0;
  assign write_bytes = CounterBits'(wr_bytes_q);

  always_comb begin
    step = '0;
    step[PerfCyclesBuild] = CounterBits'(phase_build_q);
    step[PerfCyclesSample] = CounterBits'(phase_sample_q);
    step[PerfCyclesGroup] = CounterBits'(phase_group_q);
    step[PerfCyclesFinish] = CounterBits'(phase_finish_q);
    step[PerfReadBuild] = phase_build_q ? read_bytes : '0;
    step[PerfReadSample] = phase_sample_q ? read_bytes : '0;
    step[PerfReadGroup] = phase_group_q ? read_bytes : '0;
    step[PerfWriteBuild] = phase_build_q ? write_bytes : '0;
    step[PerfWriteSample] = phase_sample_q ? write_bytes : '0;
    step[PerfWriteGroup] = phase_group_q ? write_bytes : '0;
    step[PerfWriteFinish] = phase_finish_q ? write_bytes : '0;
    step[PerfDistEvals] = CounterBits'(dist_evals_q);
    step[PerfCacheHits] = CounterBits'(cache_hit_q);
    step[PerfCacheMisses] = CounterBits'(cache_miss_q);
    step[PerfIterations] = CounterBits'(iteration_q);
    step[PerfCyclesJob] = CounterBits'(counting_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perf_q <= '0;
    end else begin
      for (int i = 0; i < PerfCounters; i++) begin
        if (job_start_q) begin
          perf_q[i] <= step[i];
        end else if (step[i] != '0) begin
          perf_q[i] <= perf_q[i] + step[i];
        end
      end
    end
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
