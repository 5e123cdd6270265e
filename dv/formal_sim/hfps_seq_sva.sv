module hfps_seq_sva
  import hfps_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        take,
    input logic        serial,
    input logic        record,
    input logic [31:0] record_tag,
    input logic        cpl_done_i,
    input logic [ 2:0] held_q,
    input logic [ 3:0] recorded_q,
    input logic        handoff,
    input logic        bld_clear,
    input logic        bld_err_clear,
    input logic        bld_start,
    input logic        bld_cmd_valid,
    input logic        ing_cmd_valid,
    input bank_t       bld_bank,
    input bank_t       smp_bank,
    input logic        smp_held_q
);

  import formal_sim_pkg::*;

  logic build_quiet;
  logic bld_using;

  assign build_quiet = !(bld_clear || bld_err_clear || bld_start || bld_cmd_valid || ing_cmd_valid);

  // the builder holds its bank from the start clear until the handoff
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bld_using <= 1'b0;
    end else if (handoff) begin
      bld_using <= 1'b0;
    end else if (bld_clear) begin
      bld_using <= 1'b1;
    end
  end

  a_two_jobs :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take && held_q == 3'd2 |-> cpl_done_i)
  else fail("a_two_jobs");
  a_two_jobs_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |=> held_q <= 3'd2)
  else fail("a_two_jobs_held");
  a_bank_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (bld_using || bld_clear) && smp_held_q |-> bld_bank != smp_bank)
  else fail("a_bank_apart");
  a_record_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) record |-> record_tag == 32'(recorded_q))
  else fail("a_record_order");
  a_record_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    record |=> !record until_with cpl_done_i)
  else fail("a_record_once");
  a_region_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take && serial && held_q != 3'd0 && !cpl_done_i |=> build_quiet until_with cpl_done_i)
  else fail("a_region_quiet");

  // triggers
  string names[] = '{"take_beside", "build_beside", "record", "second_record", "region_hold",
                     "region_release"};
  int unsigned hits[6] = '{default: 0};
  logic        holding;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      holding <= 1'b0;
    end else begin
      if (take && serial && held_q != 3'd0 && !cpl_done_i) begin
        holding <= 1'b1;
      end else if (cpl_done_i) begin
        holding <= 1'b0;
      end
      hits[0] <= hits[0] + int'(take && held_q == 3'd1);
      hits[1] <= hits[1] + int'(bld_clear && smp_held_q && bld_using == 1'b0);
      hits[2] <= hits[2] + int'(record);
      hits[3] <= hits[3] + int'(record && held_q == 3'd2);
      hits[4] <= hits[4] + int'(take && serial && held_q != 3'd0 && !cpl_done_i);
      hits[5] <= hits[5] + int'(holding && cpl_done_i);
    end
  end

  function automatic int unsigned missed();
    return report("seq", names, hits);
  endfunction

endmodule
