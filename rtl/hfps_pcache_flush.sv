module hfps_pcache_flush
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
    input logic discard_i,
    input logic start_i,

    input logic [Lines-1:0] valid_i,
    input logic [Lines-1:0] dirty_i,
    input logic [Lines-1:0] filling_i,
    input logic [Lines-1:0] copying_i,
    input logic             wb_ready_i,

    output logic                  active_o,
    output logic [     Lines-1:0] pool_o,
    output logic [LineIdBits-1:0] line_o,
    output logic [     Lines-1:0] onehot_o,
    output logic                  alloc_o
);

  logic                  flush_q;
  logic [     Lines-1:0] flush_pool;
  logic                  flush_found;
  logic                  flush_next_found;
  logic [LineIdBits-1:0] flush_next_line;
  logic [     Lines-1:0] flush_search;
  logic                  flush_left;
  logic [LineIdBits-1:0] flush_line_q;
  logic [     Lines-1:0] flush_onehot_q;
  logic                  flush_take;

  always_comb begin
    for (int l = 0; l < Lines; l++) begin
      flush_pool[l] = valid_i[l] && dirty_i[l] && !filling_i[l] && !copying_i[l];
    end
    // a dirty line whose copy is still pending is written back again once the copy is read
    flush_left = (valid_i & dirty_i) != '0;
  end

  // the flush line is chosen a cycle ahead, without the line offered in this cycle whether or not
  // the flush takes it, and checked again when it is used. A one-hot copy of the line serves the
  // check and the table update, to keep the wide selects off the line number.
  assign flush_search = flush_pool & ~flush_onehot_q;

  hfps_pcache_first #(
      .WIDTH(Lines)
  ) u_flush_first (
      .bits_i (flush_search),
      .found_o(flush_next_found),
      .index_o(flush_next_line)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_line_q   <= '0;
      flush_onehot_q <= '0;
    end else begin
      flush_line_q   <= flush_next_line;
      flush_onehot_q <= flush_next_found ? Lines'(1) << flush_next_line : '0;
    end
  end

  assign flush_found = (flush_pool & flush_onehot_q) != '0;
  assign flush_take  = flush_q && flush_found && wb_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q <= 1'b0;
    end else if (clear_i || discard_i) begin
      flush_q <= 1'b0;
    end else if (start_i) begin
      flush_q <= 1'b1;
    end else if (!flush_left) begin
      flush_q <= 1'b0;
    end
  end

  assign active_o = flush_q;
  assign pool_o   = flush_pool;
  assign line_o   = flush_line_q;
  assign onehot_o = flush_onehot_q;
  assign alloc_o  = flush_take && !discard_i;

`ifndef SYNTHESIS
  logic [Lines-1:0] below;

  assign below = (Lines'(1) << flush_next_line) - 1'b1;

  a_flush_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    flush_onehot_q == '0 || flush_onehot_q == Lines'(1) << flush_line_q);

  // lowest remaining line
  a_flush_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    flush_next_found == (flush_search != '0)
        && (!flush_next_found || (flush_search[flush_next_line] && (flush_search & below) == '0)));
`endif

endmodule
