module hfps_max_fifo #(
    parameter int unsigned DEPTH = 1024,
    parameter int unsigned WIDTH = 10,
    localparam int unsigned PtrBits = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned CountBits = $clog2(DEPTH + 1)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             flush_i,
    input  logic             push_i,
    input  logic [WIDTH-1:0] push_data_i,
    output logic             out_valid_o,
    input  logic             pop_i,
    output logic [WIDTH-1:0] out_data_o,
    output logic             empty_o
);

  localparam int unsigned HeadDepth = 2;
  localparam int unsigned HeadCountBits = $clog2(HeadDepth + 1);

  typedef logic [WIDTH-1:0] entry_t;

  function automatic logic [PtrBits-1:0] next_ptr(logic [PtrBits-1:0] ptr);
    if (ptr == PtrBits'(DEPTH - 1)) begin
      return '0;
    end
    return ptr + 1'b1;
  endfunction

  logic   [      PtrBits-1:0] wr_ptr_q;
  logic   [      PtrBits-1:0] rd_ptr_q;
  logic   [    CountBits-1:0] stored_q;
  logic   [    CountBits-1:0] stored_up_q;
  logic   [    CountBits-1:0] stored_down_q;
  logic                       fetch_q;
  logic                       room;
  logic                       head_free;
  logic                       bypass;
  logic                       fetch;
  logic                       store;
  entry_t                     ram_rdata;
  logic                       head_push;
  entry_t                     head_data;
  logic   [HeadCountBits-1:0] head_count;

  // a read lands next cycle, so it may count on this cycle's pop, but the head
  // queue refuses a push while full even when it pops
  assign room = (HeadCountBits + 1)'(head_count) + (HeadCountBits + 1)'(fetch_q)
              - (HeadCountBits + 1)'(pop_i && out_valid_o) < (HeadCountBits + 1)'(HeadDepth);
  assign bypass = push_i && stored_q == '0 && !fetch_q && head_free;
  assign store = push_i && !bypass;
  assign fetch = stored_q != '0 && room;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      stored_q <= '0;
      stored_up_q <= CountBits'(1);
      stored_down_q <= '1;
      fetch_q  <= 1'b0;
    end else if (flush_i) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      stored_q <= '0;
      stored_up_q <= CountBits'(1);
      stored_down_q <= '1;
      fetch_q  <= 1'b0;
    end else begin
      if (store) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      if (fetch) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
      if (store && !fetch) begin
        stored_q <= stored_up_q;
        stored_up_q <= stored_up_q + 1'b1;
        stored_down_q <= stored_q;
      end else if (fetch && !store) begin
        stored_q <= stored_down_q;
        stored_up_q <= stored_q;
        stored_down_q <= stored_down_q - 1'b1;
      end
      fetch_q <= fetch;
    end
  end

  hfps_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk_i  (clk_i),
      .re_i   (fetch && !flush_i),
      .raddr_i(rd_ptr_q),
      .rdata_o(ram_rdata),
      .we_i   (store && !flush_i),
      .waddr_i(wr_ptr_q),
      .wdata_i(push_data_i)
  );

  // head queue
  assign head_push = fetch_q || bypass;
  assign head_data = fetch_q ? ram_rdata : push_data_i;

  hfps_fifo #(
      .T    (entry_t),
      .DEPTH(HeadDepth)
  ) u_head (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (head_push),
      .in_ready_o (head_free),
      .in_data_i  (head_data),
      .out_valid_o(out_valid_o),
      .out_ready_i(pop_i),
      .out_data_o (out_data_o),
      .count_o    (head_count)
  );

  assign empty_o = stored_q == '0 && !fetch_q && head_count == '0;

`ifndef SYNTHESIS
  // verilog_format: off
  a_stored_steps: assert property (@(posedge clk_i) disable iff (!rst_ni)
    stored_up_q == stored_q + 1'b1 && stored_down_q == stored_q - 1'b1);
  a_no_overflow: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !flush_i && store |-> stored_q < CountBits'(DEPTH));
  a_head_room: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !flush_i && head_push |-> head_free);
  a_pop_valid: assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> out_valid_o);
  a_one_source: assert property (@(posedge clk_i) disable iff (!rst_ni) !(fetch_q && bypass));
  // verilog_format: on
`endif

endmodule
