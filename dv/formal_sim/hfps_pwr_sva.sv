module hfps_pwr_sva
  import hfps_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic             qreqn_i,
    input logic             qacceptn,
    input logic             qdeny,
    input logic             qactive,
    input logic             fetch_block,
    input logic             busy,
    input logic             requesting,
    input logic             exiting,
    input logic [Units-1:0] unit_busy_i,
    input logic [Units-1:0] unit_wake_i,
    input logic [Units-1:0] unit_en
);

  import formal_sim_pkg::*;

  a_accept_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(qacceptn) |-> $past(!busy))
  else fail("a_accept_idle");
  a_accept_deny :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(!qacceptn && qdeny))
  else fail("a_accept_deny");
  a_accept_fall :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    $fell(qacceptn) |-> !qreqn_i && $past(!qreqn_i))
  else fail("a_accept_fall");
  a_accept_rise :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    $rose(qacceptn) |-> qreqn_i && $past(qreqn_i))
  else fail("a_accept_rise");
  a_deny_rise :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    $rose(qdeny) |-> !qreqn_i && $past(!qreqn_i) && qacceptn && $past(qacceptn))
  else fail("a_deny_rise");
  a_deny_fall :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(qdeny) |-> qreqn_i && $past(qreqn_i))
  else fail("a_deny_fall");
  a_answer_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) requesting [* 4] |-> 1'b0)
  else fail("a_answer_bound");
  a_exit_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) exiting [* 4] |-> 1'b0)
  else fail("a_exit_bound");
  a_stopped_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !qacceptn |-> fetch_block)
  else fail("a_stopped_block");
  a_qactive :
  assert property (@(posedge clk_i) qactive == busy)
  else fail("a_qactive");
  a_unit_enable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) unit_en == (unit_busy_i | unit_wake_i))
  else fail("a_unit_enable");

  // triggers
  string names[] = '{"accept", "deny_busy", "accept_then_busy", "exit", "continue", "answer_wait",
                     "exit_wait"};
  int unsigned hits[7] = '{default: 0};
  logic        qacceptn_q;
  logic        qdeny_q;
  int unsigned request_run;
  int unsigned exit_run;

  always_ff @(posedge clk_i) begin
    qacceptn_q <= qacceptn;
    qdeny_q <= qdeny;
    request_run <= requesting ? request_run + 1 : 0;
    exit_run <= exiting ? exit_run + 1 : 0;
    if (rst_ni) begin
      hits[0] <= hits[0] + int'(qacceptn_q && !qacceptn);
      hits[1] <= hits[1] + int'(!qdeny_q && qdeny && busy);
      hits[2] <= hits[2] + int'(qacceptn_q && !qacceptn && busy);
      hits[3] <= hits[3] + int'(!qacceptn_q && qacceptn);
      hits[4] <= hits[4] + int'(qdeny_q && !qdeny);
      hits[5] <= hits[5] + int'(request_run == 3);
      hits[6] <= hits[6] + int'(exit_run == 3);
    end
  end

  function automatic int unsigned missed();
    return report("pwr", names, hits);
  endfunction

endmodule
