module hfps_pcache_deliver
  import hfps_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    // shadows the package default
    parameter  cfg_t        CFG        = hfps_pkg::CFG,
    /* verilator lint_on VARHIDDEN */
    parameter  type         page_dlv_t = hfps_pkg::page_dlv_t,
    parameter  type         pending_t  = logic,
    parameter  int unsigned WAITERS    = 32,
    localparam int unsigned LineIdBits = $clog2(CFG.cache_lines)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic discard_i,

    // hits and waiters
    input  logic                      hit_push_i,
    input  pending_t                  hit_entry_i,
    output logic                      hit_ready_o,
    input  logic                      waiter_push_i,
    input  pending_t                  waiter_entry_i,
    input  logic                      waiter_ready_i,
    output logic                      waiter_free_o,
    input  logic                      done_valid_i,
    input  logic     [LineIdBits-1:0] done_line_i,

    // ret register
    input logic                  ret_load_i,
    input logic [LineIdBits-1:0] ret_next_line_i,
    input logic                  ret_pending_i,
    input logic                  ret_pending_next_i,
    input logic [LineIdBits-1:0] ret_line_i,

    // line bank read
    input  logic                    copy_i,
    output logic                    read_o,
    output logic                    bank_read_o,
    output logic   [LineIdBits-1:0] read_line_o,
    output page_t                   read_page_o,
    input  point_t [     Lanes-1:0] slot_i,
    input  dist_t  [     Lanes-1:0] dval_i,

    output logic      dlv_valid_o,
    input  logic      dlv_ready_i,
    output page_dlv_t dlv_o,

    output logic busy_o,
    output logic bus_busy_o
);

  localparam int unsigned HitDepth = 4;
  localparam int unsigned HitCountBits = $clog2(HitDepth + 1);
  localparam int unsigned OutDepth = 2;
  localparam int unsigned OutCountBits = $clog2(OutDepth + 1);

  typedef struct packed {
    tag_t                  tag;
    logic [LineIdBits-1:0] line;
    page_t                 page;
    mask_t                 mask;
  } meta_t;

  // hits, in arrival order
  logic                        hit_valid;
  pending_t                    hit_head;
  logic     [HitCountBits-1:0] hit_count;
  logic                        hit_pop;

  hfps_fifo #(
      .T    (pending_t),
      .DEPTH(HitDepth)
  ) u_hit_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (hit_push_i),
      .in_ready_o (hit_ready_o),
      .in_data_i  (hit_entry_i),
      .out_valid_o(hit_valid),
      .out_ready_i(hit_pop),
      .out_data_o (hit_head),
      .count_o    (hit_count)
  );

  // requests waiting for a fill
  logic                      take_waiter;
  logic                      waiter_sel_valid;
  logic     [LineIdBits-1:0] waiter_line;
  page_t                     waiter_page;
  pending_t                  waiter_last;
  logic     [   WAITERS-1:0] waiter_valid;

  hfps_pcache_waiters #(
      .CFG      (CFG),
      .pending_t(pending_t),
      .WAITERS  (WAITERS)
  ) u_waiters (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (clear_i),
      .push_i            (waiter_push_i),
      .entry_i           (waiter_entry_i),
      .ready_i           (waiter_ready_i),
      .free_o            (waiter_free_o),
      .done_valid_i      (done_valid_i),
      .done_line_i       (done_line_i),
      .ret_load_i        (ret_load_i),
      .ret_next_line_i   (ret_next_line_i),
      .ret_pending_i     (ret_pending_i),
      .ret_pending_next_i(ret_pending_next_i),
      .ret_line_i        (ret_line_i),
      .take_i            (take_waiter),
      .sel_valid_o       (waiter_sel_valid),
      .sel_line_o        (waiter_line),
      .sel_page_o        (waiter_page),
      .last_o            (waiter_last),
      .valid_o           (waiter_valid)
  );

  // delivery choice
  logic                     hit_ok;
  logic                     out_valid;
  logic                     prefer_waiter_q;
  logic                     pick_waiter;
  logic                     take_hit;
  logic                     read_slot;
  logic                     d_valid_q;
  logic                     d_waiter_q;
  meta_t                    d_meta_q;
  logic  [OutCountBits-1:0] out_count;
  logic                     out_ready;
  logic                     out_pop;

  assign hit_ok = hit_valid && !(ret_pending_i && ret_line_i == hit_head.line);

  assign out_pop = out_valid && dlv_ready_i;
  assign read_slot = !copy_i && !discard_i
      && (32'(out_count) + 32'(d_valid_q) < OutDepth || out_pop);
  // a hit held back by a ret of its line does not hand its turn to a waiter, to keep the ret
  // compare off the read address select
  assign pick_waiter = waiter_sel_valid && (prefer_waiter_q || !hit_valid);
  assign take_waiter = read_slot && pick_waiter;
  assign take_hit = read_slot && hit_ok && !pick_waiter;
  assign hit_pop = take_hit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_waiter_q <= 1'b0;
      d_valid_q       <= 1'b0;
    end else if (clear_i) begin
      prefer_waiter_q <= 1'b0;
      d_valid_q       <= 1'b0;
    end else begin
      if (take_waiter || take_hit) begin
        prefer_waiter_q <= take_hit;
      end
      d_valid_q <= take_waiter || take_hit;
    end
  end

  // loaded every cycle, because d_valid_q marks the one cycle in which it is used. A waiter's
  // entry is read from its slot in the next cycle, so that only the line is selected in time for
  // the read address.
  always_ff @(posedge clk_i) begin
    d_waiter_q    <= pick_waiter;
    d_meta_q.tag  <= hit_head.tag;
    d_meta_q.line <= hit_head.line;
    d_meta_q.page <= hit_head.page;
    d_meta_q.mask <= hit_head.mask;
  end

  // the read address takes the hit unless a waiter is preferred and found, or no hit is queued.
  // This matches the choice whenever a read is made, and leaves the waiter search out of the
  // select when a hit has the turn.
  logic read_hit;

  assign read_hit    = prefer_waiter_q ? !waiter_sel_valid : hit_valid;
  assign read_o      = take_waiter || take_hit;
  // the banks read whenever a hit or a waiter is queued, whether or not it is taken, to keep the
  // delivery room and the choice off the read enables. Only the read of a take is used.
  assign bank_read_o = !copy_i && (hit_valid || waiter_sel_valid);
  assign read_line_o = read_hit ? hit_head.line : waiter_line;
  assign read_page_o = read_hit ? hit_head.page : waiter_page;

  // delivery output
  page_dlv_t out_entry;

  always_comb begin
    if (d_waiter_q) begin
      out_entry.tag  = waiter_last.tag;
      out_entry.line = waiter_last.line;
      out_entry.page = waiter_last.page;
      out_entry.mask = waiter_last.mask;
    end else begin
      out_entry.tag  = d_meta_q.tag;
      out_entry.line = d_meta_q.line;
      out_entry.page = d_meta_q.page;
      out_entry.mask = d_meta_q.mask;
    end
    out_entry.slot = slot_i;
    out_entry.dval = dval_i;
  end

  hfps_fifo #(
      .T    (page_dlv_t),
      .DEPTH(OutDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (d_valid_q),
      .in_ready_o (out_ready),
      .in_data_i  (out_entry),
      .out_valid_o(out_valid),
      .out_ready_i(dlv_ready_i),
      .out_data_o (dlv_o),
      .count_o    (out_count)
  );

  // nothing is offered in the cycle that clears the queue
  assign dlv_valid_o = out_valid && !clear_i;

  assign busy_o      = hit_valid || (waiter_valid != '0) || d_valid_q || out_valid;
  assign bus_busy_o  = d_valid_q || out_valid;

`ifndef SYNTHESIS
  // the checks take the clear as sampled before the edge, as the flops do. Simulators differ on
  // whether a disable reads a register loaded at this edge before or after its update.
  let sampled_clear = $sampled(
      clear_i
  );

  // exactly one delivery
  int unsigned undelivered_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      undelivered_q <= 0;
    end else if (clear_i) begin
      undelivered_q <= 0;
    end else begin
      undelivered_q <= undelivered_q + 32'(hit_push_i) + 32'(waiter_push_i) - 32'(out_pop);
    end
  end

  a_delivered_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni || sampled_clear)
    undelivered_q == 32'(hit_count) + 32'($countones(
      waiter_valid
  )) + 32'(d_valid_q) + 32'(out_count));

  a_dlv_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || sampled_clear)
    dlv_valid_o && !dlv_ready_i |=> dlv_valid_o && $stable(
      dlv_o
  ));
  a_out_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni || sampled_clear) d_valid_q |-> out_ready);
  a_push_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(hit_push_i && waiter_push_i));
  a_bank_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni || sampled_clear) read_o |-> bank_read_o);
  a_copy_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni || sampled_clear) copy_i |-> !read_o);
`endif

endmodule
