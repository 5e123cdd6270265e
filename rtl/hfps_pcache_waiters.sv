module hfps_pcache_waiters
  import hfps_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    // shadows the package default
    parameter  cfg_t        CFG          = hfps_pkg::CFG,
    /* verilator lint_on VARHIDDEN */
    parameter  type         pending_t    = logic,
    parameter  int unsigned WAITERS      = 32,
    localparam int unsigned LineIdBits   = $clog2(CFG.cache_lines),
    localparam int unsigned WaiterIdBits = $clog2(WAITERS)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // waiting requests
    input  logic     push_i,
    input  pending_t entry_i,
    input  logic     ready_i,
    output logic     free_o,

    input logic                  done_valid_i,
    input logic [LineIdBits-1:0] done_line_i,

    // ret register, now and in the next cycle
    input logic                  ret_load_i,
    input logic [LineIdBits-1:0] ret_next_line_i,
    input logic                  ret_pending_i,
    input logic                  ret_pending_next_i,
    input logic [LineIdBits-1:0] ret_line_i,

    // lowest slot ready for delivery, and the slot offered in the previous cycle
    input  logic                      take_i,
    output logic                      sel_valid_o,
    output logic     [LineIdBits-1:0] sel_line_o,
    output page_t                     sel_page_o,
    output pending_t                  last_o,
    output logic     [   WAITERS-1:0] valid_o
);

  logic     [     WAITERS-1:0] waiter_valid_q;
  logic     [     WAITERS-1:0] waiter_ready_q;
  logic     [     WAITERS-1:0] waiter_ok_q;
  pending_t [     WAITERS-1:0] waiter_q;
  logic                        waiter_free_q;
  logic                        free_two;
  logic     [WaiterIdBits-1:0] waiter_free_id;
  logic     [     WAITERS-1:0] done_match;

  always_comb begin
    waiter_free_id = '0;
    for (int w = WAITERS - 1; w >= 0; w--) begin
      if (!waiter_valid_q[w]) begin
        waiter_free_id = WaiterIdBits'(w);
      end
    end
    for (int w = 0; w < WAITERS; w++) begin
      done_match[w] = done_valid_i && waiter_q[w].line == done_line_i;
    end
  end

  // at least two free slots, by a tree rather than a chain
  always_comb begin
    logic [WAITERS-1:0] one;
    logic [WAITERS-1:0] two;
    one = ~waiter_valid_q;
    two = '0;
    for (int width = WAITERS / 2; width >= 1; width = width / 2) begin
      for (int n = 0; n < width; n++) begin
        two[n] = two[2*n] || two[2*n+1] || (one[2*n] && one[2*n+1]);
        one[n] = one[2*n] || one[2*n+1];
      end
    end
    free_two = two[0];
  end

  // whether a slot is free is registered a cycle ahead, from the count of free slots, to keep the
  // valid bits off the lookup's action stage. A push takes a slot and a take frees one.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiter_free_q <= 1'b1;
    end else if (clear_i) begin
      waiter_free_q <= 1'b1;
    end else begin
      waiter_free_q <= free_two || take_i || (waiter_free_q && !push_i);
    end
  end

  // entry of a slot given as a one-hot
  function automatic pending_t entry_of(logic [WAITERS-1:0] onehot,
                                        pending_t [WAITERS-1:0] entries);
    entry_of = '0;
    for (int w = 0; w < WAITERS; w++) begin
      entry_of = entry_of | (onehot[w] ? entries[w] : '0);
    end
  endfunction

  // lowest slot that may be delivered, as a one-hot
  logic [   WAITERS-1:0] sel_onehot;
  logic [   WAITERS-1:0] last_onehot_q;
  logic                  sel_valid;
  logic [LineIdBits-1:0] sel_line;

  always_comb begin
    logic [WAITERS-1:0] upto;
    upto = waiter_ok_q;
    for (int span = 1; span < WAITERS; span = span * 2) begin
      upto = upto | (upto << span);
    end
    sel_onehot = waiter_ok_q & ~(upto << 1);
  end

  // the rest of the entry is read from the slot in the next cycle, when the delivery needs it
  always_ff @(posedge clk_i) begin
    last_onehot_q <= sel_onehot;
  end

  // the line for the bank's read address is chosen by a select tree of its own, which keeps the
  // one-hot and its fanout off that address.
  always_comb begin
    logic [WAITERS-1:0]                 found;
    logic [WAITERS-1:0][LineIdBits-1:0] line;
    found = waiter_ok_q;
    for (int w = 0; w < WAITERS; w++) begin
      line[w] = waiter_q[w].line;
    end
    for (int width = WAITERS / 2; width >= 1; width = width / 2) begin
      for (int n = 0; n < width; n++) begin
        line[n]  = found[2*n] ? line[2*n] : line[2*n+1];
        found[n] = found[2*n] || found[2*n+1];
      end
    end
    sel_line  = line[0];
    sel_valid = found[0];
  end

  // a slot may be delivered when it is valid and ready and no accepted ret of its line waits to
  // be written. That is found a cycle ahead and registered per slot, to keep the compares off the
  // choice and the line bank's read address. A free slot is checked with the entry that may be
  // pushed into it.
  logic [LineIdBits-1:0] ret_line_next;

  assign ret_line_next = ret_load_i ? ret_next_line_i : ret_line_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiter_ok_q <= '0;
    end else if (clear_i) begin
      waiter_ok_q <= '0;
    end else begin
      for (int w = 0; w < WAITERS; w++) begin
        logic held;
        held = ret_pending_next_i
            && ret_line_next == (waiter_valid_q[w] ? waiter_q[w].line : entry_i.line);
        if (take_i && sel_onehot[w]) begin
          waiter_ok_q[w] <= 1'b0;
        end else if (push_i && waiter_free_id == WaiterIdBits'(w)) begin
          waiter_ok_q[w] <= ready_i && !held;
        end else begin
          waiter_ok_q[w] <= waiter_valid_q[w] && (waiter_ready_q[w] || done_match[w]) && !held;
        end
      end
    end
  end

  // waiter table
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiter_valid_q <= '0;
      waiter_ready_q <= '0;
    end else if (clear_i) begin
      waiter_valid_q <= '0;
      waiter_ready_q <= '0;
    end else begin
      for (int w = 0; w < WAITERS; w++) begin
        if (take_i && sel_onehot[w]) begin
          waiter_valid_q[w] <= 1'b0;
          waiter_ready_q[w] <= 1'b0;
        end else if (done_match[w]) begin
          waiter_ready_q[w] <= 1'b1;
        end
      end
      if (push_i) begin
        waiter_valid_q[waiter_free_id] <= 1'b1;
        waiter_ready_q[waiter_free_id] <= ready_i;
      end
    end
  end

  // the first free slot takes the entry in every cycle, and a push only marks it valid, to keep
  // the push off the slots' enables
  always_ff @(posedge clk_i) begin
    if (waiter_free_q) begin
      waiter_q[waiter_free_id] <= entry_i;
    end
  end

  assign free_o      = waiter_free_q;
  assign sel_valid_o = sel_valid;
  assign sel_line_o  = sel_line;
  assign sel_page_o  = entry_of(sel_onehot, waiter_q).page;
  assign last_o      = entry_of(last_onehot_q, waiter_q);
  assign valid_o     = waiter_valid_q;

`ifndef SYNTHESIS
  // the checks take the clear as sampled before the edge, as the flops do. Simulators differ on
  // whether a disable reads a register loaded at this edge before or after its update.
  let sampled_clear = $sampled(
      clear_i
  );

  logic [WAITERS-1:0] waiter_ok;

  always_comb begin
    for (int w = 0; w < WAITERS; w++) begin
      waiter_ok[w] = waiter_valid_q[w] && waiter_ready_q[w]
          && !(ret_pending_i && ret_line_i == waiter_q[w].line);
    end
  end

  a_waiter_pinned :
  assert property (@(posedge clk_i) disable iff (!rst_ni || sampled_clear) push_i |-> waiter_free_q);
  a_free_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni || sampled_clear)
    waiter_free_q == (waiter_valid_q != '1));
  a_ok_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni || sampled_clear) waiter_ok_q == waiter_ok);
  a_sel_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni || sampled_clear) $onehot0(
      sel_onehot
  ) && sel_valid == (sel_onehot != '0) && (!sel_valid || sel_line == entry_of(
      sel_onehot, waiter_q
  ).line));
  a_take_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni || sampled_clear)
    take_i |-> sel_valid && (sel_onehot & waiter_ok) != '0);
`endif

endmodule
