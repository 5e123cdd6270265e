module hfps_mport_error
  import hfps_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    parameter  cfg_t                          CFG            = hfps_pkg::CFG,
    /* verilator lint_on VARHIDDEN */
    localparam int unsigned                   ClientCodeBits = CFG.id_bits - CFG.lid_bits,
    localparam int unsigned                   ClientCodes    = 1 << ClientCodeBits,
    parameter  logic        [ClientCodes-1:0] CLIENTS        = '1
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          clear_i,
    input  logic                          r_bus_valid_i,
    input  logic                          r_bus_fail_i,
    input  logic     [ClientCodeBits-1:0] r_bus_client_i,
    input  logic                          b_bus_valid_i,
    input  logic                          b_bus_fail_i,
    input  logic     [ClientCodeBits-1:0] b_bus_client_i,
    input  logic                          r_out_fire_i,
    input  logic                          r_out_fail_i,
    input  logic     [ClientCodeBits-1:0] r_out_client_i,
    input  logic                          r_ret_valid_i,
    input  logic     [ClientCodeBits-1:0] r_ret_client_i,
    input  logic     [               1:0] r_ret_resp_i,
    input  logic                          r_ret_first_i,
    input  logic                          b_valid_i,
    input  logic     [ClientCodeBits-1:0] b_client_i,
    input  logic     [               1:0] b_resp_i,
    input  logic                          b_first_i,
    input  logic     [ CFG.addr_bits-1:0] rd_err_addr_i,
    input  logic     [ CFG.addr_bits-1:0] wr_err_addr_i,
    output logic                          r_bus_first_o,
    output logic                          b_bus_first_o,
    output logic                          inflight_o,
    output logic                          busy_o,
    output bus_err_t                      bus_err_o
);

  typedef logic [ClientCodeBits-1:0] client_code_t;

  // the first error is chosen as it is taken from the bus, because a read beat held in the skid
  // buffer can be overtaken by a later write error, and it is captured at retire with its address
  logic               r_bus_err;
  logic               b_bus_err;
  logic               err_claimed_q;
  logic               err_unclaimed;
  logic               r_bus_first;
  logic               b_bus_first;
  logic               r_err;
  logic               b_err;
  logic               inflight_q;
  logic               r_first;
  logic               b_first;
  logic               err_open;
  logic         [1:0] r_flags_q;
  logic         [1:0] r_stale_q;
  logic               r_live;
  logic               b_live;
  logic               err_stage_valid_q;
  logic               err_stage_write_q;
  client_code_t       err_stage_client_q;
  logic         [1:0] err_stage_resp_q;
  bus_err_t           bus_err_q;

  // only the clients of the capture's own slot count
  assign r_bus_err = r_bus_valid_i && r_bus_fail_i && CLIENTS[r_bus_client_i];
  assign b_bus_err = b_bus_valid_i && b_bus_fail_i && CLIENTS[b_bus_client_i];
  assign err_unclaimed = clear_i || !err_claimed_q;

  // a read and a write error in the same cycle count as the read first
  assign r_bus_first = r_bus_err && err_unclaimed;
  assign b_bus_first = b_bus_err && err_unclaimed && !r_bus_err;

  assign r_bus_first_o = r_bus_first;
  assign b_bus_first_o = b_bus_first;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_claimed_q <= 1'b0;
    end else if (clear_i) begin
      err_claimed_q <= r_bus_err || b_bus_err;
    end else if (r_bus_err || b_bus_err) begin
      err_claimed_q <= 1'b1;
    end
  end

  assign r_err   = r_ret_valid_i && r_ret_resp_i[1] && CLIENTS[r_ret_client_i];
  assign b_err   = b_valid_i && b_resp_i[1] && CLIENTS[b_client_i];
  assign r_first = r_ret_valid_i && r_ret_first_i && CLIENTS[r_ret_client_i];
  assign b_first = b_valid_i && b_first_i && CLIENTS[b_client_i];

  // a first error taken from the bus before a clear can still wait in the read skid buffer
  // after it, and it must not be captured there. Read beats retire in bus order, so the
  // flagged beats inside at the clear are counted and the same number of flags is dropped.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_flags_q <= '0;
      r_stale_q <= '0;
    end else begin
      r_flags_q <= r_flags_q + 2'(r_bus_first) - 2'(r_first);
      if (clear_i) begin
        r_stale_q <= r_flags_q - 2'(r_first);
      end else if (r_first && r_stale_q != '0) begin
        r_stale_q <= r_stale_q - 1'b1;
      end
    end
  end

  // a response retiring in the cycle of a clear was taken from the bus before it
  assign r_live   = r_first && (r_stale_q == '0) && !clear_i;
  assign b_live   = b_first && !clear_i;
  assign err_open = !bus_err_q.valid && !err_stage_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_stage_valid_q  <= 1'b0;
      err_stage_write_q  <= 1'b0;
      err_stage_client_q <= '0;
      err_stage_resp_q   <= '0;
    end else begin
      err_stage_valid_q <= (r_live || b_live) && err_open;
      if (r_live) begin
        err_stage_write_q  <= 1'b0;
        err_stage_client_q <= r_ret_client_i;
        err_stage_resp_q   <= r_ret_resp_i;
      end else if (b_live) begin
        err_stage_write_q  <= 1'b1;
        err_stage_client_q <= b_client_i;
        err_stage_resp_q   <= b_resp_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bus_err_q <= '0;
    end else if (clear_i) begin
      bus_err_q <= '0;
    end else if (err_stage_valid_q) begin
      bus_err_q.valid  <= 1'b1;
      bus_err_q.client <= client_e'(err_stage_client_q);
      bus_err_q.resp   <= err_stage_resp_q;
      bus_err_q.addr   <= err_stage_write_q ? wr_err_addr_i : rd_err_addr_i;
    end
  end

  assign bus_err_o = bus_err_q;

  // an error response keeps the pending flags up until it is captured, so that no fence passes it.
  // The flag is loaded a cycle ahead from the beat that leaves the read skid buffer and the
  // response taken from the bus, so that the idle and pending outputs start at registers.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= 1'b0;
    end else begin
      inflight_q <= (r_out_fire_i && r_out_fail_i && CLIENTS[r_out_client_i]) || b_bus_err
                 || ((r_live || b_live) && err_open);
    end
  end

  assign inflight_o = inflight_q;
  assign busy_o = err_stage_valid_q;

`ifndef SYNTHESIS
  // verilog_format: off
  // reset sampled at clock
  /* verilator lint_off SYNCASYNCNET */

  a_inflight_ahead :
  assert property (@(posedge clk_i) disable iff (!$sampled(rst_ni))
    inflight_q == (r_err || b_err || err_stage_valid_q));
  a_stale_flags :
  assert property (@(posedge clk_i) disable iff (!$sampled(rst_ni)) r_stale_q <= r_flags_q);
  a_slot_client :
  assert property (@(posedge clk_i) disable iff (!$sampled(rst_ni))
    bus_err_q.valid |-> CLIENTS[bus_err_q.client]);

  /* verilator lint_on SYNCASYNCNET */
  // verilog_format: on
`endif

endmodule
