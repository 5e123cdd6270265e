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
    output logic                  alloc_o
);

  logic                  flush_q;
  logic [     Lines-1:0] flush_pool;
  logic                  flush_found;
  logic                  flush_found_q;
  logic                  flush_next_found;
  logic [LineIdBits-1:0] flush_next_line;
  logic [     Lines-1:0] flush_search;
  logic                  flush_left;
  logic [LineIdBits-1:0] flush_line_q;
  logic                  flush_take;

  always_comb begin
    for (int l = 0; l < Lines; l++) begin
      flush_pool[l] = valid_i[l] && dirty_i[l] && !filling_i[l] && !copying_i[l];
    end
    // a dirty line whose copy is still pending is written back again once the copy is read
    flush_left = (valid_i & dirty_i) != '0;
  end

  // the flush line is chosen a cycle ahead, without the line offered in this cycle whether or not
  // the flush takes it, and checked again when it is used.
  always_comb begin
    flush_search = flush_pool;
    if (flush_found_q) begin
      flush_search[flush_line_q] = 1'b0;
    end
  end

  hfps_pcache_first #(
      .WIDTH(Lines)
  ) u_flush_first (
      .bits_i (flush_search),
      .found_o(flush_next_found),
      .index_o(flush_next_line)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_found_q <= 1'b0;
      flush_line_q  <= '0;
    end else begin
      flush_found_q <= flush_next_found;
      flush_line_q  <= flush_next_line;
    end
  end

  assign flush_found = flush_found_q && flush_pool[flush_line_q];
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
  assign alloc_o  = flush_take && !discard_i;

`ifndef SYNTHESIS
  logic [Lines-1:0] below;

  assign below = (Lines'(1) << flush_next_line) - 1'b1;

  // lowest remaining line
  a_flush_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    flush_next_found == (flush_search != '0)
        && (!flush_next_found || (flush_search[flush_next_line] && (flush_search & below) == '0)));
`endif

endmodule
