module tb_pwr_sva;

  import hfps_pkg::*;

  localparam int unsigned Cycles = 40000;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;

  always #5 clk_i = !clk_i;

  // a falling edge before the first clock, so flops that start at random values are reset
  initial #1 rst_ni = 1'b0;

  logic             qreqn = 1'b1;
  logic             axil_pending = 1'b0;
  logic             regs_busy = 1'b0;
  logic             desc_pending = 1'b0;
  logic             jobs_held = 1'b0;
  logic             wr_pending = 1'b0;
  logic             rd_pending = 1'b0;
  logic [Units-1:0] unit_busy = '0;
  logic [Units-1:0] unit_wake = '0;

  hfps_pwr_fv u_pwr (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .qreqn_i       (qreqn),
      .axil_pending_i(axil_pending),
      .regs_busy_i   (regs_busy),
      .desc_pending_i(desc_pending),
      .jobs_held_i   (jobs_held),
      .wr_pending_i  (wr_pending),
      .rd_pending_i  (rd_pending),
      .unit_busy_i   (unit_busy),
      .unit_wake_i   (unit_wake)
  );

  bind hfps_pwr_fv hfps_pwr_sva u_sva (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .qreqn_i    (qreqn_i),
      .qacceptn   (qacceptn),
      .qdeny      (qdeny),
      .qactive    (qactive),
      .fetch_block(fetch_block),
      .busy       (busy),
      .requesting (requesting),
      .exiting    (exiting),
      .unit_busy_i(unit_busy_i),
      .unit_wake_i(unit_wake_i),
      .unit_en    (unit_en)
  );

  // the controller keeps to the protocol, with random delays, while activity comes and goes;
  // once stopped, the block has no clock, so only a register access can show up
  int unsigned quiet_bias;

  // the controller acts on the answer sampled at the last edge
  logic seen_qacceptn = 1'b1;
  logic seen_qdeny = 1'b0;

  always @(posedge clk_i) begin
    seen_qacceptn <= u_pwr.qacceptn;
    seen_qdeny    <= u_pwr.qdeny;
  end

  function automatic logic activity(logic stopped);
    return !stopped && ($urandom_range(0, 99) >= quiet_bias) && ($urandom_range(0, 3) == 0);
  endfunction

  task automatic drive();
    logic in_run;
    logic answered;
    logic stopped;

    stopped = !u_pwr.qacceptn;
    in_run = seen_qacceptn && !seen_qdeny;
    answered = !seen_qacceptn || seen_qdeny;
    if (qreqn && in_run && $urandom_range(0, 9) == 0) begin
      qreqn <= 1'b0;
    end else if (!qreqn && answered && $urandom_range(0, 5) == 0) begin
      qreqn <= 1'b1;
    end
    axil_pending <= ($urandom_range(0, 99) >= quiet_bias) && ($urandom_range(0, 3) == 0);
    regs_busy    <= activity(stopped);
    desc_pending <= activity(stopped);
    jobs_held    <= activity(stopped);
    wr_pending   <= activity(stopped);
    rd_pending   <= activity(stopped);
    unit_busy    <= Units'($urandom);
    unit_wake    <= Units'($urandom);
  endtask

  initial begin
    int unsigned missed;

    for (int unsigned run = 0; run < 4; run++) begin
      @(negedge clk_i);
      rst_ni <= 1'b0;
      qreqn  <= 1'b1;
      repeat (2) @(negedge clk_i);
      rst_ni <= 1'b1;
      for (int unsigned cycle = 0; cycle < Cycles / 4; cycle++) begin
        if (cycle % 300 == 0) begin
          quiet_bias = $urandom_range(30, 100);
        end
        @(negedge clk_i);
        drive();
      end
    end

    missed = u_pwr.u_sva.missed();
    if (formal_sim_pkg::failures == 0 && missed == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
