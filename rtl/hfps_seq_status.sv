module hfps_seq_status #(
    parameter type seq_status_t = hfps_pkg::seq_status_t
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  hfps_seq_pkg::bstate_e                          bld_state_next_i,
    input  hfps_seq_pkg::state_e                           smp_state_next_i,
    input  hfps_pkg::phase_e                               smp_phase_next_i,
    input  logic                                           job_take_i,
    input  logic                  [                  31:0] job_tag_i,
    input  logic                  [                  31:0] bld_tag_i,
    input  logic                                           handoff_i,
    input  logic                  [                  31:0] ctx_tag_i,
    input  logic                  [                  31:0] smp_tag_i,
    input  logic                                           ctx_fetch_error_i,
    input  logic                  [hfps_pkg::AddrBits-1:0] ctx_dist_addr_i,
    output logic                                           iteration_clear_o,
    output seq_status_t                                    status_o
);

  import hfps_pkg::*;
  import hfps_seq_pkg::*;

  typedef enum logic [1:0] {
    OwnerNone,
    OwnerBuild,
    OwnerSample
  } owner_e;

  logic               bld_busy_d;
  logic               bld_started_d;
  logic               smp_busy_d;
  phase_e             bld_phase_d;
  logic        [31:0] bld_tag_d;
  logic        [31:0] smp_tag_d;
  owner_e             owner_d;
  owner_e             owner_q;
  seq_status_t        status_q;

  assign bld_busy_d = (bld_state_next_i != BIdle);
  assign bld_started_d = bld_busy_d && (bld_state_next_i != BSerial);
  assign smp_busy_d = (smp_state_next_i != StIdle);
  assign bld_phase_d = bld_phase_of(bld_state_next_i);
  assign bld_tag_d = job_take_i ? job_tag_i : bld_tag_i;
  assign smp_tag_d = handoff_i ? ctx_tag_i : smp_tag_i;

  // the oldest started job is the one in the sample slot, if any
  always_comb begin
    if (smp_busy_d) begin
      owner_d = OwnerSample;
    end else if (bld_started_d) begin
      owner_d = OwnerBuild;
    end else begin
      owner_d = OwnerNone;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_q  <= OwnerNone;
      status_q <= '0;
    end else begin
      owner_q <= owner_d;
      status_q.active <= (owner_d != OwnerNone);
      status_q.paused <= (smp_state_next_i == StPaused);
      status_q.phase <= smp_busy_d ? smp_phase_next_i : job_phase_of(bld_phase_d);
      status_q.bld_busy <= bld_busy_d;
      status_q.bld_serial <= (bld_state_next_i == BSerial);
      status_q.bld_phase <= bld_phase_d;
      status_q.smp_busy <= smp_busy_d;
      status_q.bld_tag <= bld_tag_d;
      if (owner_d == OwnerSample) begin
        status_q.tag <= smp_tag_d;
      end else if (owner_d == OwnerBuild) begin
        status_q.tag <= bld_tag_d;
      end
      if (handoff_i) begin
        status_q.dbg_dist_addr <= ctx_fetch_error_i ? '0 : ctx_dist_addr_i;
      end
    end
  end

  // a job that becomes the oldest one in the build slot is always a new one, since a job leaves
  // the build slot only for the sample slot
  assign iteration_clear_o = (owner_d == OwnerBuild) && (owner_q != OwnerBuild);
  assign status_o = status_q;

`ifndef SYNTHESIS
  a_active_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    status_q.active == (owner_q != OwnerNone));
  a_serial_waits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    status_q.bld_serial |-> status_q.bld_busy && status_q.bld_phase == PhaseWait);
`endif

endmodule
