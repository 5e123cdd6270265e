// disable iff samples the reset, which is also the flops' asynchronous reset
/* verilator lint_off SYNCASYNCNET */
module hfps_cube_walk #(
    parameter hfps_pkg::cfg_t CFG = hfps_pkg::CFG,
    parameter type cube_item_t = logic,
    parameter type page_item_t = logic,
    parameter type ptab_entry_t = hfps_pkg::ptab_entry_t,
    localparam int unsigned CubeBits = CFG.cube_bits,
    localparam int unsigned CubePtrBits = CFG.cube_ptr_bits,
    localparam int unsigned PageBits = CFG.page_bits,
    localparam int unsigned Queries = 1 << CFG.tag_bits
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    flush_i,
    input  logic             [            2:0][3:0] shift_i,
    input  logic             [            2:0][2:0] box_shift_i,
    input  hfps_pkg::coord_t [    Queries-1:0]      center_i,
    input  hfps_pkg::dist_t  [    Queries-1:0]      bound_i,
    input  logic                                    first_valid_i,
    output logic                                    first_ready_o,
    input  cube_item_t                              first_i,
    input  logic                                    cube_valid_i,
    output logic                                    cube_ready_o,
    input  cube_item_t                              cube_i,
    output logic                                    ptr_re_o,
    output logic             [   CubeBits-1:0]      ptr_addr_o,
    input  logic             [CubePtrBits-1:0]      ptr_rdata_i,
    output logic                                    ptab_re_o,
    output logic             [CubePtrBits-1:0]      ptab_addr_o,
    // the tail box comes from the page box table like every other page
    /* verilator lint_off UNUSEDSIGNAL */
    input  ptab_entry_t                             ptab_rdata_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                    next_re_o,
    output logic             [   PageBits-1:0]      next_addr_o,
    input  logic             [   PageBits-1:0]      next_rdata_i,
    output logic                                    box_re_o,
    output logic             [   PageBits-1:0]      box_addr_o,
    input  hfps_pkg::box_t                          box_rdata_i,
    output logic                                    page_valid_o,
    input  logic                                    request_ready_i,
    output page_item_t                              page_o,
    output logic                                    busy_o
);

  import hfps_pkg::*;

  localparam int unsigned ChainDepth = 8;
  localparam int unsigned PageDepth = 16;
  localparam int unsigned ChainCountBits = $clog2(ChainDepth + 1);
  localparam int unsigned PageCountBits = $clog2(PageDepth + 1);
  localparam int unsigned FillBits = LaneBits + 1;

  typedef logic [PageBits-1:0] page_num_t;

  typedef struct packed {
    logic [CFG.tag_bits-1:0] tag;
    logic                    marker;
    logic                    last;
    logic [2:0][7:0]         cube;
    page_num_t               head;
    page_num_t               tail;
    logic [FillBits-1:0]     fill;
  } chain_t;

  // lookup, occupancy pointer then page table
  logic credit_lookup;
  logic credit_lookup_q;
  logic [ChainCountBits:0] lookup_held;
  logic take_first;
  logic take_cube;
  logic lookup_valid;
  cube_item_t lookup_item;
  logic l1_valid_q;
  chain_t l1_item_q;
  logic l2_valid_q;
  chain_t l2_item_q;
  logic [CubePtrBits-1:0] l2_ptr_q;
  logic l3_valid_q;
  chain_t l3_item_q;
  logic [ChainCountBits-1:0] lookup_inflight;
  logic chain_push;
  chain_t chain_push_data;
  logic chain_out_valid;
  logic chain_pop;
  chain_t chain_out;
  logic [ChainCountBits-1:0] chain_count;
  logic chain_room;

  // chain walk
  chain_t cur_q;
  logic read_valid_q;
  (* keep *)
  logic read_busy_q;
  page_num_t read_page_q;
  logic pend_valid_q;
  page_num_t pend_page_q;
  logic read_tail;
  logic chain_next;
  logic credit_walk;
  logic issue;
  logic issue_new;
  page_num_t issue_page;
  logic [PageCountBits-1:0] walk_inflight_q;

  // page box test
  page_item_t test_item;
  logic box_valid_q;
  page_item_t box_item_q;
  logic [2:0][7:0] box_cube_q;
  box_t box_q;
  logic range_valid_q;
  page_item_t range_item_q;
  coord_t range_lo_q;
  coord_t range_hi_q;
  coord_t range_center_q;
  dist_t range_bound_q;
  coord_t box_lo;
  coord_t box_hi;
  logic to_valid;
  page_item_t to_item;
  logic to_pass;
  // the edge flag feeds a cover point of the cube test only
  /* verilator lint_off UNUSEDSIGNAL */
  logic to_edge;
  /* verilator lint_on UNUSEDSIGNAL */
  logic page_push;
  logic page_fifo_push;
  logic page_queued;
  // whether the queue holds a page, kept apart for the output mux so that the queue's own
  // pop and push logic do not load it
  (* keep *)
  logic page_select_q;
  // a second copy for the valid, tag and marker, which reach the ring bookkeeping
  (* keep *)
  logic page_control_q;
  logic page_pop;
  page_item_t page_queued_item;
  logic [PageCountBits-1:0] page_count;
  logic page_room;

  // center cubes go first
  assign lookup_inflight = ChainCountBits'(l1_valid_q) + ChainCountBits'(l2_valid_q)
      + ChainCountBits'(l3_valid_q);
  assign lookup_held = (ChainCountBits + 1)'(chain_count) + (ChainCountBits + 1)'(lookup_inflight);
  assign credit_lookup = credit_lookup_q;
  assign take_first = first_valid_i && credit_lookup && !flush_i;
  assign take_cube = !first_valid_i && cube_valid_i && credit_lookup && !flush_i;
  assign first_ready_o = take_first || flush_i;
  assign cube_ready_o = take_cube || flush_i;
  assign lookup_valid = take_first || take_cube;
  assign lookup_item = first_valid_i ? first_i : cube_i;

  assign ptr_re_o = lookup_valid && !lookup_item.marker;
  assign ptr_addr_o = lookup_item.code;
  assign ptab_re_o = l2_valid_q && !l2_item_q.marker && !flush_i;
  assign ptab_addr_o = l2_ptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l1_valid_q <= 1'b0;
      l2_valid_q <= 1'b0;
      l3_valid_q <= 1'b0;
    end else if (flush_i) begin
      l1_valid_q <= 1'b0;
      l2_valid_q <= 1'b0;
      l3_valid_q <= 1'b0;
    end else begin
      l1_valid_q <= lookup_valid;
      l2_valid_q <= l1_valid_q;
      l3_valid_q <= l2_valid_q;
    end
  end

  // The lookup credit is registered from the next count of cubes in the lookup and the chain queue.
  // The count and its compares come from registers, and the take and the pop only select one, to
  // keep the sum off ptr_re_o.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_lookup_q <= 1'b1;
    end else if (flush_i) begin
      credit_lookup_q <= 1'b1;
    end else begin
      unique case ({lookup_valid, chain_pop})
        2'b10: credit_lookup_q <= lookup_held < (ChainCountBits + 1)'(ChainDepth - 1);
        2'b01: credit_lookup_q <= lookup_held < (ChainCountBits + 1)'(ChainDepth + 1);
        default: credit_lookup_q <= lookup_held < (ChainCountBits + 1)'(ChainDepth);
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup_valid) begin
      l1_item_q.tag    <= lookup_item.tag;
      l1_item_q.marker <= lookup_item.marker;
      l1_item_q.last   <= lookup_item.last;
      l1_item_q.cube   <= lookup_item.cube;
      l1_item_q.head <= '0;
      l1_item_q.tail <= '0;
      l1_item_q.fill <= '0;
    end
    if (l1_valid_q) begin
      l2_item_q <= l1_item_q;
      l2_ptr_q  <= ptr_rdata_i;
    end
    if (l2_valid_q) begin
      l3_item_q <= l2_item_q;
    end
  end

  assign chain_push = l3_valid_q && !flush_i;

  always_comb begin
    chain_push_data = l3_item_q;
    chain_push_data.head = ptab_rdata_i.head;
    chain_push_data.tail = ptab_rdata_i.tail;
    chain_push_data.fill = ptab_rdata_i.fill;
    if (l3_item_q.marker) begin
      chain_push_data.head = '0;
      chain_push_data.tail = '0;
      chain_push_data.fill = '0;
    end
  end

  hfps_fifo #(
      .T    (chain_t),
      .DEPTH(ChainDepth)
  ) u_chain_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (chain_push),
      .in_ready_o (chain_room),
      .in_data_i  (chain_push_data),
      .out_valid_o(chain_out_valid),
      .out_ready_i(chain_pop),
      .out_data_o (chain_out),
      .count_o    (chain_count)
  );

  // one page a cycle, with the next-page read data addressing the next read through a mux
  // because there is no cycle to register it
  assign read_tail = (read_page_q == cur_q.tail);
  assign chain_next = read_valid_q && !cur_q.marker && !read_tail;
  assign credit_walk = (PageCountBits + 1)'(page_count) + (PageCountBits + 1)'(walk_inflight_q)
      < (PageCountBits + 1)'(PageDepth);
  assign issue_new = !chain_next && !pend_valid_q && chain_out_valid;
  assign issue = credit_walk && !flush_i && (chain_next || pend_valid_q || chain_out_valid);
  assign chain_pop = issue && issue_new;

  always_comb begin
    if (chain_next) begin
      issue_page = next_rdata_i;
    end else if (pend_valid_q) begin
      issue_page = pend_page_q;
    end else begin
      issue_page = chain_out.head;
    end
  end

  assign next_re_o = issue && !(issue_new && chain_out.marker);
  assign box_re_o = next_re_o;
  assign next_addr_o = issue_page;
  assign box_addr_o = issue_page;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q    <= 1'b0;
      pend_valid_q    <= 1'b0;
      walk_inflight_q <= '0;
    end else if (flush_i) begin
      read_valid_q    <= 1'b0;
      pend_valid_q    <= 1'b0;
      walk_inflight_q <= '0;
    end else begin
      read_valid_q <= issue;
      if (chain_next && !issue) begin
        pend_valid_q <= 1'b1;
      end else if (issue) begin
        pend_valid_q <= 1'b0;
      end
      walk_inflight_q <= walk_inflight_q + PageCountBits'(issue) - PageCountBits'(to_valid);
    end
  end

  // a copy of the read valid for busy_o alone, whose port path the walk's own fan-out slowed
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_busy_q <= 1'b0;
    end else begin
      read_busy_q <= issue && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (chain_pop) begin
      cur_q <= chain_out;
    end
    if (issue) begin
      read_page_q <= issue_page;
    end
    if (chain_next && !issue) begin
      pend_page_q <= next_rdata_i;
    end
  end

  // page box in points, from the registered table word
  always_comb begin
    test_item.tag = cur_q.tag;
    test_item.marker = cur_q.marker;
    test_item.last = cur_q.last;
    test_item.page = read_page_q;
    for (int i = 0; i < Lanes; i++) begin
      test_item.mask[i] = !read_tail || (FillBits'(i) < cur_q.fill);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      box_valid_q <= 1'b0;
    end else if (flush_i) begin
      box_valid_q <= 1'b0;
    end else begin
      box_valid_q <= read_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_valid_q) begin
      box_item_q <= test_item;
      box_cube_q <= cur_q.cube;
      box_q <= box_rdata_i;
    end
  end

  always_comb begin
    logic [15:0] origin[3];
    logic [15:0] lo[3];
    logic [15:0] hi[3];
    logic [BoxBits-1:0] box_min[3];
    logic [BoxBits-1:0] box_max[3];
    box_min[0] = box_q.xmin;
    box_max[0] = box_q.xmax;
    box_min[1] = box_q.ymin;
    box_max[1] = box_q.ymax;
    box_min[2] = box_q.zmin;
    box_max[2] = box_q.zmax;
    for (int a = 0; a < 3; a++) begin
      origin[a] = 16'(box_cube_q[a]) << shift_i[a];
      lo[a] = origin[a] | (16'(box_min[a]) << box_shift_i[a]);
      hi[a] = origin[a] | (16'(box_max[a]) << box_shift_i[a])
          | ((16'(1) << box_shift_i[a]) - 16'(1));
    end
    box_lo = '{z: ZBits'(lo[2]), y: YBits'(lo[1]), x: XBits'(lo[0])};
    box_hi = '{z: ZBits'(hi[2]), y: YBits'(hi[1]), x: XBits'(hi[0])};
    if (box_item_q.marker) begin
      box_lo = '0;
      box_hi = '0;
    end
  end

  // the range in points and the query fields are registered ahead of the test
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      range_valid_q <= 1'b0;
    end else if (flush_i) begin
      range_valid_q <= 1'b0;
    end else begin
      range_valid_q <= box_valid_q;
    end
  end

  // loaded in every cycle, as range_valid_q qualifies them, which keeps box_valid_q's load small
  always_ff @(posedge clk_i) begin
    range_item_q   <= box_item_q;
    range_lo_q     <= box_lo;
    range_hi_q     <= box_hi;
    range_center_q <= center_i[box_item_q.tag];
    range_bound_q  <= bound_i[box_item_q.tag];
  end

  hfps_cube_mindist #(
      .payload_t(page_item_t)
  ) u_box_test (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .in_valid_i   (range_valid_q),
      .in_payload_i (range_item_q),
      .center_i     (range_center_q),
      .lo_i         (range_lo_q),
      .hi_i         (range_hi_q),
      .bound_i      (range_bound_q),
      .out_valid_o  (to_valid),
      .out_payload_o(to_item),
      .out_pass_o   (to_pass),
      .out_edge_o   (to_edge)
  );

  assign page_push = to_valid && (to_item.marker || to_pass) && !flush_i;

  // an empty queue passes the request straight out
  // a marker leaves without the request port's ready, which is decided here from the item
  // itself rather than from the output mux
  assign page_fifo_push = page_push && !(!page_queued && (to_item.marker || request_ready_i));
  assign page_valid_o = page_control_q || page_push;

  always_comb begin
    page_o = page_select_q ? page_queued_item : to_item;
    page_o.tag = page_control_q ? page_queued_item.tag : to_item.tag;
    page_o.marker = page_control_q ? page_queued_item.marker : to_item.marker;
    page_o.last = page_control_q ? page_queued_item.last : to_item.last;
  end
  assign page_pop = page_queued && (page_queued_item.marker || request_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      page_select_q  <= 1'b0;
      page_control_q <= 1'b0;
    end else if (flush_i) begin
      page_select_q  <= 1'b0;
      page_control_q <= 1'b0;
    end else begin
      page_select_q <= (page_fifo_push && page_room) || (page_queued && !page_pop)
          || (page_count > PageCountBits'(1));
      page_control_q <= (page_fifo_push && page_room) || (page_queued && !page_pop)
          || (page_count > PageCountBits'(1));
    end
  end

  hfps_fifo #(
      .T    (page_item_t),
      .DEPTH(PageDepth)
  ) u_page_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (page_fifo_push),
      .in_ready_o (page_room),
      .in_data_i  (to_item),
      .out_valid_o(page_queued),
      .out_ready_i(page_pop),
      .out_data_o (page_queued_item),
      .count_o    (page_count)
  );

  assign busy_o = (lookup_inflight != '0) || (chain_count != '0) || read_busy_q || pend_valid_q
      || box_valid_q || range_valid_q || (walk_inflight_q != '0) || (page_count != '0);

`ifndef SYNTHESIS
  a_chain_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chain_push |-> chain_room);
  a_page_select :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    page_select_q == page_queued && page_control_q == page_queued);
  a_lookup_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    credit_lookup_q == (lookup_held < (ChainCountBits + 1)'(ChainDepth)));
  a_read_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_busy_q == read_valid_q);
  a_page_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) page_fifo_push |-> page_room);
  a_first_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    first_valid_i && !first_ready_o |=> flush_i || first_valid_i && $stable(
      first_i
  ));
  a_cube_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cube_valid_i && !cube_ready_o |=> flush_i || cube_valid_i && $stable(
      cube_i
  ));
  a_tail_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    chain_pop && !chain_out.marker && !flush_i |-> chain_out.fill >= FillBits'(1)
      && chain_out.fill <= FillBits'(Lanes));
  a_read_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    read_valid_q && !cur_q.marker && !flush_i |-> !$isunknown(
      box_rdata_i
  ));
  a_head_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    chain_pop && !flush_i |=> read_page_q == cur_q.head);
  a_pend_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pend_valid_q && !flush_i |-> !read_valid_q);
`endif

endmodule
/* verilator lint_on SYNCASYNCNET */
