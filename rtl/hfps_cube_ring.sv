// disable iff samples the reset, which is also the flops' asynchronous reset
/* verilator lint_off SYNCASYNCNET */
module hfps_cube_ring #(
    parameter hfps_pkg::cfg_t CFG = hfps_pkg::CFG,
    parameter type job_t = logic,
    parameter type thresh_t = hfps_pkg::thresh_t,
    parameter int unsigned LOOKAHEAD = 2,
    localparam int unsigned TagBits = CFG.tag_bits,
    localparam int unsigned Queries = 1 << CFG.tag_bits,
    localparam int unsigned AxisBits = 8,
    localparam int unsigned KWidth = $clog2(CFG.k_max + 1),
    localparam int unsigned CountWidth = CFG.page_bits + 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic [2:0][3:0] shift_i,
    input logic [2:0][AxisBits-1:0] grid_max_i,
    input hfps_pkg::coord_t [Queries-1:0] center_i,
    input logic [Queries-1:0][2:0][AxisBits-1:0] center_cube_i,
    input logic [Queries-1:0][KWidth-1:0] k_i,
    input logic start_valid_i,
    input logic [TagBits-1:0] start_tag_i,
    input logic ring_done_valid_i,
    input logic [TagBits-1:0] ring_done_tag_i,
    input logic query_done_valid_i,
    input logic [TagBits-1:0] query_done_tag_i,
    input logic [Queries-1:0][CountWidth-1:0] req_count_i,
    input logic [Queries-1:0][CountWidth-1:0] retire_count_i,
    input thresh_t thresh_i,
    output logic push_valid_o,
    input logic push_ready_i,
    output job_t push_job_o,
    output logic busy_o
);

  import hfps_pkg::*;

  localparam int unsigned RingBits = 8;
  localparam int unsigned SettleBits = KWidth + 1;
  localparam int unsigned SettleExtra = 5;
  localparam int unsigned GapBits = 16;
  localparam int unsigned HalfBits = 8;
  localparam int unsigned MidBits = 4;
  localparam int unsigned RingSlotBits = (LOOKAHEAD > 0) ? $clog2(LOOKAHEAD + 1) : 1;
  localparam int unsigned RingSlots = 1 << RingSlotBits;
  localparam int unsigned PendBits = RingSlotBits + 1;

  typedef logic [TagBits-1:0] qtag_t;
  typedef logic [RingBits:0] ring_t;
  typedef logic [CountWidth-1:0] count_t;

  typedef enum logic [2:0] {
    KnnIdle,
    KnnStart,
    KnnRun,
    KnnStop,
    KnnFinish
  } knn_state_e;

  typedef enum logic [1:0] {
    WaitRetire,
    WaitSettle,
    WaitDecide
  } wait_state_e;

  typedef enum logic [3:0] {
    DecIdle,
    DecEdge,
    DecGap,
    DecMinAxis,
    DecMinPair,
    DecMinAll,
    DecProducts,
    DecPartial,
    DecSquare,
    DecCompare
  } dec_state_e;

  function automatic logic [AxisBits-1:0] max_of(logic [AxisBits-1:0] a, logic [AxisBits-1:0] b);
    return (a > b) ? a : b;
  endfunction

  function automatic logic [15:0] axis_of(coord_t point, int axis);
    case (axis)
      0: return 16'(point.x);
      1: return 16'(point.y);
      default: return 16'(point.z);
    endcase
  endfunction

  // low bits of a - b in two halves, the upper half formed for both borrows, which halves the
  // carry chain
  function automatic logic [GapBits-1:0] split_sub(logic [GapBits-1:0] a, logic [GapBits-1:0] b);
    logic [HalfBits:0] low;
    logic [GapBits-HalfBits-1:0] high;
    logic [GapBits-HalfBits-1:0] high_borrow;
    low = {1'b0, a[HalfBits-1:0]} - {1'b0, b[HalfBits-1:0]};
    high = a[GapBits-1:HalfBits] - b[GapBits-1:HalfBits];
    high_borrow = a[GapBits-1:HalfBits] + ~b[GapBits-1:HalfBits];
    return {low[HalfBits] ? high_borrow : high, low[HalfBits-1:0]};
  endfunction

  // a < b from byte compares joined by a short chain, to keep the compare off a ripple
  function automatic logic less_than(logic [DistBits-1:0] a, logic [DistBits-1:0] b);
    logic below;
    below = 1'b0;
    for (int j = 0; j < DistBits / 8; j++) begin
      below = (a[8*j+:8] < b[8*j+:8]) || ((a[8*j+:8] == b[8*j+:8]) && below);
    end
    return below;
  endfunction

  // ring state by tag
  knn_state_e knn_state_q[Queries];
  wait_state_e wait_state_q[Queries];
  ring_t push_ring_q[Queries];
  ring_t marks_q[Queries];
  ring_t dec_ring_q[Queries];
  ring_t far_q[Queries];
  logic [Queries-1:0] window_q;
  logic [Queries-1:0] more_q;
  count_t ring_end_q[Queries][RingSlots];
  count_t dec_base_q[Queries];
  count_t dec_end_q[Queries];
  logic [PendBits-1:0] pending_q[Queries];
  logic [SettleBits-1:0] settle_q[Queries];
  logic [Queries-1:0] retired;
  logic [Queries-1:0] want_decide;
  logic [Queries-1:0] want_ring;
  logic [Queries-1:0] want_final;
  logic [Queries-1:0] want_push;
  logic far_valid_q;
  qtag_t far_tag_q;
  logic far_axis_valid_q;
  qtag_t far_axis_tag_q;
  logic [AxisBits-1:0] far_axis_q[3];
  ring_t far_ring;
  logic dec_start;
  qtag_t dec_pick;
  logic push_grant;
  qtag_t push_pick;
  logic dec_stop;

  // stop test pipeline
  dec_state_e dec_state_q;
  qtag_t dec_tag_q;
  logic [GapBits-1:0] dec_lo_edge_q[3];
  logic [GapBits-1:0] dec_hi_edge_q[3];
  logic [2:0] dec_has_lo_q;
  logic [2:0] dec_has_hi_q;
  logic [15:0] dec_center_q[3];
  logic [GapBits-1:0] dec_center_up_q[3];
  logic [GapBits-1:0] dec_gap_lo_q[3];
  logic [GapBits-1:0] dec_gap_hi_q[3];
  logic [GapBits-1:0] dec_min_q[3];
  logic dec_covered_q;
  logic [2*HalfBits-1:0] dec_low_low_q;
  logic [HalfBits+MidBits-1:0] dec_low_mid_q;
  logic [HalfBits+MidBits-1:0] dec_low_top_q;
  logic [2*HalfBits-1:0] dec_high_high_q;
  logic [2*GapBits-1:0] dec_partial_q;
  logic [2*GapBits-1:0] dec_square_q;
  logic [Queries-1:0] dec_below_tag;
  logic dec_below;
  logic [RingBits-1:0] dec_edge_ring_q;
  logic [AxisBits-1:0] dec_edge_cube_q[3];
  logic [15:0] dec_edge_center_q[3];

  // requests of every ring up to the one under test have been matched by retires
  always_comb begin
    for (int t = 0; t < Queries; t++) begin
      retired[t] = (pending_q[t] != '0) && (retire_count_i[t] >= dec_end_q[t]);
      want_decide[t] = (knn_state_q[t] == KnnRun) && (wait_state_q[t] == WaitDecide);
      want_ring[t] = (knn_state_q[t] == KnnRun) && more_q[t] && window_q[t];
      want_final[t] = (knn_state_q[t] == KnnStop);
      want_push[t] = want_ring[t] || want_final[t];
    end
    dec_pick  = '0;
    push_pick = '0;
    for (int t = Queries - 1; t >= 0; t--) begin
      if (want_decide[t]) begin
        dec_pick = qtag_t'(t);
      end
      if (want_push[t]) begin
        push_pick = qtag_t'(t);
      end
    end
  end

  assign far_ring = ring_t'(max_of(max_of(far_axis_q[0], far_axis_q[1]), far_axis_q[2]));

  assign dec_start = (dec_state_q == DecIdle) && (|want_decide) && !flush_i;

  assign push_valid_o = |want_push;
  assign push_grant = push_valid_o && push_ready_i && !flush_i;

  always_comb begin
    push_job_o.tag = push_pick;
    push_job_o.mark_only = want_final[push_pick];
    push_job_o.ring_scan = !want_final[push_pick];
    push_job_o.ring = RingBits'(push_ring_q[push_pick]);
    push_job_o.last = want_final[push_pick];
  end


  // every tag is compared and the result picked, which keeps the tag mux off the compare
  always_comb begin
    for (int t = 0; t < Queries; t++) begin
      dec_below_tag[t] = thresh_i.valid[t] && less_than(thresh_i.key[t].dval, dec_square_q);
    end
  end

  assign dec_below = dec_below_tag[dec_tag_q];
  assign dec_stop = dec_covered_q || dec_below;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int t = 0; t < Queries; t++) begin
        knn_state_q[t] <= KnnIdle;
        wait_state_q[t] <= WaitRetire;
        push_ring_q[t] <= '0;
        marks_q[t] <= '0;
        dec_ring_q[t] <= '0;
        far_q[t] <= '0;
        window_q[t] <= 1'b1;
        more_q[t] <= 1'b1;
        dec_base_q[t] <= '0;
        dec_end_q[t] <= '0;
        pending_q[t] <= '0;
        settle_q[t] <= '0;
        for (int s = 0; s < RingSlots; s++) begin
          ring_end_q[t][s] <= '0;
        end
      end
    end else if (flush_i) begin
      for (int t = 0; t < Queries; t++) begin
        knn_state_q[t] <= KnnIdle;
      end
    end else begin
      for (int t = 0; t < Queries; t++) begin
        logic  pushed;
        logic  decided;
        logic  stepped;
        logic  started;
        logic  reached;
        logic  marked;
        ring_t ahead;
        logic [RingSlotBits-1:0] next_slot;
        pushed  = push_grant && (push_pick == qtag_t'(t));
        decided = (dec_state_q == DecCompare) && (dec_tag_q == qtag_t'(t));
        stepped = 1'b0;
        started = 1'b0;
        reached = 1'b0;
        marked  = ring_done_valid_i && (ring_done_tag_i == qtag_t'(t));

        if (marked) begin
          marks_q[t] <= marks_q[t] + ring_t'(1);
          ring_end_q[t][marks_q[t][RingSlotBits-1:0]] <= req_count_i[t];
        end
        if (pushed) begin
          push_ring_q[t] <= push_ring_q[t] + ring_t'(1);
        end

        case (knn_state_q[t])
          KnnIdle: begin
            if (start_valid_i && start_tag_i == qtag_t'(t)) begin
              knn_state_q[t] <= KnnStart;
              wait_state_q[t] <= WaitRetire;
              push_ring_q[t] <= ring_t'(1);
              marks_q[t] <= '0;
              dec_ring_q[t] <= '0;
              dec_base_q[t] <= '0;
              started = 1'b1;
            end
          end
          KnnStart: begin
            if (far_axis_valid_q && far_axis_tag_q == qtag_t'(t)) begin
              knn_state_q[t] <= KnnRun;
              far_q[t] <= far_ring;
              reached = 1'b1;
            end
          end
          KnnRun: begin
            case (wait_state_q[t])
              WaitRetire: begin
                // a ring without pages leaves the threshold as it was
                if (retired[t]) begin
                  wait_state_q[t] <= (dec_end_q[t] == dec_base_q[t]) ? WaitDecide : WaitSettle;
                  settle_q[t] <= SettleBits'(k_i[t]) + SettleBits'(SettleExtra);
                end
              end
              WaitSettle: begin
                settle_q[t] <= settle_q[t] - SettleBits'(1);
                if (settle_q[t] == '0) begin
                  wait_state_q[t] <= WaitDecide;
                end
              end
              default: begin
                if (decided) begin
                  stepped = 1'b1;
                  wait_state_q[t] <= WaitRetire;
                  dec_ring_q[t]   <= dec_ring_q[t] + ring_t'(1);
                  dec_base_q[t]   <= dec_end_q[t];
                  if (dec_stop) begin
                    knn_state_q[t] <= KnnStop;
                  end
                end
              end
            endcase
          end
          KnnStop: begin
            if (pushed) begin
              knn_state_q[t] <= KnnFinish;
            end
          end
          KnnFinish: begin
            if (query_done_valid_i && query_done_tag_i == qtag_t'(t)) begin
              knn_state_q[t] <= KnnIdle;
            end
          end
          default: knn_state_q[t] <= KnnIdle;
        endcase

        // The end count of the ring under test and the number of marked rings not yet decided are
        // kept in registers of their own, so the retire test reads no slot mux and no ring compare.
        next_slot = dec_ring_q[t][RingSlotBits-1:0];
        if (started) begin
          next_slot = '0;
        end else if (stepped) begin
          next_slot = next_slot + 1'b1;
        end
        if (marked && (marks_q[t][RingSlotBits-1:0] == next_slot)) begin
          dec_end_q[t] <= req_count_i[t];
        end else begin
          dec_end_q[t] <= ring_end_q[t][next_slot];
        end
        if (started) begin
          pending_q[t] <= '0;
        end else if (marked && !stepped) begin
          pending_q[t] <= pending_q[t] + 1'b1;
        end else if (stepped && !marked) begin
          pending_q[t] <= pending_q[t] - 1'b1;
        end

        // push window and ring limit kept as flags, to keep the ring pointers off the push path
        ahead = push_ring_q[t] - dec_ring_q[t];
        if (started) begin
          window_q[t] <= (ring_t'(1) <= ring_t'(LOOKAHEAD));
          more_q[t]   <= (ring_t'(1) <= far_q[t]);
        end else begin
          if (pushed && !stepped) begin
            window_q[t] <= (ahead + ring_t'(1) <= ring_t'(LOOKAHEAD));
          end else if (stepped && !pushed) begin
            window_q[t] <= (ahead - ring_t'(1) <= ring_t'(LOOKAHEAD));
          end
          if (reached) begin
            more_q[t] <= (push_ring_q[t] <= far_ring);
          end else if (pushed) begin
            more_q[t] <= (push_ring_q[t] + ring_t'(1) <= far_q[t]);
          end
        end
      end
    end
  end

  // outermost ring that still holds a cube of the grid, taken once the center cube is known
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      far_valid_q <= 1'b0;
      far_axis_valid_q <= 1'b0;
      far_tag_q <= '0;
      far_axis_tag_q <= '0;
    end else if (flush_i) begin
      far_valid_q <= 1'b0;
      far_axis_valid_q <= 1'b0;
    end else begin
      far_valid_q <= start_valid_i;
      far_axis_valid_q <= far_valid_q;
      if (start_valid_i) begin
        far_tag_q <= start_tag_i;
      end
      if (far_valid_q) begin
        far_axis_tag_q <= far_tag_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (far_valid_q) begin
      for (int a = 0; a < 3; a++) begin
        far_axis_q[a] <=
            max_of(center_cube_i[far_tag_q][a], grid_max_i[a] - center_cube_i[far_tag_q][a]);
      end
    end
  end

  // the ring, center cube and center under test are picked with the tag, which keeps the tag mux
  // off the edge stage
  always_ff @(posedge clk_i) begin
    if (dec_start) begin
      dec_edge_ring_q <= RingBits'(dec_ring_q[dec_pick]);
      for (int a = 0; a < 3; a++) begin
        dec_edge_cube_q[a] <= center_cube_i[dec_pick][a];
        dec_edge_center_q[a] <= axis_of(center_i[dec_pick], a);
      end
    end
  end

  // stop test: squared distance from the center to the nearest cube outside the rings
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_state_q <= DecIdle;
      dec_tag_q   <= '0;
    end else if (flush_i) begin
      dec_state_q <= DecIdle;
    end else begin
      case (dec_state_q)
        DecIdle: begin
          if (dec_start) begin
            dec_state_q <= DecEdge;
            dec_tag_q   <= dec_pick;
          end
        end
        DecEdge: dec_state_q <= DecGap;
        DecGap: dec_state_q <= DecMinAxis;
        DecMinAxis: dec_state_q <= DecMinPair;
        DecMinPair: dec_state_q <= DecMinAll;
        DecMinAll: dec_state_q <= DecProducts;
        DecProducts: dec_state_q <= DecPartial;
        DecPartial: dec_state_q <= DecSquare;
        DecSquare: dec_state_q <= DecCompare;
        DecCompare: dec_state_q <= DecIdle;
        default: dec_state_q <= DecIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    case (dec_state_q)
      // ring edges, shifted to points here to keep the shift off the gap stage
      DecEdge: begin
        for (int a = 0; a < 3; a++) begin
          logic signed [AxisBits+1:0] lo;
          logic [AxisBits+1:0] hi;
          lo = $signed({2'b00, dec_edge_cube_q[a]}) - $signed({2'b00, dec_edge_ring_q});
          hi = (AxisBits + 2)'(dec_edge_cube_q[a]) + (AxisBits + 2)'(dec_edge_ring_q)
              + (AxisBits + 2)'(1);
          dec_lo_edge_q[a] <= GapBits'(lo) << shift_i[a];
          dec_hi_edge_q[a] <= GapBits'(hi) << shift_i[a];
          dec_center_q[a] <= dec_edge_center_q[a];
          dec_center_up_q[a] <= GapBits'(dec_edge_center_q[a]) + 1'b1;
          dec_has_lo_q[a] <= (dec_edge_cube_q[a] > dec_edge_ring_q);
          dec_has_hi_q[a] <= ((AxisBits + 1)'(dec_edge_cube_q[a])
              + (AxisBits + 1)'(dec_edge_ring_q)) < (AxisBits + 1)'(grid_max_i[a]);
        end
      end
      DecGap: begin
        for (int a = 0; a < 3; a++) begin
          logic [GapBits-1:0] center;
          center = GapBits'(dec_center_q[a]);
          dec_gap_lo_q[a] <= dec_has_lo_q[a] ? split_sub(dec_center_up_q[a], dec_lo_edge_q[a]) : '1;
          dec_gap_hi_q[a] <= dec_has_hi_q[a] ? split_sub(dec_hi_edge_q[a], center) : '1;
        end
      end
      DecMinAxis: begin
        for (int a = 0; a < 3; a++) begin
          dec_min_q[a] <= (dec_gap_lo_q[a] < dec_gap_hi_q[a]) ? dec_gap_lo_q[a] : dec_gap_hi_q[a];
        end
        dec_covered_q <= !(|dec_has_lo_q) && !(|dec_has_hi_q);
      end
      DecMinPair: begin
        dec_min_q[0] <= (dec_min_q[0] < dec_min_q[1]) ? dec_min_q[0] : dec_min_q[1];
      end
      DecMinAll: begin
        dec_min_q[0] <= (dec_min_q[0] < dec_min_q[2]) ? dec_min_q[0] : dec_min_q[2];
      end

      // square from byte products, the cross product in two halves of the high byte
      DecProducts: begin
        dec_low_low_q   <= dec_min_q[0][HalfBits-1:0] * dec_min_q[0][HalfBits-1:0];
        dec_low_mid_q   <= dec_min_q[0][HalfBits-1:0] * dec_min_q[0][HalfBits+:MidBits];
        dec_low_top_q   <= dec_min_q[0][HalfBits-1:0] * dec_min_q[0][GapBits-1:HalfBits+MidBits];
        dec_high_high_q <= dec_min_q[0][GapBits-1:HalfBits] * dec_min_q[0][GapBits-1:HalfBits];
      end
      DecPartial: begin
        dec_partial_q <= (2 * GapBits)'(dec_low_low_q)
            + ((2 * GapBits)'(dec_low_mid_q) << (HalfBits + 1))
            + ((2 * GapBits)'(dec_low_top_q) << (HalfBits + MidBits + 1));
      end
      DecSquare: begin
        dec_square_q <= dec_partial_q + ((2 * GapBits)'(dec_high_high_q) << (2 * HalfBits));
      end
      default: begin
      end
    endcase
  end

  assign busy_o = (dec_state_q != DecIdle);

`ifndef SYNTHESIS
  logic [Queries-1:0] window_check;
  logic [Queries-1:0] more_check;

  always_comb begin
    for (int t = 0; t < Queries; t++) begin
      window_check[t] = (push_ring_q[t] - dec_ring_q[t]) <= ring_t'(LOOKAHEAD);
      more_check[t]   = push_ring_q[t] <= far_q[t];
    end
  end

  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_valid_i && !flush_i |-> knn_state_q[start_tag_i] == KnnIdle);
  a_ring_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ring_done_valid_i && !flush_i |-> knn_state_q[ring_done_tag_i] inside {KnnRun, KnnStop, KnnFinish}
      && marks_q[ring_done_tag_i] < push_ring_q[ring_done_tag_i]);
  a_ring_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    push_grant && !want_final[push_pick] && !flush_i |->
      push_ring_q[push_pick] - dec_ring_q[push_pick] <= ring_t'(LOOKAHEAD));
  for (genvar t = 0; t < Queries; t++) begin : g_shadow
    a_dec_end :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      dec_end_q[t] == ring_end_q[t][dec_ring_q[t][RingSlotBits-1:0]]);
    a_pending :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      marks_q[t] >= dec_ring_q[t] && pending_q[t] == PendBits'(marks_q[t] - dec_ring_q[t])
        && marks_q[t] - dec_ring_q[t] <= ring_t'(RingSlots));
  end
  a_window_flags :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    window_q == window_check && more_q == more_check);
  a_push_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    push_valid_o && !push_ready_i && !flush_i |=> flush_i || push_valid_o);
  for (genvar t = 0; t < Queries; t++) begin : g_retire
    a_retire_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !flush_i |-> retire_count_i[t] <= req_count_i[t]);
  end

  cp_knn_stop_threshold :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    dec_state_q == DecCompare && !dec_covered_q && dec_below);
  cp_knn_stop_grid :
  cover property (@(posedge clk_i) disable iff (!rst_ni) dec_state_q == DecCompare && dec_covered_q);
`endif

endmodule
/* verilator lint_on SYNCASYNCNET */
