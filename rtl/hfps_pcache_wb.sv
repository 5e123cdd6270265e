module hfps_pcache_wb
  import hfps_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    // shadows the package default
    parameter  cfg_t        CFG        = hfps_pkg::CFG,
    /* verilator lint_on VARHIDDEN */
    parameter  type         wr_req_t   = hfps_pkg::wr_req_t,
    parameter  type         wr_dat_t   = hfps_pkg::wr_dat_t,
    parameter  type         wr_rsp_t   = hfps_pkg::wr_rsp_t,
    parameter  int unsigned WBS        = 16,
    localparam int unsigned WbIdBits   = $clog2(WBS),
    localparam int unsigned LineIdBits = $clog2(CFG.cache_lines),
    localparam int unsigned RecordBits = 8 * PageDistBytes,
    localparam int unsigned HighShift  = $clog2(PageCoordBytes) + PageBits
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          clear_i,
    input logic                          discard_i,
    input logic [          AddrBits-1:0] dist_base_i,
    input logic [AddrBits-HighShift-1:0] dist_high_next_i,

    // allocation inputs
    output logic                   alloc_ready_o,
    input  logic                   alloc_valid_i,
    input  page_t                  alloc_page_i,
    input  logic  [LineIdBits-1:0] alloc_line_i,

    // pending page responses
    input  page_t           match_page_i,
    output logic  [WBS-1:0] match_o,
    output logic  [WBS-1:0] done_o,

    // distance bank copy
    output logic                  copy_valid_o,
    output logic [LineIdBits-1:0] copy_line_o,
    input  logic [RecordBits-1:0] copy_data_i,

    // memory port
    output logic    wr_req_valid_o,
    input  logic    wr_req_ready_i,
    output wr_req_t wr_req_o,
    output logic    wr_dat_valid_o,
    input  logic    wr_dat_ready_i,
    output wr_dat_t wr_dat_o,
    input  logic    wr_rsp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // port captures error responses
    input  wr_rsp_t wr_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic busy_o,
    output logic bus_busy_o
);

  localparam int unsigned BufDepth = 4;
  localparam int unsigned BufPtrBits = $clog2(BufDepth);
  localparam int unsigned BufCountBits = $clog2(BufDepth + 1);
  localparam int unsigned DistBeats = PageDistBytes / (DataBits / 8);
  localparam int unsigned DistShift = $clog2(PageDistBytes);

  typedef struct packed {
    logic [WbIdBits-1:0]   id;
    logic [LineIdBits-1:0] line;
  } copy_t;

  // tracking table
  logic  [     WBS-1:0]          valid_q;
  page_t [     WBS-1:0]          page_q;
  logic  [     WBS-1:0][WBS-1:0] wait_q;
  logic  [     WBS-1:0]          wait_busy_q;
  logic                          free_valid_q;
  logic                          free_two;
  logic  [WbIdBits-1:0]          free_id;

  always_comb begin
    logic free_one;
    free_one = 1'b0;
    free_two = 1'b0;
    free_id  = '0;
    for (int w = WBS - 1; w >= 0; w--) begin
      if (!valid_q[w]) begin
        free_two = free_two || free_one;
        free_one = 1'b1;
        free_id  = WbIdBits'(w);
      end
    end
  end

  always_comb begin
    done_o = '0;
    if (wr_rsp_valid_i) begin
      done_o[wr_rsp_i.id[WbIdBits-1:0]] = 1'b1;
    end
  end

  // an entry whose response arrives in this cycle no longer orders anything. The lookup's match
  // leaves that to the MSHR, to keep the response off the read issue path.
  always_comb begin
    for (int w = 0; w < WBS; w++) begin
      match_o[w] = valid_q[w] && page_q[w] == match_page_i;
    end
  end

  assign alloc_ready_o = free_valid_q;

  // the copy obeys the discard from its second cycle, to keep the input off the distance banks'
  // read select. A record copied in the first cycle is not presented to the bus.
  logic discard_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      discard_q <= 1'b0;
    end else begin
      discard_q <= discard_i;
    end
  end

  // copy queue
  logic                   copy_in_ready;
  logic                   copy_out_valid;
  copy_t                  copy_head;
  copy_t                  copy_entry;
  logic                   copy_read;

  // the copy queue takes an entry a cycle after its allocation, from registers, to keep the
  // allocation's decode and the flush line off the queue's slots
  logic                   alloc_valid_q;
  logic  [  WbIdBits-1:0] alloc_id_q;
  logic  [LineIdBits-1:0] alloc_line_q;

  assign copy_entry.id   = alloc_id_q;
  assign copy_entry.line = alloc_line_q;

  hfps_fifo #(
      .T    (copy_t),
      .DEPTH(WBS)
  ) u_copy_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (alloc_valid_q),
      .in_ready_o (copy_in_ready),
      .in_data_i  (copy_entry),
      .out_valid_o(copy_out_valid),
      .out_ready_i(copy_read),
      .out_data_o (copy_head),
      /* verilator lint_off PINCONNECTEMPTY */
      // fill level unused
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // data buffer
  logic  [    BufDepth-1:0][RecordBits-1:0] buf_data_q;
  logic  [    BufDepth-1:0][  WbIdBits-1:0] buf_id_q;
  logic  [    BufDepth-1:0][  AddrBits-1:0] buf_addr_q;
  logic  [  BufPtrBits-1:0]                 buf_head_q;
  logic  [  BufPtrBits-1:0]                 aw_slot_q;
  logic  [BufCountBits-1:0]                 buf_count_q;
  logic  [BufCountBits-1:0]                 aw_loaded_q;
  logic  [BufCountBits-1:0]                 aw_accepted_q;
  logic                                     beat_q;
  logic                                     copy_pending_q;
  logic  [    WbIdBits-1:0]                 copy_id_q;
  page_t                                    copy_page_q;
  logic  [  BufPtrBits-1:0]                 buf_tail;
  logic                                     buf_push;
  logic                                     buf_pop;

  assign copy_read = copy_out_valid && !discard_q
      && (BufCountBits'(buf_count_q) + BufCountBits'(copy_pending_q) < BufCountBits'(BufDepth));
  assign copy_valid_o = copy_read;
  assign copy_line_o = copy_head.line;
  assign buf_push = copy_pending_q;
  assign buf_tail = buf_head_q + BufPtrBits'(buf_count_q);

  // address channel
  logic    aw_valid_q;
  wr_req_t aw_q;
  logic    aw_take;
  logic    aw_load;
  logic [WbIdBits-1:0] aw_id;

  assign aw_id = buf_id_q[aw_slot_q];
  assign aw_take = aw_valid_q && wr_req_ready_i;
  assign aw_load = !discard_i && (aw_loaded_q < buf_count_q) && !wait_busy_q[aw_id]
      && (!aw_valid_q || aw_take);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
    end else if (clear_i) begin
      aw_valid_q <= 1'b0;
    end else if (aw_load) begin
      aw_valid_q <= 1'b1;
    end else if (aw_take) begin
      aw_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_load) begin
      aw_q.addr <= buf_addr_q[aw_slot_q];
      aw_q.len  <= LenBits'(DistBeats - 1);
      aw_q.id   <= LidBits'(aw_id);
    end
  end

  assign wr_req_valid_o = aw_valid_q && !clear_i;
  assign wr_req_o       = aw_q;

  // data channel
  logic w_take;

  assign wr_dat_valid_o = (aw_accepted_q != '0) && !clear_i;
  assign wr_dat_o.data  = beat_q ? buf_data_q[buf_head_q][RecordBits-1:DataBits]
                                 : buf_data_q[buf_head_q][DataBits-1:0];
  assign wr_dat_o.strb = '1;
  assign wr_dat_o.last = beat_q;
  assign w_take = (aw_accepted_q != '0) && wr_dat_ready_i;
  assign buf_pop = w_take && beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_head_q     <= '0;
      aw_slot_q      <= '0;
      buf_count_q    <= '0;
      aw_loaded_q    <= '0;
      aw_accepted_q  <= '0;
      beat_q         <= 1'b0;
      copy_pending_q <= 1'b0;
    end else if (clear_i) begin
      buf_head_q     <= '0;
      aw_slot_q      <= '0;
      buf_count_q    <= '0;
      aw_loaded_q    <= '0;
      aw_accepted_q  <= '0;
      beat_q         <= 1'b0;
      copy_pending_q <= 1'b0;
    end else begin
      copy_pending_q <= copy_read;
      if (w_take) begin
        beat_q <= !beat_q;
      end
      if (buf_pop) begin
        buf_head_q <= buf_head_q + 1'b1;
      end
      if (aw_load) begin
        aw_slot_q <= aw_slot_q + 1'b1;
      end
      buf_count_q   <= buf_count_q + BufCountBits'(buf_push) - BufCountBits'(buf_pop);
      aw_loaded_q   <= aw_loaded_q + BufCountBits'(aw_load) - BufCountBits'(buf_pop);
      aw_accepted_q <= aw_accepted_q + BufCountBits'(aw_take) - BufCountBits'(buf_pop);
    end
  end

  // the page is added to the base's bits below HighShift, and a carry out of them selects the
  // high bits plus one, which the command registers hold
  localparam int unsigned LowBits = HighShift - DistShift;

  logic [LowBits:0] buf_low;
  logic [AddrBits-HighShift-1:0] buf_high;

  hfps_pcache_add #(
      .WIDTH(LowBits + 1)
  ) u_buf_add (
      .a_i  ({1'b0, dist_base_i[HighShift-1:DistShift]}),
      .b_i  ((LowBits + 1)'(copy_page_q)),
      .sum_o(buf_low)
  );
  assign buf_high = buf_low[LowBits] ? dist_high_next_i : dist_base_i[AddrBits-1:HighShift];

  always_ff @(posedge clk_i) begin
    if (copy_read) begin
      copy_id_q   <= copy_head.id;
      copy_page_q <= page_q[copy_head.id];
    end
    if (buf_push) begin
      buf_data_q[buf_tail] <= copy_data_i;
      buf_id_q[buf_tail]   <= copy_id_q;
      buf_addr_q[buf_tail] <= {buf_high, buf_low[LowBits-1:0], dist_base_i[DistShift-1:0]};
    end
  end

  // tracking updates
  page_t           alloc_page_q;
  logic  [WBS-1:0] alloc_wait;

  // a new entry's wait mask is found and written a cycle late, from the entries that were valid
  // before it, to keep the lookup and the line table's page select off the table. Nothing reads
  // the mask that early, because the entry's record is still being copied.
  always_comb begin
    for (int w = 0; w < WBS; w++) begin
      alloc_wait[w] = valid_q[w] && (WbIdBits'(w) != alloc_id_q) && page_q[w] == alloc_page_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q       <= '0;
      alloc_valid_q <= 1'b0;
      free_valid_q  <= 1'b1;
    end else if (clear_i) begin
      valid_q       <= '0;
      alloc_valid_q <= 1'b0;
      free_valid_q  <= 1'b1;
    end else begin
      // a free entry is known a cycle ahead, to keep the valid bits off the lookup's action
      free_valid_q <= free_two || wr_rsp_valid_i || (free_valid_q && !alloc_valid_i);
      valid_q <= valid_q & ~done_o;
      alloc_valid_q <= alloc_valid_i;
      if (alloc_valid_i) begin
        valid_q[free_id] <= 1'b1;
      end
    end
  end

  // every new entry's mask is written before it is read, so the clear leaves the masks alone,
  // which keeps it off their inputs. Whether a mask still holds a bit is registered beside it, to
  // keep the reduction off the address load.
  logic [WBS-1:0][WBS-1:0] wait_next;

  always_comb begin
    for (int w = 0; w < WBS; w++) begin
      wait_next[w] = wait_q[w] & ~done_o;
    end
    if (alloc_valid_q) begin
      wait_next[alloc_id_q] = alloc_wait & ~done_o;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q      <= '0;
      wait_busy_q <= '0;
    end else begin
      wait_q <= wait_next;
      for (int w = 0; w < WBS; w++) begin
        wait_busy_q[w] <= wait_next[w] != '0;
      end
    end
  end

  // the first free entry takes the page in every cycle, to keep the allocation off the pages
  always_ff @(posedge clk_i) begin
    if (free_valid_q) begin
      page_q[free_id] <= alloc_page_i;
    end
    alloc_id_q   <= free_id;
    alloc_line_q <= alloc_line_i;
    alloc_page_q <= alloc_page_i;
  end

  // entries awaiting response
  logic [WBS-1:0] issued_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
    end else if (clear_i) begin
      issued_q <= '0;
    end else begin
      issued_q <= issued_q & ~done_o;
      if (aw_take) begin
        issued_q[aw_q.id[WbIdBits-1:0]] <= 1'b1;
      end
    end
  end

  assign busy_o = (valid_q != '0) || copy_out_valid || copy_pending_q || (buf_count_q != '0)
                || aw_valid_q;
  // records whose address was never presented stay behind under discard, so only a presented
  // address, or data or a response owed to a taken address, counts as bus work
  assign bus_busy_o = copy_pending_q || aw_valid_q || (aw_accepted_q != '0) || (issued_q != '0);

`ifndef SYNTHESIS
  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !clear_i && alloc_valid_i |-> free_valid_q);
  a_copy_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !clear_i && alloc_valid_q |-> copy_in_ready);
  a_free_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !clear_i |-> free_valid_q == (valid_q != '1));
  a_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !clear_i && wr_rsp_valid_i |-> valid_q[wr_rsp_i.id[WbIdBits-1:0]]);
  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_req_valid_o && !wr_req_ready_i |=> clear_i || wr_req_valid_o && $stable(
      wr_req_o
  ));
  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_dat_valid_o && !wr_dat_ready_i |=> clear_i || wr_dat_valid_o && $stable(
      wr_dat_o
  ));
  a_buf_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !clear_i |-> buf_count_q <= BufCountBits'(BufDepth) && aw_accepted_q <= aw_loaded_q
        && aw_loaded_q <= buf_count_q);
  a_wait_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !clear_i && aw_load |-> !(alloc_valid_q && alloc_id_q == aw_id));
  a_aw_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !clear_i |-> aw_slot_q == buf_head_q + BufPtrBits'(aw_loaded_q));
  // two write-backs of one page never share the bus, because the memory may commit them in either order
  a_one_per_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !clear_i && aw_load |-> wait_q[aw_id] == '0);
  logic [WBS-1:0] wait_held;

  always_comb begin
    for (int w = 0; w < WBS; w++) begin
      wait_held[w] = wait_q[w] != '0;
    end
  end

  a_wait_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wait_busy_q == wait_held);
  a_high_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dist_high_next_i == dist_base_i[AddrBits-1:HighShift] + 1'b1);
  a_rsp_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !clear_i && wr_rsp_valid_i |-> issued_q[wr_rsp_i.id[WbIdBits-1:0]] && bus_busy_o);
`endif

endmodule
