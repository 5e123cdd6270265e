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

    // ret register
    input logic                  ret_load_i,
    input logic [LineIdBits-1:0] ret_next_line_i,
    input logic                  ret_pending_i,
    input logic [LineIdBits-1:0] ret_line_i,

    // oldest slot ready for delivery
    input  logic                   take_i,
    output logic                   sel_valid_o,
    output pending_t               sel_o,
    output logic     [WAITERS-1:0] valid_o
);

  logic     [     WAITERS-1:0] waiter_valid_q;
  logic     [     WAITERS-1:0] waiter_ready_q;
  pending_t [     WAITERS-1:0] waiter_q;
  logic                        waiter_free;
  logic     [WaiterIdBits-1:0] waiter_free_id;
  logic     [     WAITERS-1:0] waiter_ok;
  logic                        waiter_sel_valid;
  logic     [WaiterIdBits-1:0] waiter_sel;

  always_comb begin
    waiter_free    = 1'b0;
    waiter_free_id = '0;
    for (int w = WAITERS - 1; w >= 0; w--) begin
      if (!waiter_valid_q[w]) begin
        waiter_free    = 1'b1;
        waiter_free_id = WaiterIdBits'(w);
      end
    end
  end

  // each waiter's line is compared with the ret register's next line a cycle ahead, to keep the
  // compare off the delivery choice. A free slot is compared with the entry that may be pushed.
  logic [WAITERS-1:0] ret_match_q;

  always_ff @(posedge clk_i) begin
    for (int w = 0; w < WAITERS; w++) begin
      logic [LineIdBits-1:0] line;
      line = waiter_valid_q[w] ? waiter_q[w].line : entry_i.line;
      ret_match_q[w] <= ret_load_i ? (ret_next_line_i == line) : (ret_line_i == line);
    end
  end

  // a line whose accepted ret has not been written yet is not read
  always_comb begin
    for (int w = 0; w < WAITERS; w++) begin
      waiter_ok[w] = waiter_valid_q[w] && waiter_ready_q[w] && !(ret_pending_i && ret_match_q[w]);
    end
    waiter_sel_valid = 1'b0;
    waiter_sel       = '0;
    for (int w = WAITERS - 1; w >= 0; w--) begin
      if (waiter_ok[w]) begin
        waiter_sel_valid = 1'b1;
        waiter_sel       = WaiterIdBits'(w);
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
      if (done_valid_i) begin
        for (int w = 0; w < WAITERS; w++) begin
          if (waiter_q[w].line == done_line_i) begin
            waiter_ready_q[w] <= 1'b1;
          end
        end
      end
      if (take_i) begin
        waiter_valid_q[waiter_sel] <= 1'b0;
        waiter_ready_q[waiter_sel] <= 1'b0;
      end
      if (push_i) begin
        waiter_valid_q[waiter_free_id] <= 1'b1;
        waiter_ready_q[waiter_free_id] <= ready_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      waiter_q[waiter_free_id] <= entry_i;
    end
  end

  assign free_o      = waiter_free;
  assign sel_valid_o = waiter_sel_valid;
  assign sel_o       = waiter_q[waiter_sel];
  assign valid_o     = waiter_valid_q;

`ifndef SYNTHESIS
  // the checks take the clear as sampled before the edge, as the flops do. Simulators differ on
  // whether a disable reads a register loaded at this edge before or after its update.
  let sampled_clear = $sampled(
      clear_i
  );

  logic [WAITERS-1:0] ret_same_line;

  always_comb begin
    for (int w = 0; w < WAITERS; w++) begin
      ret_same_line[w] = (ret_line_i == waiter_q[w].line);
    end
  end

  a_waiter_pinned :
  assert property (@(posedge clk_i) disable iff (!rst_ni || sampled_clear) push_i |-> waiter_free);
  a_ret_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni || sampled_clear)
    ret_pending_i |-> (waiter_valid_q & (ret_match_q ^ ret_same_line)) == '0);
  a_take_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni || sampled_clear)
    take_i |-> sel_valid_o && waiter_ok[waiter_sel]);
`endif

endmodule
