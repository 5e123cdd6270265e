// reset sampled by disable iff
/* verilator lint_off SYNCASYNCNET */
module hfps_seq_fatal (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  hfps_seq_pkg::state_e state_i,
    input  logic                 error_job_i,
    input  logic                 job_take_i,
    input  logic                 commit_i,
    input  logic                 abort_i,
    // for the register block
    /* verilator lint_off UNUSEDSIGNAL */
    input  hfps_pkg::bus_err_t   bus_err_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                 bld_fault_i,
    input  hfps_pkg::status_e    bld_status_i,
    input  logic                 mem_idle_i,
    input  logic                 ing_busy_i,
    input  logic                 bld_busy_i,
    input  logic                 cache_busy_i,
    input  logic                 out_busy_i,
    output logic                 fatal_o,
    output logic                 fatal_seen_o,
    output hfps_pkg::status_e    fatal_status_o,
    output hfps_pkg::client_e    fatal_client_o,
    output logic                 drained_o
);

  import hfps_pkg::*;
  import hfps_seq_pkg::*;

  logic    running;
  logic    bus_fatal;
  logic    build_fatal;
  logic    cause;
  logic    cause_q;
  status_e cause_status_q;
  client_e cause_client_q;
  logic    fatal;
  logic    fatal_q;
  status_e fatal_status_q;
  client_e fatal_client_q;
  logic    drain_armed_q;
  logic    drained_q;

  // fatal causes
  always_comb begin
    unique case (state_i)
      StIdle, StCpl, StCplWait, StDrain, StDrainClear, StDrainWait: running = 1'b0;
      default: running = !error_job_i;
    endcase
  end

  // the error flag of the previous job is cleared with the units, so it is not looked at then
  assign bus_fatal = bus_err_i.valid && (bus_err_i.client != ClientDesc) && (state_i != StClear)
                  && (state_i != StClearWait);
  assign build_fatal = bld_fault_i && (state_i != StClear) && (state_i != StClearWait);

  // a cause is registered before it acts, to keep the inputs off the fatal fan-out, so a cause
  // in the cycle before the commit is ignored
  assign cause = running && !fatal_q && !fatal && !commit_i
              && (bus_fatal || build_fatal || abort_i);
  assign fatal = cause_q && running && !commit_i;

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

  // cause for completion record
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fatal_q <= 1'b0;
      fatal_status_q <= StatusOk;
      fatal_client_q <= ClientDesc;
    end else if (fatal) begin
      fatal_q <= 1'b1;
      fatal_status_q <= cause_status_q;
      if (cause_status_q == StatusBusError) begin
        fatal_client_q <= cause_client_q;
      end
    end else if ((state_i == StIdle) && job_take_i) begin
      fatal_q <= 1'b0;
      fatal_client_q <= ClientDesc;
    end
  end

  // the drain ends once every client is empty under discard and the port idle in the same
  // cycle, sampled from the second drain cycle on because a client may register its discard
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_armed_q <= 1'b0;
      drained_q <= 1'b0;
    end else begin
      drain_armed_q <= (state_i == StDrain) && !drained_q;
      drained_q <= drain_armed_q && (state_i == StDrain) && mem_idle_i && !ing_busy_i
                && !bld_busy_i && !cache_busy_i && !out_busy_i;
    end
  end

  assign fatal_o = fatal;
  assign fatal_seen_o = fatal_q;
  assign fatal_status_o = fatal_status_q;
  assign fatal_client_o = fatal_client_q;
  assign drained_o = drained_q;

`ifndef SYNTHESIS
  a_fatal_running :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fatal |-> running && !fatal_q);
  a_fatal_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fatal |=> !fatal);
`endif

endmodule
