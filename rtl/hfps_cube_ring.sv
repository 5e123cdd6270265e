// disable iff samples the reset, which is also the flops' asynchronous reset
/* verilator lint_off SYNCASYNCNET */
module hfps_cube_ring #(
    parameter hfps_pkg::cfg_t CFG = hfps_pkg::CFG,
    parameter type job_t = logic,
    parameter type thresh_t = hfps_pkg::thresh_t,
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
  localparam int unsigned SettleExtra = 4;
  localparam int unsigned GapBits = 16;
  localparam int unsigned HalfBits = 8;

  typedef logic [TagBits-1:0] qtag_t;

  typedef enum logic [2:0] {
    KnnIdle,
    KnnRing,
    KnnRetire,
    KnnSettle,
    KnnDecide,
    KnnPush,
    KnnFinish
  } knn_state_e;

  typedef enum logic [3:0] {
    DecIdle,
    DecEdge,
    DecGap,
    DecMinAxis,
    DecMinPair,
    DecMinAll,
    DecSquareParts,
    DecSquare,
    DecCompare
  } dec_state_e;

  function automatic logic [15:0] axis_of(coord_t point, int axis);
    case (axis)
      0: return 16'(point.x);
      1: return 16'(point.y);
      default: return 16'(point.z);
    endcase
  endfunction

  // ring state and stop test
  knn_state_e knn_state_q[Queries];
  logic [RingBits-1:0] ring_q[Queries];
  logic [SettleBits-1:0] settle_q[Queries];
  logic [CountWidth-1:0] ring_base_q[Queries];
  logic [Queries-1:0] stop_q;
  logic [Queries-1:0] want_decide;
  logic [Queries-1:0] want_push;
  logic dec_start;
  qtag_t dec_pick;
  dec_state_e dec_state_q;
  qtag_t dec_tag_q;
  logic signed [AxisBits+1:0] dec_lo_q[3];
  logic [AxisBits+1:0] dec_hi_q[3];
  logic [2:0] dec_has_lo_q;
  logic [2:0] dec_has_hi_q;
  logic [GapBits-1:0] dec_gap_lo_q[3];
  logic [GapBits-1:0] dec_gap_hi_q[3];
  logic [GapBits-1:0] dec_min_q[3];
  logic dec_covered_q;
  logic [2*GapBits-1:0] dec_low_part_q;
  logic [2*GapBits-1:0] dec_high_part_q;
  logic [2*GapBits-1:0] dec_square_q;
  logic push_grant;
  qtag_t push_pick;

  // ring state by tag
  always_comb begin
    for (int t = 0; t < Queries; t++) begin
      want_decide[t] = (knn_state_q[t] == KnnDecide);
      want_push[t]   = (knn_state_q[t] == KnnPush);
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

  assign dec_start = (dec_state_q == DecIdle) && (|want_decide) && !flush_i;

  assign push_valid_o = |want_push;
  assign push_grant = push_valid_o && push_ready_i && !flush_i;

  always_comb begin
    push_job_o.tag = push_pick;
    push_job_o.mark_only = stop_q[push_pick];
    push_job_o.ring_scan = !stop_q[push_pick];
    push_job_o.ring = ring_q[push_pick] + RingBits'(1);
    push_job_o.last = stop_q[push_pick];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int t = 0; t < Queries; t++) begin
        knn_state_q[t] <= KnnIdle;
        ring_q[t] <= '0;
        settle_q[t] <= '0;
        ring_base_q[t] <= '0;
        stop_q[t] <= 1'b0;
      end
    end else if (flush_i) begin
      for (int t = 0; t < Queries; t++) begin
        knn_state_q[t] <= KnnIdle;
      end
    end else begin
      for (int t = 0; t < Queries; t++) begin
        case (knn_state_q[t])
          KnnIdle: begin
            if (start_valid_i && start_tag_i == qtag_t'(t)) begin
              knn_state_q[t] <= KnnRing;
              ring_q[t] <= '0;
              ring_base_q[t] <= '0;
            end
          end
          KnnRing: begin
            if (ring_done_valid_i && ring_done_tag_i == qtag_t'(t)) begin
              knn_state_q[t] <= KnnRetire;
            end
          end
          KnnRetire: begin
            // a ring without pages leaves the threshold as it was
            if (retire_count_i[t] == req_count_i[t]) begin
              knn_state_q[t] <= (req_count_i[t] == ring_base_q[t]) ? KnnDecide : KnnSettle;
              settle_q[t] <= SettleBits'(k_i[t]) + SettleBits'(SettleExtra);
            end
          end
          KnnSettle: begin
            settle_q[t] <= settle_q[t] - SettleBits'(1);
            if (settle_q[t] == '0) begin
              knn_state_q[t] <= KnnDecide;
            end
          end
          KnnDecide: begin
            if (dec_state_q == DecCompare && dec_tag_q == qtag_t'(t)) begin
              knn_state_q[t] <= KnnPush;
            end
          end
          KnnPush: begin
            if (push_grant && push_pick == qtag_t'(t)) begin
              knn_state_q[t] <= stop_q[t] ? KnnFinish : KnnRing;
              ring_q[t] <= ring_q[t] + RingBits'(1);
              ring_base_q[t] <= req_count_i[t];
            end
          end
          KnnFinish: begin
            if (query_done_valid_i && query_done_tag_i == qtag_t'(t)) begin
              knn_state_q[t] <= KnnIdle;
            end
          end
          default: knn_state_q[t] <= KnnIdle;
        endcase
        if (dec_state_q == DecCompare && dec_tag_q == qtag_t'(t)) begin
          stop_q[t] <= dec_covered_q || (thresh_i.valid[t]
              && ({1'b0, thresh_i.key[t].dval} < {1'b0, dec_square_q}));
        end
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
        DecMinAll: dec_state_q <= DecSquareParts;
        DecSquareParts: dec_state_q <= DecSquare;
        DecSquare: dec_state_q <= DecCompare;
        DecCompare: dec_state_q <= DecIdle;
        default: dec_state_q <= DecIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    case (dec_state_q)
      DecEdge: begin
        for (int a = 0; a < 3; a++) begin
          dec_lo_q[a] <= $signed(
              {2'b00, center_cube_i[dec_tag_q][a]}
          ) - $signed(
              {2'b00, ring_q[dec_tag_q]}
          );
          dec_hi_q[a] <= (AxisBits + 2)'(center_cube_i[dec_tag_q][a])
              + (AxisBits + 2)'(ring_q[dec_tag_q]) + (AxisBits + 2)'(1);
          dec_has_lo_q[a] <= (center_cube_i[dec_tag_q][a] > ring_q[dec_tag_q]);
          dec_has_hi_q[a] <= ((AxisBits + 1)'(center_cube_i[dec_tag_q][a])
              + (AxisBits + 1)'(ring_q[dec_tag_q])) < (AxisBits + 1)'(grid_max_i[a]);
        end
      end
      DecGap: begin
        for (int a = 0; a < 3; a++) begin
          logic [GapBits:0] lo_edge;
          logic [GapBits:0] hi_edge;
          lo_edge = (GapBits + 1)'(dec_lo_q[a]) << shift_i[a];
          hi_edge = (GapBits + 1)'(dec_hi_q[a]) << shift_i[a];
          dec_gap_lo_q[a] <= dec_has_lo_q[a] ? GapBits'((GapBits + 1)'(axis_of(
              center_i[dec_tag_q], a
          )) + (GapBits + 1)'(1) - lo_edge) : '1;
          dec_gap_hi_q[a] <= dec_has_hi_q[a] ? GapBits'(hi_edge - (GapBits + 1)'(axis_of(
              center_i[dec_tag_q], a
          ))) : '1;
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
      DecSquareParts: begin
        dec_low_part_q  <= (2 * GapBits)'(dec_min_q[0][HalfBits-1:0] * dec_min_q[0]);
        dec_high_part_q <= (2 * GapBits)'(dec_min_q[0][GapBits-1:HalfBits] * dec_min_q[0]);
      end
      DecSquare: begin
        dec_square_q <= dec_low_part_q + (dec_high_part_q << HalfBits);
      end
      default: begin
      end
    endcase
  end

  assign busy_o = (dec_state_q != DecIdle);

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    start_valid_i |-> knn_state_q[start_tag_i] == KnnIdle);
  a_ring_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    ring_done_valid_i |-> knn_state_q[ring_done_tag_i] == KnnRing);
  a_push_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    push_valid_o && !push_ready_i |=> push_valid_o);
  for (genvar t = 0; t < Queries; t++) begin : g_retire
    a_retire_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      retire_count_i[t] <= req_count_i[t]);
  end
`endif

endmodule
/* verilator lint_on SYNCASYNCNET */
