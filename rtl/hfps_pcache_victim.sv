module hfps_pcache_victim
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

    input logic [Lines-1:0] free_i,
    input logic [Lines-1:0] valid_i,
    input logic [Lines-1:0] dirty_i,
    input logic             keep_i,
    input logic             taken_i,
    input logic             clean_i,

    output logic                  valid_o,
    output logic [LineIdBits-1:0] line_o,
    output logic [     Lines-1:0] onehot_o,
    output logic                  dirty_o
);

  localparam int unsigned Tiers = 3;

  logic [     Tiers-1:0][     Lines-1:0] pool;
  logic [     Tiers-1:0]                 ahead_found;
  logic [     Tiers-1:0][LineIdBits-1:0] ahead_line;
  logic [     Tiers-1:0]                 pool_found;
  logic [     Tiers-1:0][LineIdBits-1:0] pool_line;
  logic [     Lines-1:0]                 ahead_q;
  logic [     Lines-1:0]                 above_q;
  logic                                  taken_q;
  logic [     Lines-1:0]                 ahead;
  logic                                  found;
  logic [LineIdBits-1:0]                 line;

  // round robin from the line after the last one taken. The mask of that line is decoded every
  // cycle and taken in the cycle after a take, to keep the miss off the 64 mask registers.
  assign ahead   = taken_q ? above_q : ahead_q;

  // invalid, clean, dirty order
  assign pool[0] = free_i & ~valid_i;
  assign pool[1] = free_i & ~dirty_i;
  assign pool[2] = free_i;

  for (genvar t = 0; t < Tiers; t++) begin : g_tier
    hfps_pcache_first #(
        .WIDTH(Lines)
    ) u_ahead_first (
        .bits_i (pool[t] & ahead),
        .found_o(ahead_found[t]),
        .index_o(ahead_line[t])
    );

    hfps_pcache_first #(
        .WIDTH(Lines)
    ) u_pool_first (
        .bits_i (pool[t]),
        .found_o(pool_found[t]),
        .index_o(pool_line[t])
    );
  end

  always_comb begin
    found = 1'b0;
    line  = '0;
    for (int t = Tiers - 1; t >= 0; t--) begin
      if (pool_found[t]) begin
        found = 1'b1;
        line  = ahead_found[t] ? ahead_line[t] : pool_line[t];
      end
    end
  end

  // the victim is dirty when no free line is invalid or clean. A line that stays the victim is
  // neither pinned nor flushed, so only a clear or a drop can clean it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dirty_o <= 1'b0;
    end else if (clean_i) begin
      dirty_o <= 1'b0;
    end else if (!keep_i) begin
      dirty_o <= found && !pool_found[0] && !pool_found[1];
    end
  end

  always_ff @(posedge clk_i) begin
    above_q <= {Lines{1'b1}} << (line_o + 1'b1);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o  <= 1'b0;
      line_o   <= '0;
      onehot_o <= '0;
      ahead_q  <= '1;
      taken_q  <= 1'b0;
    end else begin
      if (!keep_i) begin
        valid_o  <= found;
        line_o   <= line;
        onehot_o <= found ? Lines'(1) << line : '0;
      end
      ahead_q <= ahead;
      taken_q <= taken_i;
    end
  end

  if (2 ** LineIdBits != Lines) begin : g_lines_check
    $error("the round robin wraps only for a power-of-two line count");
  end

`ifndef SYNTHESIS
  logic [Lines-1:0] chosen_tier;
  logic [Lines-1:0] below;

  always_comb begin
    if (pool[0] != '0) begin
      chosen_tier = pool[0];
    end else if (pool[1] != '0) begin
      chosen_tier = pool[1];
    end else begin
      chosen_tier = pool[2];
    end
    below = (Lines'(1) << line) - 1'b1;
  end

  a_victim_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) found |-> free_i[line]);
  a_victim_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    found |-> chosen_tier[line] && (ahead[line] ? (chosen_tier & ahead & below) == '0
                                                : (chosen_tier & (ahead | below)) == '0));
  a_victim_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    onehot_o == (valid_o ? Lines'(1) << line_o : '0));
`endif

endmodule
