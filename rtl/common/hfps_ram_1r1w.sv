module hfps_ram_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64,
    localparam int unsigned AddrBits = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                clk_i,
    input  logic                re_i,
    input  logic [AddrBits-1:0] raddr_i,
    output logic [   WIDTH-1:0] rdata_o,
    input  logic                we_i,
    input  logic [AddrBits-1:0] waddr_i,
    input  logic [   WIDTH-1:0] wdata_i
);

  localparam int unsigned Bits = DEPTH * WIDTH;
  localparam bit UseFlops = Bits <= 4096;
  localparam int unsigned TileDepth = (DEPTH <= 64) ? 64 : 128;
  localparam int unsigned TileWidth = 64;
  localparam int unsigned TileAddrBits = $clog2(TileDepth);
  localparam int unsigned Rows = (DEPTH + TileDepth - 1) / TileDepth;
  localparam int unsigned Cols = (WIDTH + TileWidth - 1) / TileWidth;
  localparam int unsigned RowBits = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned PadWidth = Cols * TileWidth;

  if (UseFlops) begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    // a read of the address being written returns the old word, and an address past
    // DEPTH reads word 0, so that a single word is read without its address
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_o <= (int'(raddr_i) < DEPTH) ? mem_q[raddr_i] : mem_q[0];
      end
    end
  end else begin : g_macro
    logic [Rows-1:0][PadWidth-1:0] tile_rdata;
    logic [PadWidth-1:0] wdata_pad;
    logic [RowBits-1:0] rrow;
    logic [RowBits-1:0] wrow;
    logic [RowBits-1:0] rrow_q;

    assign wdata_pad = PadWidth'(wdata_i);
    if (Rows > 1) begin : g_row
      assign rrow = RowBits'(raddr_i >> TileAddrBits);
      assign wrow = RowBits'(waddr_i >> TileAddrBits);
    end else begin : g_one_row
      assign rrow = '0;
      assign wrow = '0;
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rrow_q <= rrow;
      end
    end

    // a single row is read without its row register
    assign rdata_o = (int'(rrow_q) < Rows) ? tile_rdata[rrow_q][WIDTH-1:0]
                                           : tile_rdata[0][WIDTH-1:0];

    for (genvar r = 0; r < Rows; r++) begin : g_rows
      for (genvar c = 0; c < Cols; c++) begin : g_cols
        logic [TileWidth-1:0] rd;
        assign tile_rdata[r][c*TileWidth+:TileWidth] = rd;
        if (TileDepth == 64) begin : g_m
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (re_i && rrow == RowBits'(r)),
              .raddr_in (TileAddrBits'(raddr_i)),
              .rdata_out(rd),
              .wen_in   (we_i && wrow == RowBits'(r)),
              .waddr_in (TileAddrBits'(waddr_i)),
              .wdata_in (wdata_pad[c*TileWidth+:TileWidth]),
              .wmask_in ('1)
          );
        end else begin : g_m
          fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (re_i && rrow == RowBits'(r)),
              .raddr_in (TileAddrBits'(raddr_i)),
              .rdata_out(rd),
              .wen_in   (we_i && wrow == RowBits'(r)),
              .waddr_in (TileAddrBits'(waddr_i)),
              .wdata_in (wdata_pad[c*TileWidth+:TileWidth]),
              .wmask_in ('1)
          );
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_ctrl_known :
  assert property (@(posedge clk_i) !$isunknown({re_i, we_i}));
  a_raddr_known :
  assert property (@(posedge clk_i) re_i |-> !$isunknown(raddr_i));
  a_waddr_known :
  assert property (@(posedge clk_i) we_i |-> !$isunknown(waddr_i));
  a_raddr_range :
  assert property (@(posedge clk_i) re_i |-> int'(raddr_i) < DEPTH);
  a_waddr_range :
  assert property (@(posedge clk_i) we_i |-> int'(waddr_i) < DEPTH);
`endif

endmodule
