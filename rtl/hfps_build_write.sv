module hfps_build_write
  import hfps_pkg::*;
#(
    parameter int unsigned ADDR_BITS = 40,
    parameter int unsigned DATA_BITS = 256,
    parameter int unsigned LID_BITS = 5,
    parameter int unsigned PAGE_BITS = 14,
    parameter int unsigned SLOT_BITS = 4,
    parameter int unsigned QUEUE_DEPTH = 8,
    parameter type point_t = hfps_pkg::point_t,
    parameter type wr_req_t = hfps_pkg::wr_req_t,
    parameter type wr_dat_t = hfps_pkg::wr_dat_t,
    parameter type wr_rsp_t = hfps_pkg::wr_rsp_t,
    localparam int unsigned UsedBits = $clog2(QUEUE_DEPTH + 1)
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    flush_i,
    input  logic                    discard_i,
    input  logic    [ADDR_BITS-1:0] coord_base_i,
    input  logic    [ADDR_BITS-1:0] dist_base_i,
    input  logic                    slot_valid_i,
    input  logic    [PAGE_BITS-1:0] slot_page_i,
    input  logic    [SLOT_BITS-1:0] slot_index_i,
    input  point_t                  slot_point_i,
    input  logic                    page_new_i,
    output logic                    open_o,
    output logic    [ UsedBits-1:0] coord_used_o,
    output logic    [ UsedBits-1:0] dist_used_o,
    output logic                    idle_o,
    output logic                    busy_o,
    output logic                    wr_req_valid_o,
    input  logic                    wr_req_ready_i,
    output wr_req_t                 wr_req_o,
    output logic                    wr_dat_valid_o,
    input  logic                    wr_dat_ready_i,
    output wr_dat_t                 wr_dat_o,
    input  logic                    wr_rsp_valid_i,
    input  wr_rsp_t                 wr_rsp_i
);

  localparam int unsigned SlotsPerBeat = DATA_BITS / SlotBits;
  localparam int unsigned SlotLaneBits = $clog2(SlotsPerBeat);
  localparam int unsigned BeatBits = SLOT_BITS - SlotLaneBits;
  localparam int unsigned PtrBits = $clog2(QUEUE_DEPTH);
  localparam int unsigned OrderDepth = 8;
  localparam int unsigned OrderBits = $clog2(OrderDepth + 1);
  localparam int unsigned PendingBits = 8;
  localparam int unsigned PageDistShift = 6;
  localparam int unsigned BeatShift = 5;
  localparam int unsigned PadBits = SlotBits - $bits(point_t);
  localparam int unsigned CoordLowBits = BeatShift + PAGE_BITS + BeatBits;
  localparam int unsigned DistLowBits = PageDistShift + PAGE_BITS;

  typedef struct packed {
    logic [PAGE_BITS-1:0] page;
    logic [BeatBits-1:0]  beat;
  } beat_addr_t;

  typedef struct packed {
    logic [SlotsPerBeat-1:0]   mask;
    point_t [SlotsPerBeat-1:0] slot;
  } beat_data_t;

  // open beat
  logic                          open_q;
  beat_addr_t                    open_addr_q;
  beat_data_t                    open_data_q;
  logic                          merge;
  logic                          close;
  logic       [SlotLaneBits-1:0] lane;

  // coordinate beats
  logic       [  CoordLowBits:0] coord_addr_q       [QUEUE_DEPTH];
  beat_data_t                    coord_data_q       [QUEUE_DEPTH];
  logic       [       PtrBits:0] coord_wr_q;
  logic       [       PtrBits:0] coord_aw_q;
  logic       [       PtrBits:0] coord_w_q;
  logic                          coord_addr_pending;
  logic       [  CoordLowBits:0] coord_aw_head;
  beat_data_t                    coord_w_head;

  // distance records
  logic                          dist_push;
  logic       [   DistLowBits:0] dist_push_low;
  logic                          dist_valid;
  logic                          dist_pop;
  logic       [   DistLowBits:0] dist_head_low;
  logic       [    UsedBits-1:0] dist_count;
  logic                          dist_room;
  logic                          order_room;

  // address register
  logic                          aw_valid_q;
  logic                          aw_dist_q;
  logic       [   ADDR_BITS-1:0] aw_addr_q;
  logic                          aw_load;
  logic                          aw_fire;
  logic                          pick_dist;

  // data side
  logic                          order_valid;
  logic                          order_dist;
  logic       [   OrderBits-1:0] order_count;
  logic                          w_fire;
  logic                          w_last;
  logic                          dist_second_q;
  logic                          dat_valid_q;
  wr_dat_t                       dat_q;
  wr_dat_t                       dat_next;
  logic       [ PendingBits-1:0] pending_q;
  logic                          aw_taken_q;
  logic                          rsp_taken_q;

  assign lane = slot_index_i[SlotLaneBits-1:0];
  assign merge = open_q && slot_valid_i && (slot_page_i == open_addr_q.page)
                 && (slot_index_i[SLOT_BITS-1:SlotLaneBits] == open_addr_q.beat);
  assign close = open_q && !merge;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else if (flush_i || discard_i) begin
      open_q <= 1'b0;
    end else if (slot_valid_i) begin
      open_q <= 1'b1;
    end else begin
      open_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (slot_valid_i) begin
      if (merge) begin
        open_data_q.mask[lane] <= 1'b1;
        open_data_q.slot[lane] <= slot_point_i;
      end else begin
        open_addr_q.page       <= slot_page_i;
        open_addr_q.beat       <= slot_index_i[SLOT_BITS-1:SlotLaneBits];
        open_data_q.mask       <= SlotsPerBeat'(1) << lane;
        open_data_q.slot[lane] <= slot_point_i;
      end
    end
  end

  assign open_o = open_q;

  // coordinate queue
  assign coord_addr_pending = (coord_wr_q != coord_aw_q);
  assign coord_aw_head = coord_addr_q[coord_aw_q[PtrBits-1:0]];
  assign coord_w_head = coord_data_q[coord_w_q[PtrBits-1:0]];
  assign coord_used_o = coord_wr_q - coord_w_q;

  // stepped base copies
  logic [ADDR_BITS-1:CoordLowBits] coord_high_next_q;
  logic [ADDR_BITS-1:DistLowBits] dist_high_next_q;
  logic [CoordLowBits:0] coord_push_low;
  logic [ADDR_BITS-1:0] coord_aw_addr;
  logic [ADDR_BITS-1:0] dist_aw_addr;

  // the low part of a base is added when a beat or record is queued, and its carry picks
  // the upper part of the base or a copy stepped by one when the address register loads.
  // No adder then lies between the queue pointers and the address register. The copies
  // are ready long before the first beat of a job because the bases only change with a
  // new command.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coord_high_next_q <= '0;
      dist_high_next_q  <= '0;
    end else begin
      coord_high_next_q <= coord_base_i[ADDR_BITS-1:CoordLowBits] + 1'b1;
      dist_high_next_q  <= dist_base_i[ADDR_BITS-1:DistLowBits] + 1'b1;
    end
  end

  assign coord_push_low = (CoordLowBits + 1)'(coord_base_i[CoordLowBits-1:0])
                        + ((CoordLowBits + 1)'(open_addr_q) << BeatShift);
  assign dist_push_low = (DistLowBits + 1)'(dist_base_i[DistLowBits-1:0])
                       + ((DistLowBits + 1)'(slot_page_i) << PageDistShift);
  assign coord_aw_addr = {
    coord_aw_head[CoordLowBits] ? coord_high_next_q : coord_base_i[ADDR_BITS-1:CoordLowBits],
    coord_aw_head[CoordLowBits-1:0]
  };
  assign dist_aw_addr = {
    dist_head_low[DistLowBits] ? dist_high_next_q : dist_base_i[ADDR_BITS-1:DistLowBits],
    dist_head_low[DistLowBits-1:0]
  };

  always_ff @(posedge clk_i) begin
    if (close && !discard_i) begin
      coord_addr_q[coord_wr_q[PtrBits-1:0]] <= coord_push_low;
      coord_data_q[coord_wr_q[PtrBits-1:0]] <= open_data_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coord_wr_q <= '0;
      coord_aw_q <= '0;
      coord_w_q  <= '0;
    end else if (flush_i) begin
      coord_wr_q <= '0;
      coord_aw_q <= '0;
      coord_w_q  <= '0;
    end else begin
      // under discard only beats whose address has gone out stay
      if (discard_i) begin
        coord_wr_q <= coord_aw_q;
      end else if (close) begin
        coord_wr_q <= coord_wr_q + 1'b1;
      end
      if (aw_load && !pick_dist) begin
        coord_aw_q <= coord_aw_q + 1'b1;
      end
      if (w_fire && !order_dist) begin
        coord_w_q <= coord_w_q + 1'b1;
      end
    end
  end

  // distance record queue
  assign dist_push = page_new_i && !discard_i;

  hfps_fifo #(
      .T    (logic [DistLowBits:0]),
      .DEPTH(QUEUE_DEPTH)
  ) u_dist (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i || discard_i),
      .in_valid_i (dist_push),
      .in_ready_o (dist_room),
      .in_data_i  (dist_push_low),
      .out_valid_o(dist_valid),
      .out_ready_i(dist_pop),
      .out_data_o (dist_head_low),
      .count_o    (dist_count)
  );

  assign dist_used_o = dist_count;

  // address register
  assign aw_fire = aw_valid_q && wr_req_ready_i;
  assign pick_dist = dist_valid && !discard_i;
  assign aw_load = (!aw_valid_q || aw_fire) && (pick_dist || (coord_addr_pending && !discard_i))
                   && (32'(order_count) + 32'(aw_valid_q) < OrderDepth);
  assign dist_pop = aw_load && pick_dist;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_dist_q  <= 1'b0;
      aw_addr_q  <= '0;
    end else if (flush_i) begin
      aw_valid_q <= 1'b0;
    end else if (aw_load) begin
      aw_valid_q <= 1'b1;
      aw_dist_q  <= pick_dist;
      aw_addr_q  <= pick_dist ? dist_aw_addr : coord_aw_addr;
    end else if (aw_fire) begin
      aw_valid_q <= 1'b0;
    end
  end

  assign wr_req_valid_o = aw_valid_q;

  always_comb begin
    wr_req_o      = '0;
    wr_req_o.addr = aw_addr_q;
    wr_req_o.len  = aw_dist_q ? 4'd1 : 4'd0;
    wr_req_o.id   = LID_BITS'(0);
  end

  hfps_fifo #(
      .T    (logic),
      .DEPTH(OrderDepth)
  ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (aw_fire),
      .in_ready_o (order_room),
      .in_data_i  (aw_dist_q),
      .out_valid_o(order_valid),
      .out_ready_i(w_fire && w_last),
      .out_data_o (order_dist),
      .count_o    (order_count)
  );

  // data beats
  assign w_last = !order_dist || dist_second_q;
  assign w_fire = order_valid && (!dat_valid_q || wr_dat_ready_i);

  always_comb begin
    dat_next      = '0;
    dat_next.last = w_last;
    if (order_dist) begin
      dat_next.data = '1;
      dat_next.strb = '1;
    end else begin
      for (int s = 0; s < SlotsPerBeat; s++) begin
        dat_next.data[SlotBits*s+:SlotBits] = {PadBits'(0), coord_w_head.slot[s]};
        dat_next.strb[8*s+:8] = {8{coord_w_head.mask[s]}};
      end
    end
  end

  // the beat leaves from a register, so the queue read and the beat select stay
  // inside the unit and the port only sees a flop.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dat_valid_q <= 1'b0;
    end else if (flush_i) begin
      dat_valid_q <= 1'b0;
    end else if (w_fire) begin
      dat_valid_q <= 1'b1;
    end else if (wr_dat_ready_i) begin
      dat_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_fire) begin
      dat_q <= dat_next;
    end
  end

  assign wr_dat_valid_o = dat_valid_q;
  assign wr_dat_o = dat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dist_second_q <= 1'b0;
      pending_q     <= '0;
    end else begin
      if (flush_i) begin
        dist_second_q <= 1'b0;
      end else if (w_fire && order_dist) begin
        dist_second_q <= !dist_second_q;
      end
      pending_q <= pending_q + PendingBits'(aw_taken_q) - PendingBits'(rsp_taken_q);
    end
  end

  // the response count follows the handshakes a cycle late, which keeps its adder off
  // the ready and response ports, whose paths carry the hold buffers of the layout.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_taken_q  <= 1'b0;
      rsp_taken_q <= 1'b0;
    end else begin
      aw_taken_q  <= aw_fire;
      rsp_taken_q <= wr_rsp_valid_i;
    end
  end

  assign idle_o = !open_q && !coord_addr_pending && (coord_w_q == coord_wr_q) && !dist_valid
                  && !aw_valid_q && !order_valid && !dat_valid_q;
  assign busy_o = !idle_o || (pending_q != '0) || aw_taken_q;

`ifndef SYNTHESIS
  // reset sampled by disable iff
  /* verilator lint_off SYNCASYNCNET */
  a_coord_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    close && !discard_i |-> (coord_wr_q - coord_w_q) < (PtrBits + 1)'(QUEUE_DEPTH));
  a_dist_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dist_push |-> dist_room);
  a_order_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_fire |-> order_room);
  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_req_valid_o && !wr_req_ready_i |=> wr_req_valid_o && $stable(
      wr_req_o
  ));
  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_dat_valid_o && !wr_dat_ready_i && !flush_i |=> wr_dat_valid_o && $stable(
      wr_dat_o
  ));
  a_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_rsp_valid_i |-> pending_q + PendingBits'(aw_taken_q) - PendingBits'(rsp_taken_q) != '0);
  a_rsp_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_rsp_valid_i |-> !$isunknown(wr_rsp_i));
  a_high_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_load
    |-> coord_high_next_q == coord_base_i[ADDR_BITS-1:CoordLowBits] + 1'b1
        && dist_high_next_q == dist_base_i[ADDR_BITS-1:DistLowBits] + 1'b1);
  a_no_4k_cross :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_req_valid_o |-> (wr_req_o.addr[11:BeatShift] != '1) || (wr_req_o.len == '0));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
