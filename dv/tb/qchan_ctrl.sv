/* verilator coverage_off */
module qchan_ctrl (
  input  logic clk,
  input  logic rst_n,
  output logic qreqn,
  input  logic qacceptn,
  input  logic qdeny,
  input  logic qactive,
  output logic clock_run
);

  typedef enum int { Q_RUN, Q_REQUEST, Q_STOPPED, Q_EXIT, Q_DENIED } q_state_e;

  q_state_e state = Q_RUN;
  bit wake_on_active = 1;
  bit clock_stopped = 0;
  int accepts = 0;
  int denies = 0;
  int wakes = 0;
  int errors = 0;

  initial begin
    qreqn = 1;
    clock_run = 1;
  end

  task automatic wait_answer(output bit accepted);
    int guard = 0;
    while (qacceptn && !qdeny) begin
      @(posedge clk);
      if (++guard > 1000) begin
        errors++;
        $error("qchan: no answer to a quiescence request within 1000 cycles");
        accepted = 0;
        return;
      end
    end
    accepted = !qacceptn;
  endtask

  // one request, withdrawn again if it was denied
  task automatic request(output bit accepted);
    state = Q_REQUEST;
    @(posedge clk);
    qreqn <= 0;
    @(posedge clk);
    wait_answer(accepted);
    if (accepted) begin
      accepts++;
      state = Q_STOPPED;
    end else begin
      denies++;
      state = Q_DENIED;
      qreqn <= 1;
      do @(posedge clk); while (qdeny);
      state = Q_RUN;
    end
  endtask

  task automatic leave();
    if (state != Q_STOPPED) return;
    state = Q_EXIT;
    exit_stopped();
  endtask

  task automatic exit_stopped();
    start_clock();
    @(posedge clk);
    qreqn <= 1;
    do @(posedge clk); while (!qacceptn);
    state = Q_RUN;
  endtask

  task automatic stop_clock();
    if (state != Q_STOPPED) begin
      errors++;
      $error("qchan: clock stop asked outside the stopped state");
      return;
    end
    @(negedge clk);
    clock_run = 0;
    clock_stopped = 1;
  endtask

  task automatic start_clock();
    if (!clock_stopped) return;
    @(negedge clk);
    clock_run = 1;
    clock_stopped = 0;
  endtask

  // a stopped controller restarts the clock and leaves when the block is active
  always @(posedge clk) begin
    if (wake_on_active && state == Q_STOPPED && qactive) begin
      wakes++;
      state = Q_EXIT;
      fork
        exit_stopped();
      join_none
    end
  end

  // handshake rules
  a_not_both: assert property (@(posedge clk) disable iff (!rst_n) !(!qacceptn && qdeny))
    else $error("qchan: accept and deny together");
  a_accept_asked: assert property (@(posedge clk) disable iff (!rst_n)
      $fell(qacceptn) |-> !qreqn)
    else $error("qchan: accept without a request");
  a_deny_asked: assert property (@(posedge clk) disable iff (!rst_n) $rose(qdeny) |-> !qreqn)
    else $error("qchan: deny without a request");
  a_accept_held: assert property (@(posedge clk) disable iff (!rst_n)
      $rose(qacceptn) |-> qreqn)
    else $error("qchan: accept withdrawn while the request stands");
  a_deny_held: assert property (@(posedge clk) disable iff (!rst_n) $fell(qdeny) |-> qreqn)
    else $error("qchan: deny withdrawn while the request stands");

endmodule
/* verilator coverage_on */
