module hfps_topk_chain_sva #(
    parameter int unsigned CELLS = 4,
    parameter int unsigned KEY_BITS = 3,
    localparam int unsigned CountBits = $clog2(2 * CELLS + 1)
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                               flush_i,
    input logic                               shift_i,
    input logic                               in_valid_i,
    input logic [         KEY_BITS-1:0]       in_key_i,
    input logic                               moving,
    input logic [         KEY_BITS-1:0]       value,
    input logic [            CELLS-1:0]       held_valid,
    input logic [            CELLS-1:0]       pass_valid,
    input logic [            CELLS-1:0][KEY_BITS-1:0] held_key,
    input logic [            CELLS-1:0][KEY_BITS-1:0] pass_key,
    input logic [        CountBits-1:0]       balance_q,
    input logic [        CountBits-1:0]       held_copies,
    input logic                               dropped,
    input logic                               dropped_q,
    input logic                               shifted
);

  import formal_sim_pkg::*;

  a_conserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) balance_q == held_copies)
  else fail("a_conserved");
  a_prefix :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (held_valid[CELLS-1:1] & ~held_valid[CELLS-2:0]) == '0)
  else fail("a_prefix");
  a_moving :
  assert property (@(posedge clk_i) disable iff (!rst_ni) moving == (pass_valid[CELLS-2:0] != '0))
  else fail("a_moving");

  for (genvar i = 0; i < CELLS; i++) begin : g_cell
    if (i < CELLS - 1) begin : g_next
      a_sorted :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        held_valid[i+1] |-> held_key[i] <= held_key[i+1])
      else fail("a_sorted");
    end

    a_pass_behind :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      pass_valid[i] |-> held_valid[i] && held_key[i] <= pass_key[i])
    else fail("a_pass_behind");
    a_held_falls :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      held_valid[i] && !flush_i && !shift_i |=> held_valid[i] && held_key[i] <= $past(held_key[i]))
    else fail("a_held_falls");
    a_drop_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      dropped_q |-> held_valid[i] && held_key[i] <= value)
    else fail("a_drop_bound");
  end

  // triggers
  string names[] = '{"drop_tie", "duplicates", "dropped_full", "shift_full", "falls"};
  int unsigned hits[5] = '{default: 0};

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      hits[0] <= hits[0] + int'(dropped && held_key[CELLS-1] == pass_key[CELLS-1]);
      hits[1] <= hits[1] + int'(balance_q >= CountBits'(2) && !moving);
      hits[2] <= hits[2] + int'(dropped_q && in_valid_i && in_key_i < held_key[0]);
      hits[3] <= hits[3] + int'(shift_i && held_valid[CELLS-1]);
      hits[4] <= hits[4] + int'(in_valid_i && held_valid[0] && in_key_i < held_key[0]);
    end
  end

  function automatic int unsigned missed();
    return report($sformatf("topk%0d", CELLS), names, hits);
  endfunction

endmodule
