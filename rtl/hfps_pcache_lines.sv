module hfps_pcache_lines
  import hfps_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    // shadows the package default
    parameter  cfg_t        CFG        = hfps_pkg::CFG,
    /* verilator lint_on VARHIDDEN */
    localparam int unsigned Lines      = CFG.cache_lines,
    localparam int unsigned LineIdBits = $clog2(CFG.cache_lines)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic drop_i,

    // allocation of a miss
    input logic  [Lines-1:0] alloc_i,
    input page_t             alloc_page_i,

    // action stage claim
    input logic             claim_i,
    input logic [Lines-1:0] claim_onehot_i,
    input logic             hit_room_i,
    input logic             join_room_i,

    input logic                  ret_apply_i,
    input logic                  ret_write_i,
    input logic [LineIdBits-1:0] ret_line_i,
    input logic                  copy_valid_i,
    input logic [LineIdBits-1:0] copy_line_i,
    input logic                  flush_alloc_i,
    input logic [     Lines-1:0] flush_onehot_i,
    input logic                  done_valid_i,
    input logic [LineIdBits-1:0] done_line_i,

    output logic  [Lines-1:0] valid_o,
    output logic  [Lines-1:0] filling_o,
    output logic  [Lines-1:0] dirty_o,
    output logic  [Lines-1:0] copying_o,
    output page_t [Lines-1:0] page_o,
    output logic  [Lines-1:0] pinned_o,
    output logic  [Lines-1:0] pin_full_o
);

  localparam int unsigned PinBits = 6;
  localparam logic [PinBits-1:0] PinMax = '1;

  logic  [Lines-1:0]              line_valid_q;
  logic  [Lines-1:0]              line_filling_q;
  logic  [Lines-1:0]              line_dirty_q;
  logic  [Lines-1:0]              line_copying_q;
  logic  [Lines-1:0][PinBits-1:0] line_pin_q;
  page_t [Lines-1:0]              line_page_q;
  logic  [Lines-1:0]              pinned_q;
  logic  [Lines-1:0]              pin_full_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_valid_q   <= '0;
      line_filling_q <= '0;
      line_dirty_q   <= '0;
      line_copying_q <= '0;
      line_pin_q     <= '0;
      pinned_q       <= '0;
      pin_full_q     <= '0;
    end else if (clear_i) begin
      line_valid_q   <= '0;
      line_filling_q <= '0;
      line_dirty_q   <= '0;
      line_copying_q <= '0;
      line_pin_q     <= '0;
      pinned_q       <= '0;
      pin_full_q     <= '0;
    end else begin
      // a full pin count and a nonzero one are registered beside the count, to keep the compares
      // off the action stage and the victim search
      for (int l = 0; l < Lines; l++) begin
        logic inc;
        logic dec;
        inc = claim_i && claim_onehot_i[l] && !pin_full_q[l]
            && (line_filling_q[l] ? join_room_i : hit_room_i);
        dec = ret_apply_i && ret_line_i == LineIdBits'(l);
        if (alloc_i[l]) begin
          line_pin_q[l] <= PinBits'(1);
          pinned_q[l]   <= 1'b1;
          pin_full_q[l] <= 1'b0;
        end else if (inc && !dec) begin
          line_pin_q[l] <= line_pin_q[l] + 1'b1;
          pinned_q[l]   <= 1'b1;
          pin_full_q[l] <= line_pin_q[l] == PinMax - 1'b1;
        end else if (dec && !inc) begin
          line_pin_q[l] <= line_pin_q[l] - 1'b1;
          pinned_q[l]   <= line_pin_q[l] != PinBits'(1);
          pin_full_q[l] <= 1'b0;
        end
      end

      if (drop_i) begin
        line_valid_q <= line_valid_q & line_filling_q;
        line_dirty_q <= line_dirty_q & line_filling_q;
      end

      if (copy_valid_i) begin
        line_copying_q[copy_line_i] <= 1'b0;
      end

      for (int l = 0; l < Lines; l++) begin
        if (flush_alloc_i && flush_onehot_i[l]) begin
          line_dirty_q[l]   <= 1'b0;
          line_copying_q[l] <= 1'b1;
        end
      end

      for (int l = 0; l < Lines; l++) begin
        if (alloc_i[l]) begin
          line_valid_q[l]   <= 1'b1;
          line_filling_q[l] <= 1'b1;
          line_dirty_q[l]   <= 1'b0;
          line_copying_q[l] <= line_valid_q[l] && line_dirty_q[l];
        end
      end

      if (done_valid_i) begin
        line_filling_q[done_line_i] <= 1'b0;
      end

      // a ret lands after any flush copy of this cycle, so the line must stay dirty
      if (ret_write_i) begin
        line_dirty_q[ret_line_i] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < Lines; l++) begin
      if (alloc_i[l]) begin
        line_page_q[l] <= alloc_page_i;
      end
    end
  end

  assign valid_o    = line_valid_q;
  assign filling_o  = line_filling_q;
  assign dirty_o    = line_dirty_q;
  assign copying_o  = line_copying_q;
  assign page_o     = line_page_q;
  assign pinned_o   = pinned_q;
  assign pin_full_o = pin_full_q;

`ifndef SYNTHESIS
  logic [Lines-1:0] pin_full_now;
  logic [Lines-1:0] pinned;

  always_comb begin
    for (int l = 0; l < Lines; l++) begin
      pin_full_now[l] = line_pin_q[l] == PinMax;
      pinned[l] = line_pin_q[l] != '0;
    end
  end

  // the checks take the clear as sampled before the edge, as the flops do. Simulators differ on
  // whether a disable reads a register loaded at this edge before or after its update.
  let sampled_clear = $sampled(
      clear_i
  ); a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni || sampled_clear) $onehot0(
      alloc_i
  ) && (alloc_i & (line_filling_q | pinned | line_copying_q)) == '0);
  a_ret_pinned :
  assert property (@(posedge clk_i) disable iff (!rst_ni || sampled_clear)
    ret_apply_i |-> pinned[ret_line_i] && line_valid_q[ret_line_i] && !line_filling_q[ret_line_i]);
  a_done_target :
  assert property (@(posedge clk_i) disable iff (!rst_ni || sampled_clear)
    done_valid_i |-> line_filling_q[done_line_i]);
  a_filling_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni || sampled_clear)
    (line_filling_q & ~line_valid_q) == '0);
  a_pin_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pin_full_q == pin_full_now);
  a_pinned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pinned_q == pinned);
  a_flush_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_alloc_i |-> $onehot(
      flush_onehot_i
  ));
  a_dirty_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni || sampled_clear)
    (line_dirty_q & ~line_valid_q) == '0 && (line_dirty_q & line_filling_q) == '0);
`endif

endmodule
