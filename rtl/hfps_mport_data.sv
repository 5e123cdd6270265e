module hfps_mport_data
  import hfps_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    parameter  cfg_t        CFG           = hfps_pkg::CFG,
    /* verilator lint_on VARHIDDEN */
    parameter  type         wr_dat_t      = hfps_pkg::wr_dat_t,
    localparam int unsigned WrPortBits    = $clog2(WrPorts),
    localparam int unsigned ByteCountBits = $clog2(CFG.data_bits / 8 + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // accepted write addresses
    input  logic                  take_i,
    input  logic [WrPortBits-1:0] take_port_i,
    input  logic [   LenBits-1:0] take_len_i,
    output logic                  take_ready_o,

    // write clients
    input  logic    [WrPorts-1:0] wr_dat_valid_i,
    output logic    [WrPorts-1:0] wr_dat_ready_o,
    input  wr_dat_t [WrPorts-1:0] wr_dat_i,

    // write data
    output logic                       m_wvalid_o,
    input  logic                       m_wready_i,
    output logic [  CFG.data_bits-1:0] m_wdata_o,
    output logic [CFG.data_bits/8-1:0] m_wstrb_o,
    output logic                       m_wlast_o,

    // byte count per port and busy
    output logic [WrPorts-1:0][ByteCountBits-1:0] wr_bytes_o,
    output logic                                  busy_o
);

  localparam int unsigned AxiDataBits = CFG.data_bits;
  localparam int unsigned AxiStrbBits = CFG.data_bits / 8;
  localparam int unsigned OrderDepth = 8;
  localparam int unsigned OrderCountBits = $clog2(OrderDepth + 1);

  typedef struct packed {
    logic [WrPortBits-1:0]  port;
    logic [AxiDataBits-1:0] data;
    logic [AxiStrbBits-1:0] strb;
    logic                   last;
  } wbeat_t;

  typedef struct packed {
    logic [WrPortBits-1:0] port;
    logic [LenBits-1:0]    len;
  } order_t;

  function automatic logic [ByteCountBits-1:0] popcount(logic [AxiStrbBits-1:0] strb);
    logic [ByteCountBits-1:0] count;
    count = '0;
    for (int unsigned b = 0; b < AxiStrbBits; b++) begin
      count = count + ByteCountBits'(strb[b]);
    end
    return count;
  endfunction

  // write data order
  // The head of the order sits in a register of its own with its port decoded, which keeps the
  // queue's read mux off the client select. The queue holds the entries behind the head, and a
  // take goes straight into an empty head, so the order keeps its depth and its timing.
  logic               order_valid;
  order_t             order_head;
  logic [WrPorts-1:0] order_sel;
  logic               order_pop;
  logic               queue_valid;
  logic               queue_ready;
  logic [OrderCountBits-1:0] queue_count;
  logic               queue_push;
  logic               queue_pop;
  order_t             queue_in;
  order_t             queue_head;
  logic               head_open;
  logic               head_valid_q;
  order_t             head_q;
  logic [WrPorts-1:0] head_sel_q;
  order_t             head_next;

  always_comb begin
    queue_in.port = take_port_i;
    queue_in.len  = take_len_i;
  end

  assign head_open  = !head_valid_q || order_pop;
  assign queue_push = take_i && (queue_valid || !head_open);
  assign queue_pop  = queue_valid && head_open;
  assign head_next  = queue_valid ? queue_head : queue_in;

  hfps_fifo #(
      .T    (order_t),
      .DEPTH(OrderDepth)
  ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (queue_push),
      .in_ready_o (queue_ready),
      .in_data_i  (queue_in),
      .out_valid_o(queue_valid),
      .out_ready_i(queue_pop),
      .out_data_o (queue_head),
      .count_o    (queue_count)
  );

  // the head holds one entry of the order, so the queue takes one less
  assign take_ready_o = (queue_count != OrderCountBits'(OrderDepth - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
    end else if (head_open) begin
      head_valid_q <= queue_valid || take_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_open) begin
      head_q <= head_next;
      for (int unsigned p = 0; p < WrPorts; p++) begin
        head_sel_q[p] <= (head_next.port == WrPortBits'(p));
      end
    end
  end

  assign order_valid = head_valid_q;
  assign order_head  = head_q;
  assign order_sel   = head_sel_q;

  // write data
  logic   [LenBits-1:0]                    w_beat_q;
  logic                                    w_last;
  logic                                    w_sel_valid;
  logic                                    w_sel_last;
  logic                                    w_skid_ready;
  logic                                    w_fire;
  wbeat_t                                  w_in;
  wbeat_t                                  w_out;
  logic   [WrPorts-1:0][ByteCountBits-1:0] wr_bytes_q;

  assign w_last = (w_beat_q == order_head.len);

  always_comb begin
    w_sel_valid = 1'b0;
    w_sel_last = 1'b0;
    w_in = '0;
    for (int unsigned p = 0; p < WrPorts; p++) begin
      wr_dat_ready_o[p] = order_valid && order_sel[p] && w_skid_ready;
      if (order_sel[p]) begin
        w_sel_valid = wr_dat_valid_i[p];
        w_sel_last  = wr_dat_i[p].last;
        w_in.data   = wr_dat_i[p].data;
        w_in.strb   = wr_dat_i[p].strb;
      end
    end
    w_in.last = w_last;
    w_in.port = order_head.port;
  end

  assign w_fire = order_valid && w_sel_valid && w_skid_ready;
  assign order_pop = w_fire && w_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_beat_q <= '0;
    end else if (w_fire) begin
      if (w_last) begin
        w_beat_q <= '0;
      end else begin
        w_beat_q <= w_beat_q + 1'b1;
      end
    end
  end

  hfps_mport_skid #(
      .T(wbeat_t)
  ) u_w_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (w_fire),
      .in_ready_o (w_skid_ready),
      .in_data_i  (w_in),
      .out_valid_o(m_wvalid_o),
      .out_ready_i(m_wready_i),
      .out_data_o (w_out)
  );

  assign m_wdata_o = w_out.data;
  assign m_wstrb_o = w_out.strb;
  assign m_wlast_o = w_out.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_bytes_q <= '0;
    end else begin
      for (int unsigned p = 0; p < WrPorts; p++) begin
        if (m_wvalid_o && m_wready_i && (w_out.port == WrPortBits'(p))) begin
          wr_bytes_q[p] <= popcount(w_out.strb);
        end else begin
          wr_bytes_q[p] <= '0;
        end
      end
    end
  end

  assign wr_bytes_o = wr_bytes_q;
  assign busy_o = (wr_bytes_q != '0) || order_valid;

`ifndef SYNTHESIS
  // verilog_format: off
  // reset sampled at clock
  /* verilator lint_off SYNCASYNCNET */

  // data follow addresses
  a_w_client_last :
  assert property (@(posedge clk_i) disable iff (!$sampled(rst_ni))
    w_fire |-> (w_sel_last == w_last));
  a_w_order_port :
  assert property (@(posedge clk_i) disable iff (!$sampled(rst_ni))
    order_valid |-> (int'(order_head.port) < WrPorts));
  a_w_order_sel :
  assert property (@(posedge clk_i) disable iff (!$sampled(rst_ni))
    order_valid |-> order_sel == WrPorts'(1) << order_head.port);
  a_w_order_behind :
  assert property (@(posedge clk_i) disable iff (!$sampled(rst_ni)) queue_valid |-> order_valid);
  a_w_order_room :
  assert property (@(posedge clk_i) disable iff (!$sampled(rst_ni)) queue_push |-> queue_ready);

  /* verilator lint_on SYNCASYNCNET */
  // verilog_format: on
`endif

endmodule
