module hfps_ram_sp #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned AddrBits = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                clk_i,
    input  logic                ce_i,
    input  logic                we_i,
    input  logic [AddrBits-1:0] addr_i,
    input  logic [   WIDTH-1:0] wdata_i,
    output logic [   WIDTH-1:0] rdata_o
);

  localparam int unsigned Bits = DEPTH * WIDTH;

  // macro choice, by shape
  localparam int unsigned KindFlops = 0;
  localparam int unsigned Kind2048x39 = 1;
  localparam int unsigned Kind256x32 = 2;
  localparam int unsigned Kind128x64 = 3;
  localparam int unsigned Kind64x256 = 4;
  localparam int unsigned Kind256x256 = 5;

  localparam int unsigned Kind =
      (Bits <= 4096) ? KindFlops :
      (WIDTH >= 128 && DEPTH <= 64) ? Kind64x256 :
      (WIDTH >= 128) ? Kind256x256 :
      (DEPTH >= 1024) ? Kind2048x39 :
      (WIDTH > 32) ? Kind128x64 : Kind256x32;

  localparam int unsigned TileDepth =
      (Kind == Kind2048x39) ? 2048 :
      (Kind == Kind128x64) ? 128 :
      (Kind == Kind64x256) ? 64 : 256;
  localparam int unsigned TileWidth =
      (Kind == Kind2048x39) ? 39 :
      (Kind == Kind256x32) ? 32 :
      (Kind == Kind128x64) ? 64 : 256;
  localparam int unsigned TileAddrBits = $clog2(TileDepth);
  localparam int unsigned Rows = (DEPTH + TileDepth - 1) / TileDepth;
  localparam int unsigned Cols = (WIDTH + TileWidth - 1) / TileWidth;
  localparam int unsigned RowBits = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned PadWidth = Cols * TileWidth;

  if (Kind == KindFlops) begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk_i) begin
      if (ce_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (ce_i && !we_i) begin
        rdata_o <= mem_q[addr_i];
      end
    end
  end else begin : g_macro
    logic [Rows-1:0][PadWidth-1:0] tile_rdata;
    logic [PadWidth-1:0] wdata_pad;
    logic [RowBits-1:0] row;
    logic [RowBits-1:0] row_q;
    logic [TileAddrBits-1:0] tile_addr;

    assign wdata_pad = PadWidth'(wdata_i);
    assign tile_addr = TileAddrBits'(addr_i);
    if (Rows > 1) begin : g_row
      assign row = RowBits'(addr_i >> TileAddrBits);
    end else begin : g_one_row
      assign row = '0;
    end

    // last read row selects output
    always_ff @(posedge clk_i) begin
      if (ce_i && !we_i) begin
        row_q <= row;
      end
    end

    assign rdata_o = tile_rdata[row_q][WIDTH-1:0];

    for (genvar r = 0; r < Rows; r++) begin : g_rows
      logic tile_ce;
      assign tile_ce = ce_i && (row == RowBits'(r));
      for (genvar c = 0; c < Cols; c++) begin : g_cols
        logic [TileWidth-1:0] rd;
        logic [TileWidth-1:0] wd;
        assign wd = wdata_pad[c*TileWidth+:TileWidth];
        assign tile_rdata[r][c*TileWidth+:TileWidth] = rd;
        if (Kind == Kind2048x39) begin : g_m
          fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (tile_ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end else if (Kind == Kind256x32) begin : g_m
          fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (tile_ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end else if (Kind == Kind128x64) begin : g_m
          fakeram7_128x64 u_macro (
              .clk    (clk_i),
              .ce_in  (tile_ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end else if (Kind == Kind64x256) begin : g_m
          fakeram7_64x256 u_macro (
              .clk    (clk_i),
              .ce_in  (tile_ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end else begin : g_m
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (tile_ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end
      end
    end
  end

`ifndef SYNTHESIS
  if (DEPTH != (1 << AddrBits)) begin : g_range
    a_addr_range :
    assert property (@(posedge clk_i) ce_i |-> addr_i <= AddrBits'(DEPTH - 1));
  end
  a_ce_known :
  assert property (@(posedge clk_i) !$isunknown(ce_i));
  a_ctrl_known :
  assert property (@(posedge clk_i) ce_i |-> !$isunknown({we_i, addr_i}));
`endif

endmodule
