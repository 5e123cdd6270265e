// reset sampled by disable iff
/* verilator lint_off SYNCASYNCNET */
module hfps_seq_record #(
    parameter type job_t = hfps_pkg::job_t,
    parameter type cpl_t = hfps_pkg::cpl_t
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  hfps_seq_pkg::state_e                           state_i,
    input  hfps_seq_pkg::state_e                           state_next_i,
    input  logic                                           fatal_i,
    input  logic                                           fatal_seen_i,
    input  hfps_pkg::status_e                              fatal_status_i,
    input  hfps_pkg::client_e                              fatal_client_i,
    input  logic                                           job_start_i,
    // only some fields read
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_t                                           job_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                           error_job_i,
    input  logic                                           few_points_i,
    input  logic                 [hfps_pkg::CountBits-1:0] admitted_i,
    input  logic                 [hfps_pkg::CountBits-1:0] crop_i,
    input  logic                 [hfps_pkg::CountBits-1:0] nan_i,
    input  logic                 [  hfps_pkg::WrPorts-1:0] wr_pending_i,
    input  logic                                           smp_valid_i,
    output logic                                           commit_o,
    output logic                                           cpl_valid_o,
    input  logic                                           cpl_ready_i,
    output cpl_t                                           cpl_o
);

  import hfps_pkg::*;
  import hfps_seq_pkg::*;

  localparam int unsigned WordBits = 32;

  status_e                final_status;
  logic                   finish_ok;
  logic                   finish_ok_q;
  logic                   finish_ok_2q;
  logic                   commit;
  logic                   commit_q;
  logic                   job_cycle_q;
  logic    [WordBits-1:0] cycles_q;
  logic                   cpl_valid_q;
  cpl_t                   cpl_q;

  // completion status
  always_comb begin
    if (fatal_seen_i) begin
      final_status = fatal_status_i;
    end else if (error_job_i) begin
      final_status = status_e'(job_i.status);
    end else if (few_points_i) begin
      final_status = StatusFewPoints;
    end else if ((crop_i != '0) || (nan_i != '0)) begin
      final_status = StatusOkDrops;
    end else begin
      final_status = StatusOk;
    end
  end

  assign finish_ok = (wr_pending_i == '0) && cpl_ready_i && !smp_valid_i;
  // the commit needs two finished cycles in a row and is registered, which keeps the late
  // pending inputs off the fatal path
  assign commit = commit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      finish_ok_q <= 1'b0;
      finish_ok_2q <= 1'b0;
      commit_q <= 1'b0;
      job_cycle_q <= 1'b0;
      cycles_q <= '0;
    end else begin
      commit_q <= (state_next_i == StFinish) && finish_ok && finish_ok_q;
      job_cycle_q <= (state_next_i != StIdle) && (state_next_i != StCpl)
                  && (state_next_i != StCplWait);
      finish_ok_q <= finish_ok;
      finish_ok_2q <= finish_ok_q;

      if (job_start_i) begin
        cycles_q <= WordBits'(job_cycle_q && !commit);
      end else if (job_cycle_q && !commit) begin
        cycles_q <= cycles_q + 1'b1;
      end
    end
  end

  // status commit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_valid_q <= 1'b0;
      cpl_q <= '0;
    end else begin
      if (cpl_valid_q && cpl_ready_i) begin
        cpl_valid_q <= 1'b0;
      end
      if (!fatal_i && (state_i == StFinish) && commit) begin
        cpl_valid_q <= 1'b1;
        cpl_q <= '0;
        cpl_q.tag <= job_i.tag;
        cpl_q.status <= final_status;
        cpl_q.client <= (fatal_seen_i && fatal_status_i == StatusBusError) ? fatal_client_i
                                                                            : ClientDesc;
        cpl_q.admitted <= WordBits'(admitted_i);
        cpl_q.crop_drops <= WordBits'(crop_i);
        cpl_q.nan_drops <= WordBits'(nan_i);
        cpl_q.samples <= (final_status == StatusOk || final_status == StatusOkDrops)
                       ? WordBits'(job_i.m) : '0;
        cpl_q.cycles <= job_start_i ? '0 : cycles_q;
      end
    end
  end

  assign commit_o = commit;
  assign cpl_valid_o = cpl_valid_q;
  assign cpl_o = cpl_q;

`ifndef SYNTHESIS
  a_cpl_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_valid_o && !cpl_ready_i |=> cpl_valid_o && $stable(
      cpl_o
  ));
  a_cpl_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_i == StCplWait |-> $stable(cpl_o));
  a_commit_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    commit == ((state_i == StFinish) && finish_ok_q && finish_ok_2q));
  a_job_cycle_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_cycle_q == (state_i != StIdle && !cpl_valid_q && state_i != StCplWait));
`endif

endmodule
