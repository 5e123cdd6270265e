module hfps_pcache_mshr
  import hfps_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    // shadows the package default
    parameter  cfg_t        CFG        = hfps_pkg::CFG,
    /* verilator lint_on VARHIDDEN */
    parameter  type         rd_req_t   = hfps_pkg::rd_req_t,
    parameter  type         rd_rsp_t   = hfps_pkg::rd_rsp_t,
    parameter  int unsigned WBS        = 16,
    localparam int unsigned Mshrs      = CFG.mshrs,
    localparam int unsigned MshrIdBits = $clog2(CFG.mshrs),
    localparam int unsigned LineIdBits = $clog2(CFG.cache_lines),
    localparam int unsigned HighShift  = $clog2(PageCoordBytes) + PageBits
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          clear_i,
    input logic                          discard_i,
    input logic [          AddrBits-1:0] coord_base_i,
    input logic [          AddrBits-1:0] dist_base_i,
    input logic [AddrBits-HighShift-1:0] coord_high_next_i,
    input logic [AddrBits-HighShift-1:0] dist_high_next_i,

    // allocation from the lookup
    output logic                   free_o,
    input  logic                   alloc_valid_i,
    input  logic  [LineIdBits-1:0] alloc_line_i,
    input  page_t                  alloc_page_i,
    input  logic                   alloc_dist_i,
    input  logic  [       WBS-1:0] alloc_wait_wb_i,
    input  logic                   alloc_wait_copy_i,

    // dependencies resolved
    input logic                  copy_valid_i,
    input logic [LineIdBits-1:0] copy_line_i,
    input logic [       WBS-1:0] wb_done_i,

    // memory port
    output logic    rd_req_valid_o,
    input  logic    rd_req_ready_i,
    output rd_req_t rd_req_o,
    input  logic    rd_rsp_valid_i,
    output logic    rd_rsp_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    // port captures error responses
    input  rd_rsp_t rd_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // line bank writes
    output logic                  fill_we_o,
    output logic [LineIdBits-1:0] fill_line_o,
    output logic                  fill_dist_o,
    output logic [           1:0] fill_beat_o,
    output logic [  DataBits-1:0] fill_data_o,
    output logic                  done_valid_o,
    output logic [LineIdBits-1:0] done_line_o,

    output logic busy_o,
    output logic bus_busy_o
);

  localparam int unsigned CoordBeats = PageCoordBytes / (DataBits / 8);
  localparam int unsigned DistBeats = PageDistBytes / (DataBits / 8);
  localparam int unsigned BeatBits = 2;
  localparam int unsigned OutstandingBits = $clog2(2 * CFG.mshrs + 1);
  localparam int unsigned CoordShift = $clog2(PageCoordBytes);
  localparam int unsigned DistShift = $clog2(PageDistBytes);
  localparam int unsigned OffsetBits = HighShift - DistShift;

  typedef struct packed {
    logic                  distance;
    logic [DataBits-1:0]   data;
    logic                  last;
    logic [MshrIdBits-1:0] mshr;
    logic [LineIdBits-1:0] line;
    logic [BeatBits-1:0]   beat;
  } fill_beat_t;

  // entry table
  logic  [     Mshrs-1:0]                 busy_q;
  logic  [     Mshrs-1:0][LineIdBits-1:0] line_q;
  page_t [     Mshrs-1:0]                 page_q;
  logic  [     Mshrs-1:0]                 need_coord_q;
  logic  [     Mshrs-1:0]                 need_dist_q;
  logic  [     Mshrs-1:0]                 coord_done_q;
  logic  [     Mshrs-1:0]                 dist_done_q;
  logic  [     Mshrs-1:0][  BeatBits-1:0] coord_beat_q;
  logic  [     Mshrs-1:0][  BeatBits-1:0] dist_beat_q;
  logic  [     Mshrs-1:0][       WBS-1:0] wait_wb_q;
  logic  [     Mshrs-1:0]                 wait_copy_q;

  // free entry
  logic  [MshrIdBits-1:0]                 free_id;

  always_comb begin
    free_id = '0;
    for (int m = Mshrs - 1; m >= 0; m--) begin
      if (!busy_q[m]) begin
        free_id = MshrIdBits'(m);
      end
    end
  end

  // issue choice
  logic [     Mshrs-1:0] eligible;
  logic                  pick_valid;
  logic [MshrIdBits-1:0] pick_id;
  logic                  pick_dist;
  logic                  pick_load_q;
  logic [MshrIdBits-1:0] pick_id_q;
  logic                  pick_dist_q;
  logic [     Mshrs-1:0] need_coord;
  logic [     Mshrs-1:0] need_dist;

  // a record taken into the select stage clears its need bit a cycle later, from registers, and
  // is left out of the choice meanwhile. This keeps the read port's ready off the table.
  always_comb begin
    for (int m = 0; m < Mshrs; m++) begin
      need_coord[m] = need_coord_q[m]
          && !(pick_load_q && pick_id_q == MshrIdBits'(m) && !pick_dist_q);
      need_dist[m] = need_dist_q[m] && !(pick_load_q && pick_id_q == MshrIdBits'(m) && pick_dist_q);
      eligible[m] = busy_q[m] && (need_coord[m] || need_dist[m]) && !wait_copy_q[m]
          && (wait_wb_q[m] == '0);
    end
  end

  always_comb begin
    pick_valid = 1'b0;
    pick_id    = '0;
    for (int m = Mshrs - 1; m >= 0; m--) begin
      if (eligible[m]) begin
        pick_valid = 1'b1;
        pick_id    = MshrIdBits'(m);
      end
    end
    pick_dist = !need_coord[pick_id];
  end

  // issue stages
  logic                     sel_valid_q;
  logic    [MshrIdBits-1:0] sel_id_q;
  logic                     sel_dist_q;
  page_t                    sel_page_q;
  logic                     req_valid_q;
  rd_req_t                  req_q;
  logic                     req_take;
  logic                     req_load;
  logic                     sel_free;
  logic                     sel_open;
  logic                     pick_load;
  logic                     alloc_direct;
  logic                     alloc_issue;
  logic                     discard_q;
  logic                     sel_load;
  logic                     load_dist;
  page_t                    load_page;

  // a new miss with nothing to wait for goes straight into the select stage when no older entry is
  // eligible, which keeps the lookup's extra stage out of the miss latency.
  assign req_take = req_valid_q && rd_req_ready_i;
  assign req_load = sel_valid_q && !discard_i && (!req_valid_q || req_take);
  assign sel_free = !discard_q && (!sel_valid_q || req_load);
  assign sel_open = !sel_valid_q || !req_valid_q || rd_req_ready_i;
  assign pick_load = pick_valid && sel_free;
  assign alloc_direct = !pick_valid && sel_free && !alloc_wait_copy_i && (alloc_wait_wb_i == '0);
  assign alloc_issue = alloc_valid_i && alloc_direct;
  assign sel_load = pick_load || alloc_issue;
  // the select fields load whenever the stage can take an entry, whether or not one enters, and
  // follow pick_valid rather than pick_load. This keeps the write-back match, the lookup and the
  // discard off their enables and the read port's ready off their data. The discard empties the
  // stage, so fields loaded under it are never used.
  assign load_dist = pick_valid && pick_dist;
  assign load_page = pick_valid ? page_q[pick_id] : alloc_page_i;

  // both records' addresses are summed in the request stage from the selected page, because the
  // command registers hold still while an entry is selected, and the record kind picks one after
  // the adders. Both offsets have their low DistShift bits clear, so the sums start above them,
  // and they are taken only up to HighShift. A carry out selects the base's high bits plus one,
  // which the command registers hold.
  logic [OffsetBits:0] coord_low;
  logic [OffsetBits:0] dist_low;
  logic [AddrBits-1:0] coord_addr;
  logic [AddrBits-1:0] dist_addr;

  hfps_pcache_add #(
      .WIDTH(OffsetBits + 1)
  ) u_coord_add (
      .a_i  ({1'b0, coord_base_i[HighShift-1:DistShift]}),
      .b_i  ((OffsetBits + 1)'(sel_page_q) << (CoordShift - DistShift)),
      .sum_o(coord_low)
  );

  hfps_pcache_add #(
      .WIDTH(OffsetBits + 1)
  ) u_dist_add (
      .a_i  ({1'b0, dist_base_i[HighShift-1:DistShift]}),
      .b_i  ((OffsetBits + 1)'(sel_page_q)),
      .sum_o(dist_low)
  );

  assign coord_addr = {
    coord_low[OffsetBits] ? coord_high_next_i : coord_base_i[AddrBits-1:HighShift],
    coord_low[OffsetBits-1:0],
    coord_base_i[DistShift-1:0]
  };
  assign dist_addr = {
    dist_low[OffsetBits] ? dist_high_next_i : dist_base_i[AddrBits-1:HighShift],
    dist_low[OffsetBits-1:0],
    dist_base_i[DistShift-1:0]
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_valid_q <= 1'b0;
      req_valid_q <= 1'b0;
      pick_load_q <= 1'b0;
    end else if (clear_i) begin
      sel_valid_q <= 1'b0;
      req_valid_q <= 1'b0;
      pick_load_q <= 1'b0;
    end else begin
      pick_load_q <= pick_load;
      if (sel_load) begin
        sel_valid_q <= 1'b1;
      end else if (req_load || discard_q) begin
        sel_valid_q <= 1'b0;
      end
      if (req_load) begin
        req_valid_q <= 1'b1;
      end else if (req_take) begin
        req_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    pick_id_q   <= pick_id;
    pick_dist_q <= pick_dist;
    if (sel_open) begin
      sel_id_q   <= pick_valid ? pick_id : free_id;
      sel_dist_q <= load_dist;
      sel_page_q <= load_page;
    end
    if (req_load) begin
      req_q.addr <= sel_dist_q ? dist_addr : coord_addr;
      req_q.len  <= sel_dist_q ? LenBits'(DistBeats - 1) : LenBits'(CoordBeats - 1);
      req_q.id   <= LidBits'({sel_id_q, sel_dist_q});
    end
  end

  assign rd_req_valid_o = req_valid_q && !clear_i;
  assign rd_req_o       = req_q;

  // only the request register obeys the discard port at once, so that no read starts in the
  // discard's second cycle. The select stage and the fill beats take it a cycle late.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      discard_q <= 1'b0;
    end else begin
      discard_q <= discard_i;
    end
  end

  // fill beats
  logic                        beat_valid_q;
  fill_beat_t                  beat_q;
  logic                        beat_write;
  logic                        beat_last_coord;
  logic                        beat_last_dist;
  logic                        beat_done;
  logic       [MshrIdBits-1:0] rsp_mshr;
  logic                        rsp_dist;

  assign rd_rsp_ready_o = 1'b1;
  assign rsp_mshr = rd_rsp_i.id[MshrIdBits:1];
  assign rsp_dist = rd_rsp_i.id[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
    end else if (clear_i) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= rd_rsp_valid_i;
    end
  end

  // the line and the beat number are looked up as the beat arrives, so that the bank write
  // address and enables come from registers. The beat counters count arrivals for that reason.
  always_ff @(posedge clk_i) begin
    if (rd_rsp_valid_i) begin
      beat_q.distance <= rsp_dist;
      beat_q.mshr <= rsp_mshr;
      beat_q.data <= rd_rsp_i.data;
      beat_q.last <= rd_rsp_i.last;
      beat_q.line <= line_q[rsp_mshr];
      beat_q.beat <= rsp_dist ? dist_beat_q[rsp_mshr] : coord_beat_q[rsp_mshr];
    end
  end

  assign beat_write = beat_valid_q && !discard_q;
  assign beat_last_coord = beat_write && !beat_q.distance && beat_q.last;
  assign beat_last_dist = beat_write && beat_q.distance && beat_q.last;
  // a grouping fill has its distance record marked done at allocation
  assign beat_done = (beat_last_coord && dist_done_q[beat_q.mshr])
      || (beat_last_dist && coord_done_q[beat_q.mshr]);

  assign fill_we_o = beat_write;
  assign fill_line_o = beat_q.line;
  assign fill_dist_o = beat_q.distance;
  assign fill_beat_o = beat_q.beat;
  assign fill_data_o = beat_q.data;

  // the end of a fill is announced a cycle after its last beat is written, so that the waiter
  // table and the line table compare a registered line. The entry is free at once.
  logic                  done_valid_q;
  logic [LineIdBits-1:0] done_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
    end else if (clear_i) begin
      done_valid_q <= 1'b0;
    end else begin
      done_valid_q <= beat_done;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_done) begin
      done_line_q <= beat_q.line;
    end
  end

  assign done_valid_o = done_valid_q;
  assign done_line_o  = done_line_q;

  // whether an entry is free is registered a cycle ahead, from the count of free entries, to keep
  // the busy bits off the lookup's action stage. An allocation takes an entry and the end of a
  // fill frees one.
  logic free_q;
  logic free_two;

  always_comb begin
    logic free_one;
    free_one = 1'b0;
    free_two = 1'b0;
    for (int m = 0; m < Mshrs; m++) begin
      free_two = free_two || (free_one && !busy_q[m]);
      free_one = free_one || !busy_q[m];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= 1'b1;
    end else if (clear_i) begin
      free_q <= 1'b1;
    end else begin
      free_q <= free_two || beat_done || (free_q && !alloc_valid_i);
    end
  end

  assign free_o = free_q;

  // table updates
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q       <= '0;
      need_coord_q <= '0;
      need_dist_q  <= '0;
      coord_done_q <= '0;
      dist_done_q  <= '0;
      coord_beat_q <= '0;
      dist_beat_q  <= '0;
      wait_wb_q    <= '0;
      wait_copy_q  <= '0;
    end else if (clear_i) begin
      busy_q       <= '0;
      need_coord_q <= '0;
      need_dist_q  <= '0;
      coord_done_q <= '0;
      dist_done_q  <= '0;
      coord_beat_q <= '0;
      dist_beat_q  <= '0;
      wait_wb_q    <= '0;
      wait_copy_q  <= '0;
    end else begin
      for (int m = 0; m < Mshrs; m++) begin
        wait_wb_q[m] <= wait_wb_q[m] & ~wb_done_i;
        if (copy_valid_i && line_q[m] == copy_line_i) begin
          wait_copy_q[m] <= 1'b0;
        end
      end

      if (pick_load_q) begin
        if (pick_dist_q) begin
          need_dist_q[pick_id_q] <= 1'b0;
        end else begin
          need_coord_q[pick_id_q] <= 1'b0;
        end
      end

      // the first free entry is written in every cycle and kept by an allocation, which keeps
      // the allocation off all fields but the busy bit. Nothing reads an entry that is not busy.
      if (free_q) begin
        need_coord_q[free_id] <= !alloc_direct;
        need_dist_q[free_id]  <= alloc_dist_i;
        coord_done_q[free_id] <= 1'b0;
        dist_done_q[free_id]  <= !alloc_dist_i;
        coord_beat_q[free_id] <= '0;
        dist_beat_q[free_id]  <= '0;
        wait_wb_q[free_id]    <= alloc_wait_wb_i & ~wb_done_i;
        wait_copy_q[free_id]  <= alloc_wait_copy_i;
      end

      if (rd_rsp_valid_i) begin
        if (rsp_dist) begin
          dist_beat_q[rsp_mshr] <= dist_beat_q[rsp_mshr] + 1'b1;
        end else begin
          coord_beat_q[rsp_mshr] <= coord_beat_q[rsp_mshr] + 1'b1;
        end
      end

      if (beat_write && beat_q.last) begin
        if (beat_q.distance) begin
          dist_done_q[beat_q.mshr] <= 1'b1;
        end else begin
          coord_done_q[beat_q.mshr] <= 1'b1;
        end
      end

      if (beat_done) begin
        busy_q[beat_q.mshr] <= 1'b0;
      end

      if (alloc_valid_i) begin
        busy_q[free_id] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (free_q) begin
      line_q[free_id] <= alloc_line_i;
      page_q[free_id] <= alloc_page_i;
    end
  end

  // bursts on the bus
  logic [OutstandingBits-1:0] outstanding_q;
  logic                       rsp_last;

  assign rsp_last = rd_rsp_valid_i && rd_rsp_i.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else if (clear_i) begin
      outstanding_q <= '0;
    end else if (req_take && !rsp_last) begin
      outstanding_q <= outstanding_q + 1'b1;
    end else if (rsp_last && !req_take) begin
      outstanding_q <= outstanding_q - 1'b1;
    end
  end

  assign busy_o = (busy_q != '0) || sel_valid_q || done_valid_q || bus_busy_o;
  assign bus_busy_o = req_valid_q || beat_valid_q || (outstanding_q != '0);

  if (CoordShift < DistShift) begin : g_shift_check
    $error("the address sum assumes the coordinate record is the larger one");
  end

  if (MshrIdBits + 1 > LidBits) begin : g_lid_check
    $error("local read ID too narrow for the MSHR number and record kind");
  end

`ifndef SYNTHESIS
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_req_valid_o && !rd_req_ready_i |=> clear_i || rd_req_valid_o && $stable(
      rd_req_o
  ));
  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !clear_i && alloc_valid_i |-> free_o);
  a_free_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !clear_i |-> free_q == (busy_q != '1));
  a_beat_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !clear_i && beat_write |-> busy_q[beat_q.mshr]);
  a_beat_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !clear_i && beat_write
        |-> (beat_q.distance ? !dist_done_q[beat_q.mshr] : !coord_done_q[beat_q.mshr]));
  a_last_in_place :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !clear_i && beat_write
        |-> beat_q.last == (beat_q.beat == (beat_q.distance ? BeatBits'(DistBeats - 1)
                                                            : BeatBits'(CoordBeats - 1))));
  a_beat_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !clear_i && beat_write |-> beat_q.line == line_q[beat_q.mshr]);
  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !clear_i && rsp_last |-> outstanding_q != '0 || req_take);
  a_base_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sel_valid_q |-> $stable(
      coord_base_i
  ) && $stable(
      dist_base_i
  ));
  a_high_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    coord_high_next_i == coord_base_i[AddrBits-1:HighShift] + 1'b1
        && dist_high_next_i == dist_base_i[AddrBits-1:HighShift] + 1'b1);
  a_issue_after_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !clear_i && pick_load |-> !wait_copy_q[pick_id] && wait_wb_q[pick_id] == '0);
`endif

endmodule
