module hfps_regs_axil #(
    parameter  int unsigned ADDR_BITS = 12,
    parameter  int unsigned DATA_BITS = 32,
    localparam int unsigned StrbBits  = DATA_BITS / 8
) (
    input logic clk_i,
    // sampled by disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic live_i,
    input logic enable_i,

    // AXI-Lite slave
    input  logic                 s_awvalid_i,
    output logic                 s_awready_o,
    input  logic [ADDR_BITS-1:0] s_awaddr_i,
    input  logic                 s_wvalid_i,
    output logic                 s_wready_o,
    input  logic [DATA_BITS-1:0] s_wdata_i,
    input  logic [ StrbBits-1:0] s_wstrb_i,
    output logic                 s_bvalid_o,
    input  logic                 s_bready_i,
    output logic [          1:0] s_bresp_o,
    input  logic                 s_arvalid_i,
    output logic                 s_arready_o,
    input  logic [ADDR_BITS-1:0] s_araddr_i,
    output logic                 s_rvalid_o,
    input  logic                 s_rready_i,
    output logic [DATA_BITS-1:0] s_rdata_o,
    output logic [          1:0] s_rresp_o,

    // register side
    output logic                 wr_valid_o,
    output logic [ADDR_BITS-1:0] wr_addr_o,
    output logic [DATA_BITS-1:0] wr_data_o,
    output logic [ StrbBits-1:0] wr_strb_o,
    output logic                 rd_valid_o,
    output logic [ADDR_BITS-1:0] rd_addr_o,
    input  logic [DATA_BITS-1:0] rd_data_i,

    output logic busy_o
);

  localparam logic [1:0] RespOkay = 2'b00;

  logic                 aw_held_q;
  logic                 w_held_q;
  logic                 b_valid_q;
  logic                 ar_held_q;
  logic                 r_valid_q;
  logic [ADDR_BITS-1:0] aw_addr_q;
  logic [DATA_BITS-1:0] w_data_q;
  logic [ StrbBits-1:0] w_strb_q;
  logic [ADDR_BITS-1:0] ar_addr_q;
  logic [DATA_BITS-1:0] r_data_q;
  logic                 open;
  logic                 aw_take;
  logic                 w_take;
  logic                 ar_take;
  logic                 write_now;

  assign open = live_i && enable_i;

  // write channel
  assign s_awready_o = open && !aw_held_q && !b_valid_q;
  assign s_wready_o = open && !w_held_q && !b_valid_q;
  assign aw_take = s_awvalid_i && s_awready_o;
  assign w_take = s_wvalid_i && s_wready_o;
  assign write_now = aw_held_q && w_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_held_q <= 1'b0;
      w_held_q  <= 1'b0;
      b_valid_q <= 1'b0;
    end else begin
      if (aw_take) begin
        aw_held_q <= 1'b1;
      end else if (write_now) begin
        aw_held_q <= 1'b0;
      end

      if (w_take) begin
        w_held_q <= 1'b1;
      end else if (write_now) begin
        w_held_q <= 1'b0;
      end

      if (write_now) begin
        b_valid_q <= 1'b1;
      end else if (s_bready_i) begin
        b_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_take) begin
      aw_addr_q <= s_awaddr_i;
    end
    if (w_take) begin
      w_data_q <= s_wdata_i;
      w_strb_q <= s_wstrb_i;
    end
  end

  assign wr_valid_o = write_now;
  assign wr_addr_o = aw_addr_q;
  assign wr_data_o = w_data_q;
  assign wr_strb_o = w_strb_q;
  assign s_bvalid_o = b_valid_q;
  assign s_bresp_o = RespOkay;

  // read channel
  assign s_arready_o = open && !ar_held_q && !r_valid_q;
  assign ar_take = s_arvalid_i && s_arready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_held_q <= 1'b0;
      r_valid_q <= 1'b0;
    end else begin
      if (ar_take) begin
        ar_held_q <= 1'b1;
      end else if (ar_held_q) begin
        ar_held_q <= 1'b0;
      end

      if (ar_held_q) begin
        r_valid_q <= 1'b1;
      end else if (s_rready_i) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_take) begin
      ar_addr_q <= s_araddr_i;
    end
    if (ar_held_q) begin
      r_data_q <= rd_data_i;
    end
  end

  assign rd_valid_o = ar_held_q;
  assign rd_addr_o = ar_addr_q;
  assign s_rvalid_o = r_valid_q;
  assign s_rdata_o = r_data_q;
  assign s_rresp_o = RespOkay;

  assign busy_o = aw_held_q || w_held_q || b_valid_q || ar_held_q || r_valid_q;

`ifndef SYNTHESIS
  a_no_take_in_reset :
  assert property (@(posedge clk_i) !live_i |-> !s_awready_o && !s_wready_o && !s_arready_o);
  a_b_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s_bvalid_o && !s_bready_i |=> s_bvalid_o);
  a_r_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s_rvalid_o && !s_rready_i |=> s_rvalid_o && $stable(
      s_rdata_o
  ));
  a_write_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid_o |=> !wr_valid_o);
  a_read_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_o |=> !rd_valid_o);
  a_one_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_valid_q |-> !aw_held_q && !w_held_q);
  a_one_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ar_held_q && r_valid_q));
  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {s_awvalid_i, s_wvalid_i, s_arvalid_i, s_bready_i, s_rready_i}
  ));
`endif

endmodule
