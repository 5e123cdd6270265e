// reset sampled by disable iff
/* verilator lint_off SYNCASYNCNET */
module hfps_seq_rows (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  hfps_seq_pkg::state_e                           state_i,
    input  logic                                           fatal_i,
    input  logic                                           job_start_i,
    input  logic                                           ctr_take_i,
    input  logic                                           fin_wait_i,
    input  logic                                           fin_ready_i,
    input  logic                 [hfps_pkg::CountBits-1:0] m_i,
    output logic                                           query_open_o,
    output logic                                           rows_done_o
);

  import hfps_pkg::*;
  import hfps_seq_pkg::*;

  logic [CountBits-1:0] queries_q;
  logic [CountBits-1:0] fins_q;
  logic [CountBits-1:0] fins_inc_q;
  logic                 grouping;

  assign grouping = !fatal_i && (state_i == StGroup);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queries_q <= '0;
      fins_q <= '0;
    end else begin
      if (job_start_i) begin
        queries_q <= '0;
        fins_q <= '0;
      end
      if (grouping && ctr_take_i) begin
        queries_q <= queries_q + 1'b1;
      end
      if (grouping && fin_wait_i && fin_ready_i) begin
        fins_q <= fins_inc_q;
      end
    end
  end

  // the row count is stepped from a registered increment, because the step
  // enable decodes the state, and rows finish at least three cycles apart
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fins_inc_q <= '0;
    end else begin
      fins_inc_q <= fins_q + 1'b1;
    end
  end

  assign query_open_o = (queries_q != m_i);
  assign rows_done_o  = (fins_q == m_i);

`ifndef SYNTHESIS
  a_fins_step_fresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fin_wait_i && fin_ready_i |-> fins_inc_q == fins_q + 1'b1);
  a_queries_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grouping |-> queries_q <= m_i);
  a_rows_follow_queries :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grouping |-> fins_q <= queries_q);
`endif

endmodule
