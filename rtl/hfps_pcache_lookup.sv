module hfps_pcache_lookup
  import hfps_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    // shadows the package default
    parameter  cfg_t        CFG        = hfps_pkg::CFG,
    /* verilator lint_on VARHIDDEN */
    parameter  type         page_req_t = hfps_pkg::page_req_t,
    localparam int unsigned Lines      = CFG.cache_lines,
    localparam int unsigned LineIdBits = $clog2(CFG.cache_lines)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic discard_i,

    // request input
    input  logic      req_valid_i,
    output logic      req_ready_o,
    input  page_req_t req_i,
    output logic      head_valid_o,

    // line table
    input logic  [Lines-1:0] line_valid_i,
    input logic  [Lines-1:0] line_filling_i,
    input page_t [Lines-1:0] line_page_i,
    input logic  [Lines-1:0] pin_full_i,
    input logic  [Lines-1:0] alloc_onehot_i,

    // victim and miss handlers
    input logic                  victim_valid_i,
    input logic [LineIdBits-1:0] victim_i,
    input logic [     Lines-1:0] victim_onehot_i,
    input logic                  victim_dirty_i,
    input logic                  mshr_free_i,
    input logic                  waiter_free_i,
    input logic                  hit_ready_i,
    input logic                  wb_free_i,

    // action stage
    output logic                       act_valid_o,
    output page_req_t                  act_o,
    output logic                       act_found_o,
    output logic      [LineIdBits-1:0] act_line_o,
    output logic      [     Lines-1:0] act_onehot_o,
    output logic      [     Lines-1:0] act_claim_o,
    output logic                       done_o,
    output logic                       hit_o,
    output logic                       join_o,
    output logic                       miss_o,
    output logic                       alloc_o
);

  // request queue of two entries whose head always sits in the first one, so that the tag match
  // reads the page straight from a register rather than through a read pointer's select.
  logic      [1:0] req_count_q;
  page_req_t       req_slot_q     [2];
  logic            req_fifo_ready;
  logic            req_push;
  logic            head_valid;
  page_req_t       head;
  logic            head_pop;

  assign req_ready_o    = req_fifo_ready || discard_i;
  assign req_fifo_ready = req_count_q != 2'd2;
  assign req_push       = req_valid_i && !discard_i && req_fifo_ready;
  assign head_valid     = req_count_q != '0;
  assign head           = req_slot_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_count_q <= '0;
    end else if (clear_i || discard_i) begin
      req_count_q <= '0;
    end else begin
      req_count_q <= req_count_q + 2'(req_push) - 2'(head_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_pop) begin
      req_slot_q[0] <= (req_count_q == 2'd2) ? req_slot_q[1] : req_i;
    end else if (!head_valid) begin
      req_slot_q[0] <= req_i;
    end
    if (req_count_q == 2'd1 && !head_pop) begin
      req_slot_q[1] <= req_i;
    end
  end

  assign head_valid_o = head_valid;

  // tag match
  logic [     Lines-1:0] match;
  logic                  head_found;
  logic [LineIdBits-1:0] head_line;
  logic                  load_found;
  logic [LineIdBits-1:0] load_line;

  always_comb begin
    head_found = 1'b0;
    head_line  = '0;
    for (int l = 0; l < Lines; l++) begin
      match[l]   = line_valid_i[l] && line_page_i[l] == head.page;
      head_found = head_found || match[l];
      head_line  = head_line | (match[l] ? LineIdBits'(l) : '0);
    end
  end

  // the match was taken before this cycle's allocation lands in the table. A request for the page
  // being allocated joins that fill, and one that matched the victim's old page becomes a miss.
  logic                       miss_alloc;
  logic                       act_valid_q;
  page_req_t                  act_q;
  logic                       act_found_q;
  logic      [LineIdBits-1:0] act_line_q;
  logic      [     Lines-1:0] act_onehot_q;
  logic      [     Lines-1:0] act_claim_q;
  logic                       act_load;
  logic                       look_done;
  logic      [     Lines-1:0] load_onehot;
  logic                       head_same_page;

  assign head_same_page = head.page == act_q.page;

  always_comb begin
    load_found = head_found;
    load_line  = head_line;
    if (miss_alloc) begin
      if (head_same_page) begin
        load_found = 1'b1;
        load_line  = victim_i;
      end else if (head_line == victim_i) begin
        load_found = 1'b0;
      end
    end
  end

  always_comb begin
    for (int l = 0; l < Lines; l++) begin
      if (miss_alloc && head_same_page) begin
        load_onehot[l] = victim_onehot_i[l];
      end else begin
        load_onehot[l] = match[l] && !alloc_onehot_i[l];
      end
    end
  end

  assign act_load = head_valid && !discard_i && (!act_valid_q || look_done);
  assign head_pop = act_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_valid_q <= 1'b0;
      act_claim_q <= '0;
    end else if (clear_i || discard_i) begin
      act_valid_q <= 1'b0;
      act_claim_q <= '0;
    end else if (act_load) begin
      act_valid_q <= 1'b1;
      act_claim_q <= load_onehot;
    end else if (look_done) begin
      act_valid_q <= 1'b0;
      act_claim_q <= '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (act_load) begin
      act_q        <= head;
      act_found_q  <= load_found;
      act_line_q   <= load_line;
      act_onehot_q <= load_onehot;
    end
  end

  // action on the registered match
  logic look_filling;
  logic look_pin_full;
  logic look_hit;
  logic look_join;
  logic look_miss;

  assign look_filling = (line_filling_i & act_onehot_q) != '0;
  assign look_pin_full = (pin_full_i & act_onehot_q) != '0;

  assign look_hit = act_found_q && !look_filling;
  assign look_join = act_found_q && look_filling;
  assign look_miss = !act_found_q;

  always_comb begin
    look_done = 1'b0;
    if (act_valid_q && !discard_i) begin
      if (look_hit) begin
        look_done = hit_ready_i && !look_pin_full;
      end else if (look_join) begin
        look_done = waiter_free_i && !look_pin_full;
      end else begin
        look_done = mshr_free_i && waiter_free_i && victim_valid_i
            && (!victim_dirty_i || wb_free_i);
      end
    end
  end

  assign miss_alloc   = look_done && look_miss;

  assign act_valid_o  = act_valid_q;
  assign act_o        = act_q;
  assign act_found_o  = act_found_q;
  assign act_line_o   = act_line_q;
  assign act_onehot_o = act_onehot_q;
  assign act_claim_o  = act_claim_q;
  assign done_o       = look_done;
  assign hit_o        = look_hit;
  assign join_o       = look_join;
  assign miss_o       = look_miss;
  assign alloc_o      = miss_alloc;

`ifndef SYNTHESIS
  // the checks take the clear as sampled before the edge, as the flops do. Simulators differ on
  // whether a disable reads a register loaded at this edge before or after its update.
  let sampled_clear = $sampled(
      clear_i
  );

  logic [Lines-1:0] act_match;

  always_comb begin
    for (int l = 0; l < Lines; l++) begin
      act_match[l] = line_valid_i[l] && line_page_i[l] == act_q.page;
    end
  end

  a_req_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_count_q <= 2'd2);
  a_head_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    head_valid && !head_pop && !clear_i && !discard_i |=> head_valid && $stable(
      head
  ));
  a_page_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni || sampled_clear) head_valid |-> $onehot0(
      match
  ));
  a_act_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni || sampled_clear)
    act_valid_q |-> (act_found_q ? act_match[act_line_q] : act_match == '0));
  a_act_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni || sampled_clear)
    act_valid_q |-> act_onehot_q == (act_found_q ? Lines'(1) << act_line_q : '0));
`endif

endmodule
