// reset sampled by disable iff
/* verilator lint_off SYNCASYNCNET */
module hfps_seq_fatal (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              running_i,
    input  logic              clearing_i,
    input  logic              draining_i,
    input  logic              start_i,
    input  logic              commit_i,
    input  logic              abort_i,
    input  logic              bus_err_i,
    input  logic              fault_i,
    input  hfps_pkg::status_e fault_status_i,
    input  logic              idle_i,
    input  logic              busy_i,
    output logic              cause_o,
    output logic              fatal_o,
    output logic              fatal_seen_o,
    output hfps_pkg::status_e fatal_status_o,
    output logic              drained_o
);

  import hfps_pkg::*;

  logic    bus_fatal;
  logic    fault_fatal;
  logic    cause;
  logic    cause_q;
  status_e cause_status_q;
  logic    fatal;
  logic    fatal_q;
  status_e fatal_status_q;
  logic    drain_armed_q;
  logic    drained_q;

  // the error capture and the builder's fault still show the previous job in the cycle of the
  // clear pulse, so they are not looked at then
  assign bus_fatal = bus_err_i && !clearing_i;
  assign fault_fatal = fault_i && !clearing_i;

  // a cause is registered before it acts, to keep the inputs off the fatal fan-out, so a cause
  // in the cycle before the commit is ignored
  assign cause = running_i && !fatal_q && !fatal && !commit_i
              && (bus_fatal || fault_fatal || abort_i);
  assign fatal = cause_q && running_i && !commit_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cause_q <= 1'b0;
      cause_status_q <= StatusOk;
    end else begin
      cause_q <= cause;
      if (bus_fatal) begin
        cause_status_q <= StatusBusError;
      end else if (fault_fatal) begin
        cause_status_q <= fault_status_i;
      end else begin
        cause_status_q <= StatusAborted;
      end
    end
  end

  // cause for completion record
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fatal_q <= 1'b0;
      fatal_status_q <= StatusOk;
    end else if (fatal) begin
      fatal_q <= 1'b1;
      fatal_status_q <= cause_status_q;
    end else if (start_i) begin
      fatal_q <= 1'b0;
    end
  end

  // the drain ends once every client is empty under discard and the port idle in the same
  // cycle, sampled from the second drain cycle on because a client may register its discard
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_armed_q <= 1'b0;
      drained_q <= 1'b0;
    end else begin
      drain_armed_q <= draining_i && !drained_q;
      drained_q <= drain_armed_q && draining_i && idle_i && !busy_i;
    end
  end

  assign cause_o = cause;
  assign fatal_o = fatal;
  assign fatal_seen_o = fatal_q;
  assign fatal_status_o = fatal_status_q;
  assign drained_o = drained_q;

`ifndef SYNTHESIS
  a_fatal_running :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fatal |-> running_i && !fatal_q);
  a_fatal_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fatal |=> !fatal);
  a_no_start_in_fatal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fatal |-> !start_i);
`endif

endmodule
