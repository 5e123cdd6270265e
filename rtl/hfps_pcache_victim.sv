module hfps_pcache_victim
  import hfps_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    // same name as the package default, as every unit of the top level
    parameter  cfg_t        CFG        = hfps_pkg::CFG,
    /* verilator lint_on VARHIDDEN */
    localparam int unsigned Lines      = CFG.cache_lines,
    localparam int unsigned LineIdBits = $clog2(CFG.cache_lines)
) (
    input logic clk_i,
    input logic rst_ni,

    // line state as it will be after this cycle
    input logic [Lines-1:0] free_i,
    input logic [Lines-1:0] valid_i,
    input logic [Lines-1:0] dirty_i,
    input logic             taken_i,

    output logic                  valid_o,
    output logic [LineIdBits-1:0] line_o
);

  logic [     Lines-1:0] pool;
  logic [     Lines-1:0] ahead;
  logic [     Lines-1:0] order;
  logic [LineIdBits-1:0] start;
  logic [LineIdBits-1:0] start_q;
  logic                  found;
  logic [LineIdBits-1:0] line;

  // invalid, then clean, then dirty lines
  always_comb begin
    if ((free_i & ~valid_i) != '0) begin
      pool = free_i & ~valid_i;
    end else if ((free_i & ~dirty_i) != '0) begin
      pool = free_i & ~dirty_i;
    end else begin
      pool = free_i;
    end
  end

  // round robin from the line after the last one taken
  assign start = taken_i ? line_o + 1'b1 : start_q;

  always_comb begin
    ahead = pool & ({Lines{1'b1}} << start);
    order = (ahead != '0) ? ahead : pool;
    found = (pool != '0);
    line  = '0;
    for (int l = Lines - 1; l >= 0; l--) begin
      if (order[l]) begin
        line = LineIdBits'(l);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
      line_o  <= '0;
      start_q <= '0;
    end else begin
      valid_o <= found;
      line_o  <= line;
      start_q <= start;
    end
  end

  if (2 ** LineIdBits != Lines) begin : g_lines_check
    $error("the round robin wraps only for a power-of-two line count");
  end

`ifndef SYNTHESIS
  a_victim_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) found |-> free_i[line]);
  a_victim_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    found |-> (pool & ~order) == '0 || line >= start);
`endif

endmodule
