// reset sampled by disable iff
/* verilator lint_off SYNCASYNCNET */
module hfps_seq_record #(
    parameter type cpl_t = hfps_pkg::cpl_t
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  hfps_seq_pkg::state_e                           state_i,
    input  hfps_seq_pkg::state_e                           state_next_i,
    input  logic                                           fatal_i,
    input  logic                                           fatal_seen_i,
    input  hfps_pkg::status_e                              fatal_status_i,
    input  logic                                           handoff_i,
    input  logic                 [                   31:0] cycles_i,
    input  logic                 [                   31:0] tag_i,
    input  logic                 [hfps_pkg::CountBits-1:0] m_i,
    input  hfps_pkg::status_e                              ctx_status_i,
    input  logic                 [hfps_pkg::CountBits-1:0] admitted_i,
    input  logic                 [hfps_pkg::CountBits-1:0] crop_i,
    input  logic                 [hfps_pkg::CountBits-1:0] nan_i,
    input  hfps_pkg::bus_err_t                             ctx_bus_err_i,
    input  hfps_pkg::bus_err_t                             smp_bus_err_i,
    input  logic                                           wr_pending_i,
    input  logic                                           smp_valid_i,
    output logic                                           commit_o,
    output logic                                           cpl_valid_o,
    input  logic                                           cpl_ready_i,
    output cpl_t                                           cpl_o,
    output hfps_pkg::bus_err_t                             cpl_buserr_o
);

  import hfps_pkg::*;
  import hfps_seq_pkg::*;

  localparam int unsigned WordBits = 32;
  localparam int unsigned HalfBits = WordBits / 2;

  status_e                 final_status;
  bus_err_t                first_err;
  logic                    error_job;
  logic                    finish_ok;
  logic                    finish_ok_q;
  logic                    finish_ok_2q;
  logic                    commit;
  logic                    commit_q;
  logic                    job_cycle_q;
  logic     [WordBits-1:0] cycles_q;
  logic     [  HalfBits:0] cycles_low_next;
  logic     [HalfBits-1:0] cycles_high_next;
  logic                    cpl_valid_q;
  cpl_t                    cpl_q;
  bus_err_t                cpl_buserr_q;

  // completion status
  assign error_job = (ctx_status_i != StatusOk);

  always_comb begin
    if (fatal_seen_i) begin
      final_status = fatal_status_i;
    end else if (error_job) begin
      final_status = ctx_status_i;
    end else if ((crop_i != '0) || (nan_i != '0)) begin
      final_status = StatusOkDrops;
    end else begin
      final_status = StatusOk;
    end
  end

  // a job that failed before the sample slot never cleared the slot's error capture
  always_comb begin
    if (ctx_bus_err_i.valid) begin
      first_err = ctx_bus_err_i;
    end else if (!error_job && smp_bus_err_i.valid) begin
      first_err = smp_bus_err_i;
    end else begin
      first_err = '0;
    end
  end

  assign finish_ok = !wr_pending_i && cpl_ready_i && !smp_valid_i;
  // the commit needs two finished cycles in a row and is registered, which keeps the late
  // pending inputs off the fatal path
  assign commit = commit_q;

  // job cycles, upper half by carry select
  assign cycles_low_next = {1'b0, cycles_q[HalfBits-1:0]} + 1'b1;
  assign cycles_high_next = cycles_q[WordBits-1:HalfBits] + 1'b1;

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

      if (handoff_i) begin
        cycles_q <= cycles_i;
      end else if (job_cycle_q && !commit) begin
        cycles_q[HalfBits-1:0] <= cycles_low_next[HalfBits-1:0];
        if (cycles_low_next[HalfBits]) begin
          cycles_q[WordBits-1:HalfBits] <= cycles_high_next;
        end
      end
    end
  end

  // status commit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_valid_q <= 1'b0;
      cpl_q <= '0;
      cpl_buserr_q <= '0;
    end else begin
      if (cpl_valid_q && cpl_ready_i) begin
        cpl_valid_q <= 1'b0;
      end
      // a commit comes only in StFinish and masks the fatal cause, so it loads the record alone
      if (commit) begin
        cpl_valid_q <= 1'b1;
        cpl_buserr_q <= first_err;
        cpl_q <= '0;
        cpl_q.tag <= tag_i;
        cpl_q.status <= final_status;
        cpl_q.admitted <= WordBits'(admitted_i);
        cpl_q.crop_drops <= WordBits'(crop_i);
        cpl_q.nan_drops <= WordBits'(nan_i);
        cpl_q.samples <= (final_status == StatusOk || final_status == StatusOkDrops)
                       ? WordBits'(m_i) : '0;
        cpl_q.cycles <= cycles_q;
        if (final_status == StatusBusError) begin
          cpl_q.client   <= first_err.client;
          cpl_q.err_addr <= first_err.addr[WordBits-1:0];
        end
      end
    end
  end

  assign commit_o = commit;
  assign cpl_valid_o = cpl_valid_q;
  assign cpl_o = cpl_q;
  assign cpl_buserr_o = cpl_buserr_q;

`ifndef SYNTHESIS
  a_cpl_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_valid_o && !cpl_ready_i |=> cpl_valid_o && $stable(
      cpl_o
  ) && $stable(
      cpl_buserr_o
  ));
  a_cpl_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_i == StCplWait |-> $stable(
      cpl_o
  ) && $stable(
      cpl_buserr_o
  ));
  a_commit_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    commit == ((state_i == StFinish) && finish_ok_q && finish_ok_2q));
  a_commit_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit |-> state_i == StFinish && !fatal_i);
  a_job_cycle_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_cycle_q == (state_i != StIdle && !cpl_valid_q && state_i != StCplWait));
  a_bus_error_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    commit && state_i == StFinish && !fatal_i && final_status == StatusBusError && !error_job
    |-> first_err.valid);
`endif

endmodule
