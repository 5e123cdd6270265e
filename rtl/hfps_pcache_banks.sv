module hfps_pcache_banks
  import hfps_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    // shadows the package default
    parameter  cfg_t        CFG        = hfps_pkg::CFG,
    /* verilator lint_on VARHIDDEN */
    localparam int unsigned LineIdBits = $clog2(CFG.cache_lines),
    localparam int unsigned RecordBits = 8 * PageDistBytes
) (
    input logic clk_i,

    // fill beats
    input logic                  fill_we_i,
    input logic [LineIdBits-1:0] fill_line_i,
    input logic                  fill_dist_i,
    input logic [           1:0] fill_beat_i,
    input logic [  DataBits-1:0] fill_data_i,

    // distance records written by rets
    input logic                   ret_we_i,
    input logic  [LineIdBits-1:0] ret_line_i,
    input dist_t [     Lanes-1:0] ret_dval_i,

    // line reads
    input  logic                    read_i,
    input  logic   [LineIdBits-1:0] read_line_i,
    input  logic                    copy_i,
    input  logic   [LineIdBits-1:0] copy_line_i,
    output point_t [     Lanes-1:0] slot_o,
    output dist_t  [     Lanes-1:0] dval_o,
    output logic   [RecordBits-1:0] record_o
);

  localparam int unsigned Lines = CFG.cache_lines;
  localparam int unsigned CoordBeats = PageCoordBytes / (DataBits / 8);
  localparam int unsigned DistBeats = PageDistBytes / (DataBits / 8);
  localparam int unsigned SlotsPerBeat = Lanes / CoordBeats;
  localparam int unsigned DistsPerBeat = Lanes / DistBeats;

  logic [CoordBeats-1:0][DataBits-1:0] coord_rdata;
  logic [ DistBeats-1:0][DataBits-1:0] dist_rdata;
  logic [LineIdBits-1:0]               raddr;

  // every bank takes the copy's address, so that one select drives all read address pins. A copy
  // never reads the coordinate banks, which ignore the address then.
  assign raddr = copy_i ? copy_line_i : read_line_i;

  // coordinate record
  for (genvar b = 0; b < CoordBeats; b++) begin : g_coord_bank
    hfps_ram_1r1w #(
        .DEPTH(Lines),
        .WIDTH(DataBits)
    ) u_bank (
        .clk_i  (clk_i),
        .re_i   (read_i),
        .raddr_i(raddr),
        .rdata_o(coord_rdata[b]),
        .we_i   (fill_we_i && !fill_dist_i && fill_beat_i == 2'(b)),
        .waddr_i(fill_line_i),
        .wdata_i(fill_data_i)
    );
  end

  // distance record
  for (genvar b = 0; b < DistBeats; b++) begin : g_dist_bank
    logic                  fill_here;
    logic                  dist_we;
    logic [LineIdBits-1:0] dist_waddr;
    logic [  DataBits-1:0] dist_wdata;

    assign fill_here  = fill_we_i && fill_dist_i && fill_beat_i == 2'(b);
    assign dist_we    = fill_here || ret_we_i;
    assign dist_waddr = fill_here ? fill_line_i : ret_line_i;
    assign dist_wdata = fill_here ? fill_data_i : ret_dval_i[b*DistsPerBeat+:DistsPerBeat];

    hfps_ram_1r1w #(
        .DEPTH(Lines),
        .WIDTH(DataBits)
    ) u_bank (
        .clk_i  (clk_i),
        .re_i   (copy_i || read_i),
        .raddr_i(raddr),
        .rdata_o(dist_rdata[b]),
        .we_i   (dist_we),
        .waddr_i(dist_waddr),
        .wdata_i(dist_wdata)
    );
  end

  // slot i is the 64-bit word at offset 8i, and its D the 32-bit word at offset 4i
  always_comb begin
    for (int i = 0; i < Lanes; i++) begin
      slot_o[i] = coord_rdata[i/SlotsPerBeat][(i%SlotsPerBeat)*SlotBits+:$bits(point_t)];
      dval_o[i] = dist_rdata[i/DistsPerBeat][(i%DistsPerBeat)*DistBits+:DistBits];
    end
  end

  assign record_o = dist_rdata;

`ifndef SYNTHESIS
  a_one_writer :
  assert property (@(posedge clk_i) !(ret_we_i && fill_we_i && fill_dist_i));
  a_one_reader :
  assert property (@(posedge clk_i) !(copy_i && read_i));
`endif

endmodule
