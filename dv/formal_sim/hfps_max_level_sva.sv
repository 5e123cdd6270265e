module hfps_max_level_sva #(
    parameter int unsigned WORDS = 4,
    localparam int unsigned WordBits = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic [WordBits-1:0] word,
    input logic                written,
    input logic                popped,
    input logic [   WORDS-1:0] queued,
    input logic [         1:0] copies_q,
    input logic                stale_q
);

  import formal_sim_pkg::*;

  a_queued_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) copies_q <= 2'd1)
  else fail("a_queued_once");
  a_dedup_bit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queued[word] == (copies_q == 2'd1))
  else fail("a_dedup_bit");
  a_stale_queued :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stale_q |-> copies_q == 2'd1)
  else fail("a_stale_queued");
  a_pop_queued :
  assert property (@(posedge clk_i) disable iff (!rst_ni) popped |-> copies_q == 2'd1)
  else fail("a_pop_queued");

  // triggers
  string       names[] = '{"repush", "write_queued", "stale_popped", "all_queued"};
  int unsigned hits [4] = '{default: 0};

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      hits[0] <= hits[0] + int'(written && popped);
      hits[1] <= hits[1] + int'(written && copies_q == 2'd1 && !popped);
      hits[2] <= hits[2] + int'(stale_q && popped && !written);
      hits[3] <= hits[3] + int'(queued == '1 && written);
    end
  end

  function automatic int unsigned missed();
    return report("max_level", names, hits);
  endfunction

endmodule
