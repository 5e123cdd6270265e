module hfps_regs_region
  import hfps_pkg::*;
#(
    // shadows the package default
    /* verilator lint_off VARHIDDEN */
    parameter cfg_t CFG = hfps_pkg::CFG,
    /* verilator lint_on VARHIDDEN */
    parameter type job_t = hfps_pkg::job_t
) (
    input logic clk_i,
    // sampled by disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // check of the decoded job, held stable from start to done
    input  logic start_i,
    // decoded fields only
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_t job_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic done_o,
    output logic overlap_o,
    output logic range_error_o,

    // job handed to the sequencer
    input logic hold_i,
    input logic release_i
);

  localparam int unsigned BusAddrBits = CFG.addr_bits;
  localparam int unsigned EndBits = BusAddrBits + 1;
  // widths of the sizes set by the job, with 4 M K in the bits of M, two and K
  localparam int unsigned InputSizeBits = CountBits + 4;
  localparam int unsigned SampleSizeBits = CountBits + 2;
  localparam int unsigned CoordSizeBits = CountBits + 3;
  localparam int unsigned ProductBits = CountBits + 2 + KBits;
  localparam int unsigned ProductLowBits = ProductBits / 2;
  localparam int unsigned StepBits = 5;
  localparam logic [EndBits-1:0] PageCoordSize = EndBits'(PageCoordBytes) << CFG.page_bits;
  localparam logic [EndBits-1:0] PageDistSize = EndBits'(PageDistBytes) << CFG.page_bits;

  // new job's regions against the held job's
  localparam int unsigned NewRegions = 3;
  localparam int unsigned HeldRegions = 5;
  localparam int unsigned Pairs = NewRegions * HeldRegions;
  localparam int unsigned NewPageCoord = 0;
  localparam int unsigned NewPageDist = 1;
  localparam int unsigned NewInput = 2;
  localparam int unsigned HeldPageCoord = 0;
  localparam int unsigned HeldPageDist = 1;
  localparam int unsigned HeldSample = 2;
  localparam int unsigned HeldCoord = 3;
  localparam int unsigned HeldGroup = 4;

  // step schedule: ends, then one pair per cycle behind a select register, with the group size
  // built by shift and add meanwhile. An end whose size depends on the job is added in two
  // steps, the bits of the size with their carry first and the upper bits of the start in the
  // next, and the input region is paired last because its size is registered first. Each
  // partial product is registered before it is added, so the product lags the last multiplier
  // bit by one step and takes its last carry a step after that.
  localparam int unsigned StepEnds = 1;
  localparam int unsigned StepUpperEnds = StepEnds + 1;
  localparam int unsigned StepInputUpper = StepUpperEnds + 1;
  localparam int unsigned StepFirstPair = StepUpperEnds + 1;
  localparam int unsigned StepFirstInputPair = StepFirstPair + NewInput * HeldRegions;
  localparam int unsigned StepLastShift = StepEnds + KBits;
  localparam int unsigned StepProductCarry = StepLastShift + 2;
  localparam int unsigned StepGroupEnd = StepProductCarry + 1;
  localparam int unsigned StepGroupUpper = StepGroupEnd + 1;
  localparam int unsigned StepLastCompare = StepFirstPair + Pairs;
  localparam int unsigned StepDone = StepLastCompare + 1;

  // copies of the load step, one for each group of registers it loads
  localparam int unsigned LoadProduct = 0;
  localparam int unsigned LoadPartial = 1;
  localparam int unsigned LoadMultiplier = 2;
  localparam int unsigned LoadInput = 3;
  localparam int unsigned LoadPageCoord = 4;
  localparam int unsigned LoadPageDist = 5;
  localparam int unsigned LoadSample = 6;
  localparam int unsigned LoadCoord = 7;
  localparam int unsigned LoadGroup = 8;
  localparam int unsigned LoadCopies = 9;

  typedef struct packed {
    logic [EndBits-1:0] start;
    logic [EndBits-1:0] stop;
  } region_t;

  function automatic logic [EndBits-1:0] wide(logic [BusAddrBits-1:0] addr);
    return EndBits'(addr);
  endfunction

  function automatic logic passes_top(logic [EndBits-1:0] stop);
    return stop[BusAddrBits] && (stop[BusAddrBits-1:0] != '0);
  endfunction

  logic    [       StepBits-1:0] step_q;
  logic    [       StepBits-1:0] step_next;
  // kept apart in synthesis to cut the fanout of each
  (* keep *)
  logic    [     LoadCopies-1:0] load_q;
  logic                          upper_ends_q;
  logic                          input_upper_q;
  logic                          group_end_q;
  logic                          group_upper_q;
  logic                          pairing_q;
  logic                          done_q;
  region_t                       input_q;
  logic    [  InputSizeBits-1:0] input_size_q;
  logic                          input_carry_q;
  logic                          sample_carry_q;
  logic                          coord_carry_q;
  region_t                       page_coord_q;
  region_t                       page_dist_q;
  region_t                       sample_q;
  region_t                       coord_q;
  region_t                       group_q;
  logic                          group_used_q;
  logic    [    ProductBits-1:0] product_q;
  logic                          product_carry_q;
  logic    [    ProductBits-1:0] partial_q;
  logic                          group_carry_q;
  logic    [    ProductBits-1:0] addend_q;
  logic    [          KBits-1:0] multiplier_q;

  region_t [   HeldRegions-1:0]  held_q;
  logic    [   HeldRegions-1:0]  held_used_q;
  logic                          held_valid_q;

  region_t                       pair_new_q;
  region_t                       pair_held_q;
  logic                          pair_valid_q;
  logic                          overlap_q;

  logic    [                1:0] new_index_q;
  logic    [                2:0] held_index_q;
  region_t [    NewRegions-1:0]  new_regions;

  assign new_regions[NewInput] = input_q;
  assign new_regions[NewPageCoord] = page_coord_q;
  assign new_regions[NewPageDist] = page_dist_q;

  // step counter
  always_comb begin
    step_next = step_q;
    if (start_i) begin
      step_next = StepBits'(StepEnds);
    end else if (step_q == StepBits'(StepDone)) begin
      step_next = '0;
    end else if (step_q != '0) begin
      step_next = step_q + 1'b1;
    end
  end

  // step decodes, registered from the next step
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
      load_q <= '0;
      upper_ends_q <= 1'b0;
      input_upper_q <= 1'b0;
      group_end_q <= 1'b0;
      group_upper_q <= 1'b0;
      pairing_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      step_q <= step_next;
      load_q <= {LoadCopies{step_next == StepBits'(StepEnds)}};
      upper_ends_q <= (step_next == StepBits'(StepUpperEnds));
      input_upper_q <= (step_next == StepBits'(StepInputUpper));
      group_end_q <= (step_next == StepBits'(StepGroupEnd));
      group_upper_q <= (step_next == StepBits'(StepGroupUpper));
      pairing_q <= (step_next >= StepBits'(StepFirstPair))
                && (step_next < StepBits'(StepLastCompare));
      done_q <= (step_next == StepBits'(StepDone));
    end
  end

  // The product's halves are added apart, and the carry out of the lower half goes into the
  // upper half a step later. The adders run in every step, because once the multiplier is
  // shifted out the partials and the carry are zero and the product holds.
  always_ff @(posedge clk_i) begin
    if (load_q[LoadProduct]) begin
      product_q <= '0;
      product_carry_q <= 1'b0;
    end else begin
      {product_carry_q, product_q[ProductLowBits-1:0]} <=
          (ProductLowBits + 1)'(product_q[ProductLowBits-1:0])
          + (ProductLowBits + 1)'(partial_q[ProductLowBits-1:0]);
      product_q[ProductBits-1:ProductLowBits] <= product_q[ProductBits-1:ProductLowBits]
          + partial_q[ProductBits-1:ProductLowBits]
          + (ProductBits - ProductLowBits)'(product_carry_q);
    end

    if (load_q[LoadPartial]) begin
      partial_q <= '0;
    end else begin
      partial_q <= multiplier_q[0] ? addend_q : '0;
    end

    if (load_q[LoadMultiplier]) begin
      addend_q <= ProductBits'(job_i.m) << 2;
      // an FPS job's group table is empty, so its product is zero
      multiplier_q <= (job_i.mode != ModeFps) ? job_i.k : '0;
      group_used_q <= (job_i.mode != ModeFps);
    end else begin
      addend_q <= addend_q << 1;
      multiplier_q <= multiplier_q >> 1;
    end
  end

  // region ends
  always_ff @(posedge clk_i) begin
    if (load_q[LoadInput]) begin
      input_q.start <= wide(job_i.input_addr);
      input_size_q <= (job_i.format == FmtInt16) ? {1'b0, job_i.n, 3'b000} : {job_i.n, 4'b0000};
    end
    if (load_q[LoadPageCoord]) begin
      page_coord_q.start <= wide(job_i.page_coord_addr);
      page_coord_q.stop <= wide(job_i.page_coord_addr) + PageCoordSize;
    end
    if (load_q[LoadPageDist]) begin
      page_dist_q.start <= wide(job_i.page_dist_addr);
      page_dist_q.stop <= wide(job_i.page_dist_addr) + PageDistSize;
    end
    if (load_q[LoadSample]) begin
      sample_q.start <= wide(job_i.sample_addr);
      {sample_carry_q, sample_q.stop[SampleSizeBits-1:0]} <=
          (SampleSizeBits + 1)'(job_i.sample_addr[SampleSizeBits-1:0])
          + (SampleSizeBits + 1)'({job_i.m, 2'b00});
    end
    if (load_q[LoadCoord]) begin
      coord_q.start <= wide(job_i.coord_out_addr);
      {coord_carry_q, coord_q.stop[CoordSizeBits-1:0]} <=
          (CoordSizeBits + 1)'(job_i.coord_out_addr[CoordSizeBits-1:0])
          + (CoordSizeBits + 1)'({job_i.m, 3'b000});
    end
    if (load_q[LoadGroup]) begin
      group_q.start <= wide(job_i.group_addr);
    end

    if (upper_ends_q) begin
      sample_q.stop[EndBits-1:SampleSizeBits] <=
          sample_q.start[EndBits-1:SampleSizeBits] + (EndBits - SampleSizeBits)'(sample_carry_q);
      coord_q.stop[EndBits-1:CoordSizeBits] <=
          coord_q.start[EndBits-1:CoordSizeBits] + (EndBits - CoordSizeBits)'(coord_carry_q);
      {input_carry_q, input_q.stop[InputSizeBits-1:0]} <=
          (InputSizeBits + 1)'(input_q.start[InputSizeBits-1:0]) + (InputSizeBits + 1)'(input_size_q);
    end

    if (input_upper_q) begin
      input_q.stop[EndBits-1:InputSizeBits] <=
          input_q.start[EndBits-1:InputSizeBits] + (EndBits - InputSizeBits)'(input_carry_q);
    end

    if (group_end_q) begin
      {group_carry_q, group_q.stop[ProductBits-1:0]} <=
          (ProductBits + 1)'(group_q.start[ProductBits-1:0]) + (ProductBits + 1)'(product_q);
    end
    if (group_upper_q) begin
      group_q.stop[EndBits-1:ProductBits] <=
          group_q.start[EndBits-1:ProductBits] + (EndBits - ProductBits)'(group_carry_q);
    end
  end

  // one pair per cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      new_index_q <= '0;
      held_index_q <= '0;
      pair_valid_q <= 1'b0;
      pair_new_q <= '0;
      pair_held_q <= '0;
      overlap_q <= 1'b0;
    end else begin
      pair_valid_q <= 1'b0;
      if (start_i) begin
        new_index_q <= '0;
        held_index_q <= '0;
        overlap_q <= 1'b0;
      end
      if (pairing_q) begin
        pair_new_q <= new_regions[new_index_q];
        pair_held_q <= held_q[held_index_q];
        pair_valid_q <= held_valid_q && held_used_q[held_index_q];
        if (held_index_q == 3'(HeldRegions - 1)) begin
          held_index_q <= '0;
          new_index_q <= new_index_q + 1'b1;
        end else begin
          held_index_q <= held_index_q + 1'b1;
        end
      end
      // regions that only meet do not overlap
      if (pair_valid_q && (pair_new_q.start < pair_held_q.stop)
          && (pair_held_q.start < pair_new_q.stop)) begin
        overlap_q <= 1'b1;
      end
    end
  end

  assign done_o = done_q;
  assign overlap_o = overlap_q;
  assign range_error_o = passes_top(input_q.stop) || passes_top(page_coord_q.stop)
                      || passes_top(page_dist_q.stop) || passes_top(sample_q.stop)
                      || passes_top(coord_q.stop) || passes_top(group_q.stop);

  // regions of the last job handed
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
      held_used_q <= '0;
      held_q <= '0;
    end else if (hold_i) begin
      held_valid_q <= 1'b1;
      held_q[HeldPageCoord] <= page_coord_q;
      held_q[HeldPageDist] <= page_dist_q;
      held_q[HeldSample] <= sample_q;
      held_q[HeldCoord] <= coord_q;
      held_q[HeldGroup] <= group_q;
      held_used_q <= '1;
      held_used_q[HeldGroup] <= group_used_q;
    end else if (release_i) begin
      held_valid_q <= 1'b0;
    end
  end

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> step_q == '0);
  a_hold_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (hold_i || release_i) |-> step_q == '0 && !(hold_i && release_i));
  a_hold_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_i |-> !range_error_o);
  a_job_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    step_q != '0 && !done_o |=> $stable(job_i));
  a_group_product :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    step_q == StepBits'(StepGroupEnd) |->
      product_q == ((job_i.mode != ModeFps) ? ProductBits'(job_i.m) * ProductBits'(job_i.k) * 4 : '0));
  a_region_ends :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_o |-> input_q.stop == input_q.start + EndBits'(input_size_q)
            && sample_q.stop == sample_q.start + (EndBits'(job_i.m) << 2)
            && coord_q.stop == coord_q.start + (EndBits'(job_i.m) << 3)
            && group_q.stop == group_q.start + EndBits'(product_q));
  a_pair_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(held_index_q) < HeldRegions);
  a_step_decodes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_q == {LoadCopies{step_q == StepBits'(StepEnds)}}
    && upper_ends_q == (step_q == StepBits'(StepUpperEnds))
    && input_upper_q == (step_q == StepBits'(StepInputUpper))
    && group_end_q == (step_q == StepBits'(StepGroupEnd))
    && group_upper_q == (step_q == StepBits'(StepGroupUpper))
    && pairing_q == (step_q >= StepBits'(StepFirstPair) && step_q < StepBits'(StepLastCompare))
    && done_q == (step_q == StepBits'(StepDone)));
  a_schedule :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    step_q <= StepBits'(StepDone));
`endif

  if (StepInputUpper >= StepFirstInputPair || StepGroupUpper >= StepDone
      || StepDone >= 2 ** StepBits) begin : g_schedule_check
    $error("region check schedule does not fit");
  end

endmodule
