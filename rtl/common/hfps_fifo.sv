module hfps_fifo #(
    parameter  type         T         = logic                           [7:0],
    parameter  int unsigned DEPTH     = 4,
    localparam int unsigned PtrBits   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned CountBits = $clog2(DEPTH + 1)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 flush_i,
    input  logic                 in_valid_i,
    output logic                 in_ready_o,
    input  T                     in_data_i,
    output logic                 out_valid_o,
    input  logic                 out_ready_i,
    output T                     out_data_o,
    output logic [CountBits-1:0] count_o
);

  T mem_q[DEPTH];
  logic [PtrBits-1:0] wr_ptr_q;
  logic [PtrBits-1:0] rd_ptr_q;
  logic [CountBits-1:0] count_q;
  logic push;
  logic pop;

  assign in_ready_o = (count_q != CountBits'(DEPTH));
  assign out_valid_o = (count_q != '0);
  // the pointers stay below DEPTH, so the guard only decides the spare codes of a depth
  // that is not a power of two
  assign out_data_o = (int'(rd_ptr_q) < DEPTH) ? mem_q[rd_ptr_q] : mem_q[0];
  assign count_o = count_q;
  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;

  function automatic logic [PtrBits-1:0] next_ptr(logic [PtrBits-1:0] ptr);
    if (ptr == PtrBits'(DEPTH - 1)) begin
      return '0;
    end
    return ptr + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else if (flush_i) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      if (pop) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push && !flush_i) begin
      mem_q[wr_ptr_q] <= in_data_i;
    end
  end

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CountBits'(DEPTH));
  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i && !flush_i |=> out_valid_o && $stable(
      out_data_o
  ));
  a_ptr_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    int'(rd_ptr_q) < DEPTH && int'(wr_ptr_q) < DEPTH);
  a_in_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {in_valid_i, out_ready_i, flush_i}
  ));
`endif

endmodule
