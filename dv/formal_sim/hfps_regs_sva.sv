module hfps_regs_sva (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        fetch_last,
    input logic        fetch_req,
    input logic        fetch_open_q,
    input logic        may_fetch,
    input logic        cpl_okay,
    input logic [15:0] dring_cons,
    input logic [16:0] dring_size,
    input logic [15:0] cring_prod,
    input logic [16:0] cring_size,
    input logic        halted,
    input logic        bld_busy,
    input logic        qacceptn,
    input logic        quiet,
    input logic        cring_full,
    input logic        doorbell_pending
);

  import formal_sim_pkg::*;

  function automatic logic [15:0] advance(logic [15:0] index, logic [16:0] size);
    if (17'(index) + 1'b1 == size) begin
      return '0;
    end
    return index + 1'b1;
  endfunction

  a_cons_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    1'b1 |=> dring_cons == ($past(fetch_last) ? advance($past(dring_cons), $past(dring_size))
                                              : $past(dring_cons)))
  else fail("a_cons_step");
  a_prod_okay :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    1'b1 |=> cring_prod == ($past(cpl_okay) ? advance($past(cring_prod), $past(cring_size))
                                            : $past(cring_prod)))
  else fail("a_prod_okay");
  a_fetch_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(fetch_req || fetch_open_q) ##1 fetch_req |-> $past(may_fetch))
  else fail("a_fetch_start");
  a_no_fetch_halted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(fetch_req || fetch_open_q) ##1 fetch_req |-> !$past(halted))
  else fail("a_no_fetch_halted");
  a_build_slot_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bld_busy |-> !fetch_req && !fetch_open_q)
  else fail("a_build_slot_busy");
  a_stopped_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !qacceptn |-> quiet)
  else fail("a_stopped_quiet");

  // triggers
  string names[] = '{"fetch_wrap", "prod_wrap", "halted_pending", "full_waits", "fetch_start",
                     "stopped"};
  int unsigned hits[6] = '{default: 0};
  logic        fetch_last_q;
  logic        cpl_okay_q;
  logic        busy_q;

  always_ff @(posedge clk_i) begin
    fetch_last_q <= fetch_last;
    cpl_okay_q <= cpl_okay;
    busy_q <= fetch_req || fetch_open_q;
    if (rst_ni) begin
      hits[0] <= hits[0] + int'(fetch_last_q && dring_cons == '0);
      hits[1] <= hits[1] + int'(cpl_okay_q && cring_prod == '0);
      hits[2] <= hits[2] + int'(halted && doorbell_pending);
      hits[3] <= hits[3] + int'(cring_full && doorbell_pending && !bld_busy && !halted);
      hits[4] <= hits[4] + int'(fetch_req && !busy_q);
      hits[5] <= hits[5] + int'(!qacceptn);
    end
  end

  function automatic int unsigned missed();
    return report("regs", names, hits);
  endfunction

endmodule
