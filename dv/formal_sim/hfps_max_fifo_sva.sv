module hfps_max_fifo_sva #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned WIDTH = 2,
    localparam int unsigned CountBits = $clog2(DEPTH + 1)
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 flush_i,
    input logic                 push_i,
    input logic                 pop_i,
    input logic                 out_valid,
    input logic [    WIDTH-1:0] out_data,
    input logic                 empty,
    input logic                 store,
    input logic [CountBits-1:0] stored,
    input logic                 bypass,
    input logic                 fetch,
    input logic [CountBits-1:0] level_q,
    input logic                 tracking_q,
    input logic [    WIDTH-1:0] tracked_q,
    input logic [CountBits-1:0] ahead_q,
    input logic                 tracked_pop
);

  import formal_sim_pkg::*;

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !flush_i && store |-> stored < CountBits'(DEPTH))
  else fail("a_no_overflow");
  a_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) empty == (level_q == '0))
  else fail("a_empty");
  a_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid |-> level_q != '0)
  else fail("a_valid");
  a_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tracked_pop |-> out_data == tracked_q)
  else fail("a_order");
  a_tracked_inside :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tracking_q |-> ahead_q < level_q)
  else fail("a_tracked_inside");
  a_head_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    level_q != '0 && !out_valid && !flush_i |=> out_valid)
  else fail("a_head_latency");
  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid && !pop_i && !flush_i |=> out_valid && $stable(out_data))
  else fail("a_out_stable");

  // triggers
  string       names[] = '{"full", "order_stored", "bypass", "wait", "stable_fetch"};
  int unsigned hits [5] = '{default: 0};

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      hits[0] <= hits[0] + int'(level_q == CountBits'(DEPTH) && pop_i && push_i);
      hits[1] <= hits[1] + int'(tracked_pop && stored != '0);
      hits[2] <= hits[2] + int'(bypass && pop_i);
      hits[3] <= hits[3] + int'(level_q != '0 && !out_valid && !flush_i);
      hits[4] <= hits[4] + int'(out_valid && !pop_i && !flush_i && fetch);
    end
  end

  function automatic int unsigned missed();
    return report("max_fifo", names, hits);
  endfunction

endmodule
