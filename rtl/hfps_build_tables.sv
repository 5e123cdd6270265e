module hfps_build_tables
  import hfps_pkg::*;
#(
    parameter int unsigned CUBE_BITS = 17,
    parameter int unsigned PTR_BITS = 13,
    parameter int unsigned PAGE_BITS = 14,
    parameter type ptab_entry_t = hfps_pkg::ptab_entry_t,
    parameter type dbg_req_t = hfps_pkg::dbg_req_t,
    localparam int unsigned WordBits = CUBE_BITS - BlockBits
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic clear_i,
    output logic clear_busy_o,
    input  logic run_i,
    output logic busy_o,

    // build side ports
    input logic                         bld_occ_re_i,
    input logic        [  WordBits-1:0] bld_occ_raddr_i,
    input logic                         bld_occ_we_i,
    input logic        [  WordBits-1:0] bld_occ_waddr_i,
    input logic        [BlockCubes-1:0] bld_occ_wdata_i,
    input logic                         bld_ptr_ce_i,
    input logic                         bld_ptr_we_i,
    input logic        [ CUBE_BITS-1:0] bld_ptr_addr_i,
    input logic        [  PTR_BITS-1:0] bld_ptr_wdata_i,
    input logic                         bld_ptab_re_i,
    input logic        [  PTR_BITS-1:0] bld_ptab_raddr_i,
    input logic                         bld_ptab_we_i,
    input logic        [  PTR_BITS-1:0] bld_ptab_waddr_i,
    input ptab_entry_t                  bld_ptab_wdata_i,
    input logic                         bld_next_we_i,
    input logic        [ PAGE_BITS-1:0] bld_next_addr_i,
    input logic        [ PAGE_BITS-1:0] bld_next_wdata_i,
    input logic                         bld_box_we_i,
    input logic        [ PAGE_BITS-1:0] bld_box_addr_i,
    input box_t                         bld_box_wdata_i,

    // cube enumeration side
    input  logic                         occ_re_i,
    input  logic        [  WordBits-1:0] occ_addr_i,
    output logic        [BlockCubes-1:0] occ_rdata_o,
    input  logic                         ptr_re_i,
    input  logic        [ CUBE_BITS-1:0] ptr_addr_i,
    output logic        [  PTR_BITS-1:0] ptr_rdata_o,
    input  logic                         ptab_re_i,
    input  logic        [  PTR_BITS-1:0] ptab_addr_i,
    output ptab_entry_t                  ptab_rdata_o,
    input  logic                         next_re_i,
    input  logic        [ PAGE_BITS-1:0] next_addr_i,
    output logic        [ PAGE_BITS-1:0] next_rdata_o,
    input  logic                         box_re_i,
    input  logic        [ PAGE_BITS-1:0] box_addr_i,
    output box_t                         box_rdata_o,

    // debug window
    input  logic                       dbg_req_valid_i,
    input  dbg_req_t                   dbg_req_i,
    output logic                       dbg_rsp_valid_o,
    output logic     [DbgDataBits-1:0] dbg_rsp_o
);

  localparam int unsigned Words = 1 << WordBits;
  localparam int unsigned Cubes = 1 << CUBE_BITS;
  localparam int unsigned CubeLimit = 1 << PTR_BITS;
  localparam int unsigned PageLimit = 1 << PAGE_BITS;
  localparam int unsigned EntryBits = $bits(ptab_entry_t);
  localparam int unsigned BoxW = $bits(box_t);

  typedef logic [CUBE_BITS-1:0] code_t;

  logic                          clear_q;
  logic        [   WordBits-1:0] clear_addr_q;
  logic                          shared;

  logic                          occ_re;
  logic        [   WordBits-1:0] occ_raddr;
  logic        [ BlockCubes-1:0] occ_rdata;
  logic                          occ_we;
  logic        [   WordBits-1:0] occ_waddr;
  logic        [ BlockCubes-1:0] occ_wdata;
  logic                          ptr_ce;
  logic                          ptr_we;
  code_t                         ptr_addr;
  logic        [   PTR_BITS-1:0] ptr_rdata;
  logic                          ptab_re;
  logic        [   PTR_BITS-1:0] ptab_raddr;
  ptab_entry_t                   ptab_rdata;
  logic                          next_ce;
  logic                          next_we;
  logic        [  PAGE_BITS-1:0] next_addr;
  logic        [  PAGE_BITS-1:0] next_rdata;
  logic                          box_ce;
  logic                          box_we;
  logic        [  PAGE_BITS-1:0] box_addr;
  box_t                          box_rdata;

  logic                          dbg_mine;
  logic                          dbg_in_valid_q;
  dbg_req_t                      dbg_in_q;
  logic                          dbg_pending_q;
  dbg_table_e                    dbg_table_q;
  code_t                         dbg_addr_q;
  logic                          dbg_issue;
  logic                          dbg_read_q;
  dbg_table_e                    dbg_read_table_q;
  logic                          dbg_rsp_valid_q;
  logic        [DbgDataBits-1:0] dbg_rsp_q;

  // bitmap clear
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q      <= 1'b0;
      clear_addr_q <= '0;
    end else if (clear_i) begin
      clear_q      <= 1'b1;
      clear_addr_q <= '0;
    end else if (clear_q) begin
      clear_addr_q <= clear_addr_q + 1'b1;
      if (clear_addr_q == WordBits'(Words - 1)) begin
        clear_q <= 1'b0;
      end
    end
  end

  assign clear_busy_o = clear_q;

  // port ownership
  assign shared = !run_i && !clear_q;
  assign dbg_issue = dbg_pending_q && shared && !dbg_read_q
                     && !(dbg_table_q == DbgOccBitmap && occ_re_i)
                     && !(dbg_table_q == DbgOccPointer && ptr_re_i)
                     && !(dbg_table_q == DbgPageTable && ptab_re_i)
                     && !(dbg_table_q == DbgNextPage && next_re_i)
                     && !(dbg_table_q == DbgPageBox && box_re_i);

  always_comb begin
    occ_re    = 1'b0;
    occ_raddr = bld_occ_raddr_i;
    if (run_i) begin
      occ_re = bld_occ_re_i;
    end else if (shared && occ_re_i) begin
      occ_re    = 1'b1;
      occ_raddr = occ_addr_i;
    end else if (dbg_issue && dbg_table_q == DbgOccBitmap) begin
      occ_re    = 1'b1;
      occ_raddr = dbg_addr_q[WordBits-1:0];
    end
  end

  always_comb begin
    occ_we    = 1'b0;
    occ_waddr = bld_occ_waddr_i;
    occ_wdata = bld_occ_wdata_i;
    if (clear_q) begin
      occ_we    = 1'b1;
      occ_waddr = clear_addr_q;
      occ_wdata = '0;
    end else if (run_i) begin
      occ_we = bld_occ_we_i;
    end
  end

  always_comb begin
    ptr_ce   = 1'b0;
    ptr_we   = 1'b0;
    ptr_addr = bld_ptr_addr_i;
    if (run_i) begin
      ptr_ce = bld_ptr_ce_i;
      ptr_we = bld_ptr_we_i;
    end else if (shared && ptr_re_i) begin
      ptr_ce   = 1'b1;
      ptr_addr = ptr_addr_i;
    end else if (dbg_issue && dbg_table_q == DbgOccPointer) begin
      ptr_ce   = 1'b1;
      ptr_addr = dbg_addr_q;
    end
  end

  always_comb begin
    ptab_re    = 1'b0;
    ptab_raddr = bld_ptab_raddr_i;
    if (run_i) begin
      ptab_re = bld_ptab_re_i;
    end else if (shared && ptab_re_i) begin
      ptab_re    = 1'b1;
      ptab_raddr = ptab_addr_i;
    end else if (dbg_issue && dbg_table_q == DbgPageTable) begin
      ptab_re    = 1'b1;
      ptab_raddr = dbg_addr_q[PTR_BITS-1:0];
    end
  end

  always_comb begin
    next_ce   = 1'b0;
    next_we   = 1'b0;
    next_addr = bld_next_addr_i;
    if (run_i) begin
      next_ce = bld_next_we_i;
      next_we = bld_next_we_i;
    end else if (shared && next_re_i) begin
      next_ce   = 1'b1;
      next_addr = next_addr_i;
    end else if (dbg_issue && dbg_table_q == DbgNextPage) begin
      next_ce   = 1'b1;
      next_addr = dbg_addr_q[PAGE_BITS-1:0];
    end
  end

  always_comb begin
    box_ce   = 1'b0;
    box_we   = 1'b0;
    box_addr = bld_box_addr_i;
    if (run_i) begin
      box_ce = bld_box_we_i;
      box_we = bld_box_we_i;
    end else if (shared && box_re_i) begin
      box_ce   = 1'b1;
      box_addr = box_addr_i;
    end else if (dbg_issue && dbg_table_q == DbgPageBox) begin
      box_ce   = 1'b1;
      box_addr = dbg_addr_q[PAGE_BITS-1:0];
    end
  end

  hfps_ram_1r1w #(
      .DEPTH(Words),
      .WIDTH(64)
  ) u_occ (
      .clk_i  (clk_i),
      .re_i   (occ_re),
      .raddr_i(occ_raddr),
      .rdata_o(occ_rdata),
      .we_i   (occ_we),
      .waddr_i(occ_waddr),
      .wdata_i(occ_wdata)
  );

  hfps_ram_sp #(
      .DEPTH(Cubes),
      .WIDTH(PTR_BITS)
  ) u_ptr (
      .clk_i  (clk_i),
      .ce_i   (ptr_ce),
      .we_i   (ptr_we),
      .addr_i (ptr_addr),
      .wdata_i(bld_ptr_wdata_i),
      .rdata_o(ptr_rdata)
  );

  hfps_ram_1r1w #(
      .DEPTH(CubeLimit),
      .WIDTH(EntryBits)
  ) u_ptab (
      .clk_i  (clk_i),
      .re_i   (ptab_re),
      .raddr_i(ptab_raddr),
      .rdata_o(ptab_rdata),
      .we_i   (run_i && bld_ptab_we_i),
      .waddr_i(bld_ptab_waddr_i),
      .wdata_i(bld_ptab_wdata_i)
  );

  hfps_ram_sp #(
      .DEPTH(PageLimit),
      .WIDTH(PAGE_BITS)
  ) u_next (
      .clk_i  (clk_i),
      .ce_i   (next_ce),
      .we_i   (next_we),
      .addr_i (next_addr),
      .wdata_i(bld_next_wdata_i),
      .rdata_o(next_rdata)
  );

  hfps_ram_sp #(
      .DEPTH(PageLimit),
      .WIDTH(BoxW)
  ) u_box (
      .clk_i  (clk_i),
      .ce_i   (box_ce),
      .we_i   (box_we),
      .addr_i (box_addr),
      .wdata_i(bld_box_wdata_i),
      .rdata_o(box_rdata)
  );

  assign occ_rdata_o  = occ_rdata;
  assign ptr_rdata_o  = ptr_rdata;
  assign ptab_rdata_o = ptab_rdata;
  assign next_rdata_o = next_rdata;
  assign box_rdata_o  = box_rdata;

  // the request is registered as it arrives, because in a unit laid out
  // alone the hold buffers on its input pins take most of the cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dbg_in_valid_q <= 1'b0;
      dbg_in_q       <= '0;
    end else begin
      dbg_in_valid_q <= dbg_req_valid_i;
      dbg_in_q       <= dbg_req_i;
    end
  end

  // debug reads
  assign dbg_mine = dbg_in_q.table_sel inside {DbgOccBitmap, DbgOccPointer, DbgPageTable,
                                               DbgNextPage, DbgPageBox};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dbg_pending_q    <= 1'b0;
      dbg_table_q      <= DbgOccBitmap;
      dbg_addr_q       <= '0;
      dbg_read_q       <= 1'b0;
      dbg_read_table_q <= DbgOccBitmap;
      dbg_rsp_valid_q  <= 1'b0;
      dbg_rsp_q        <= '0;
    end else begin
      if (dbg_in_valid_q && dbg_mine) begin
        dbg_pending_q <= 1'b1;
        dbg_table_q   <= dbg_in_q.table_sel;
        dbg_addr_q    <= code_t'(dbg_in_q.addr);
      end else if (dbg_issue) begin
        dbg_pending_q <= 1'b0;
      end
      dbg_read_q <= dbg_issue;
      if (dbg_issue) begin
        dbg_read_table_q <= dbg_table_q;
      end
      dbg_rsp_valid_q <= dbg_read_q;
      if (dbg_read_q) begin
        case (dbg_read_table_q)
          DbgOccBitmap:  dbg_rsp_q <= DbgDataBits'(occ_rdata);
          DbgOccPointer: dbg_rsp_q <= DbgDataBits'(ptr_rdata);
          DbgPageTable:  dbg_rsp_q <= DbgDataBits'(ptab_rdata);
          DbgNextPage:   dbg_rsp_q <= DbgDataBits'(next_rdata);
          default:       dbg_rsp_q <= DbgDataBits'(box_rdata);
        endcase
      end
    end
  end

  assign dbg_rsp_valid_o = dbg_rsp_valid_q;
  assign dbg_rsp_o = dbg_rsp_q;
  assign busy_o = clear_q || dbg_in_valid_q || dbg_pending_q || dbg_read_q || dbg_rsp_valid_q;

`ifndef SYNTHESIS
  // reset sampled by disable iff
  /* verilator lint_off SYNCASYNCNET */
  a_cube_reads_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    run_i || clear_q |-> !occ_re_i && !ptr_re_i && !ptab_re_i && !next_re_i && !box_re_i);
  a_dbg_one_at_a_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dbg_in_valid_q && dbg_mine |-> !dbg_pending_q && !dbg_read_q);
  a_clear_not_running :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_q |-> !run_i);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
