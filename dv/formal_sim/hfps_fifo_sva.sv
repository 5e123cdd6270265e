module hfps_fifo_sva #(
    parameter int unsigned DEPTH = 3,
    parameter int unsigned WIDTH = 3,
    localparam int unsigned CountBits = $clog2(DEPTH + 1)
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 flush_i,
    input logic                 out_ready_i,
    input logic                 in_ready,
    input logic                 out_valid,
    input logic [    WIDTH-1:0] out_data,
    input logic [CountBits-1:0] count,
    input logic                 push,
    input logic                 pop,
    input logic [CountBits-1:0] level_q,
    input logic                 tracking_q,
    input logic [    WIDTH-1:0] tracked_q,
    input logic [CountBits-1:0] ahead_q,
    input logic                 tracked_pop
);

  import formal_sim_pkg::*;

  a_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count == level_q)
  else fail("a_count");
  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) level_q <= CountBits'(DEPTH))
  else fail("a_count_range");
  a_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_ready == (level_q != CountBits'(DEPTH)))
  else fail("a_ready");
  a_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid == (level_q != '0))
  else fail("a_valid");
  a_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tracked_pop |-> out_data == tracked_q)
  else fail("a_order");
  a_tracked_inside :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tracking_q |-> ahead_q < level_q)
  else fail("a_tracked_inside");
  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid && !out_ready_i && !flush_i |=> out_valid && $stable(out_data))
  else fail("a_out_stable");

  // triggers
  string       names[] = '{"full", "order", "push_pop", "out_stable", "flush_full"};
  int unsigned hits [5] = '{default: 0};

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      hits[0] <= hits[0] + int'(level_q == CountBits'(DEPTH) && pop);
      hits[1] <= hits[1] + int'(tracked_pop && level_q == CountBits'(DEPTH));
      hits[2] <= hits[2] + int'(push && pop);
      hits[3] <= hits[3] + int'(out_valid && !out_ready_i && !flush_i);
      hits[4] <= hits[4] + int'(flush_i && level_q == CountBits'(DEPTH));
    end
  end

  function automatic int unsigned missed();
    return report($sformatf("fifo%0d", DEPTH), names, hits);
  endfunction

endmodule
