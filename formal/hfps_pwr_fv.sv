module hfps_pwr_fv
  import hfps_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic             qreqn_i,
    input logic             axil_pending_i,
    input logic             regs_busy_i,
    input logic             desc_pending_i,
    input logic             jobs_held_i,
    input logic             wr_pending_i,
    input logic             rd_pending_i,
    input logic [Units-1:0] unit_busy_i,
    input logic [Units-1:0] unit_wake_i
);

  localparam int unsigned EvalBits = $clog2(CFG.lanes) + 1;

  logic             qacceptn;
  logic             qdeny;
  logic             qactive;
  logic             fetch_block;
  logic             qstopped;
  logic [Units-1:0] unit_en;
  perf_t            perf;

  // the counters are left out, their inputs are tied off
  hfps_pwr #(
      .CFG(CFG)
  ) dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .qreqn_i       (qreqn_i),
      .qacceptn_o    (qacceptn),
      .qdeny_o       (qdeny),
      .qactive_o     (qactive),
      .axil_pending_i(axil_pending_i),
      .regs_busy_i   (regs_busy_i),
      .desc_pending_i(desc_pending_i),
      .jobs_held_i   (jobs_held_i),
      .wr_pending_i  (wr_pending_i),
      .rd_pending_i  (rd_pending_i),
      .fetch_block_o (fetch_block),
      .qstopped_o    (qstopped),
      .unit_busy_i   (unit_busy_i),
      .unit_wake_i   (unit_wake_i),
      .unit_en_o     (unit_en),
      .bld_start_i   (1'b0),
      .bld_phase_i   (PhaseIdle),
      .handoff_i     (1'b0),
      .smp_phase_i   (PhaseIdle),
      .cpl_done_i    (1'b0),
      .rd_beat_bld_i (1'b0),
      .rd_beat_smp_i (1'b0),
      .wr_bytes_bld_i('0),
      .wr_bytes_smp_i('0),
      .dist_evals_i  (EvalBits'(0)),
      .cache_hit_i   (1'b0),
      .cache_miss_i  (1'b0),
      .iteration_i   (1'b0),
      .perf_o        (perf)
  );

  // reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  m_reset_first :
  assume property (@(posedge clk_i) started || !rst_ni);

  logic busy;

  assign busy = axil_pending_i || regs_busy_i || desc_pending_i || jobs_held_i || wr_pending_i
             || rd_pending_i;

  // previous cycle
  logic past_live_q;
  logic past_qreqn_q;
  logic past_qacceptn_q;
  logic past_qdeny_q;
  logic past_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_live_q <= 1'b0;
    end else begin
      past_live_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    past_qreqn_q    <= qreqn_i;
    past_qacceptn_q <= qacceptn;
    past_qdeny_q    <= qdeny;
    past_busy_q     <= busy;
  end

  // the controller lowers the request only in run and raises it only after an answer
  m_req_fall :
  assume property (@(posedge clk_i) !started || !past_qreqn_q || qreqn_i
      || (past_qacceptn_q && !past_qdeny_q));
  m_req_rise :
  assume property (@(posedge clk_i) !started || past_qreqn_q || !qreqn_i
      || !past_qacceptn_q || past_qdeny_q);

  // cycles spent waiting for the block's answer or its return to run
  logic [2:0] request_wait_q;
  logic [2:0] exit_wait_q;
  logic       requesting;
  logic       exiting;

  assign requesting = !qreqn_i && qacceptn && !qdeny;
  assign exiting = qreqn_i && (!qacceptn || qdeny);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_wait_q <= '0;
      exit_wait_q    <= '0;
    end else begin
      request_wait_q <= requesting ? request_wait_q + 3'(request_wait_q != '1) : '0;
      exit_wait_q    <= exiting ? exit_wait_q + 3'(exit_wait_q != '1) : '0;
    end
  end

  logic accept_fell;
  logic accept_rose;
  logic deny_rose;
  logic deny_fell;

  assign accept_fell = past_live_q && past_qacceptn_q && !qacceptn;
  assign accept_rose = past_live_q && !past_qacceptn_q && qacceptn;
  assign deny_rose = past_live_q && !past_qdeny_q && qdeny;
  assign deny_fell = past_live_q && past_qdeny_q && !qdeny;

  a_accept_idle :
  assert property (@(posedge clk_i) !rst_ni || !accept_fell || !past_busy_q);
  a_accept_deny :
  assert property (@(posedge clk_i) !rst_ni || qacceptn || !qdeny);
  a_accept_fall :
  assert property (@(posedge clk_i) !rst_ni || !accept_fell || (!qreqn_i && !past_qreqn_q));
  a_accept_rise :
  assert property (@(posedge clk_i) !rst_ni || !accept_rose || (qreqn_i && past_qreqn_q));
  a_deny_rise :
  assert property (@(posedge clk_i) !rst_ni || !deny_rose
      || (!qreqn_i && !past_qreqn_q && qacceptn && past_qacceptn_q));
  a_deny_fall :
  assert property (@(posedge clk_i) !rst_ni || !deny_fell || (qreqn_i && past_qreqn_q));
  a_answer_bound :
  assert property (@(posedge clk_i) !rst_ni || request_wait_q <= 3'd3);
  a_exit_bound :
  assert property (@(posedge clk_i) !rst_ni || exit_wait_q <= 3'd3);
  a_stopped_block :
  assert property (@(posedge clk_i) !rst_ni || qacceptn || fetch_block);
  a_qactive :
  assert property (@(posedge clk_i) qactive == busy);
  a_unit_enable :
  assert property (@(posedge clk_i) !rst_ni || unit_en == (unit_busy_i | unit_wake_i));

  c_accept :
  cover property (@(posedge clk_i) rst_ni && accept_fell);
  c_deny :
  cover property (@(posedge clk_i) rst_ni && deny_rose && busy);
  c_accept_then_busy :
  cover property (@(posedge clk_i) rst_ni && accept_fell && busy);
  c_exit :
  cover property (@(posedge clk_i) rst_ni && accept_rose);
  c_continue :
  cover property (@(posedge clk_i) rst_ni && deny_fell);
  c_answer_wait :
  cover property (@(posedge clk_i) rst_ni && request_wait_q == 3'd3);
  c_exit_wait :
  cover property (@(posedge clk_i) rst_ni && exit_wait_q == 3'd3);

endmodule
