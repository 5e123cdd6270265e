module hfps_build_tables
  import hfps_pkg::*;
#(
    parameter int unsigned BANKS = 2,
    parameter int unsigned CUBE_BITS = 17,
    parameter int unsigned PTR_BITS = 13,
    parameter int unsigned PAGE_BITS = 14,
    parameter type ptab_entry_t = hfps_pkg::ptab_entry_t,
    parameter type dbg_req_t = hfps_pkg::dbg_req_t,
    localparam int unsigned WordBits = CUBE_BITS - BlockBits,
    localparam int unsigned BankW = (BANKS > 1) ? $clog2(BANKS) : 1
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic clear_i,
    output logic clear_busy_o,
    input  logic run_i,
    output logic busy_o,
    input  logic [BankW-1:0] bld_bank_i,
    input  logic [BankW-1:0] smp_bank_i,

    // build side ports
    input  logic                         bld_occ_re_i,
    input  logic        [  WordBits-1:0] bld_occ_raddr_i,
    output logic        [BlockCubes-1:0] bld_occ_rdata_o,
    input  logic                         bld_occ_we_i,
    input  logic        [  WordBits-1:0] bld_occ_waddr_i,
    input  logic        [BlockCubes-1:0] bld_occ_wdata_i,
    input  logic                         bld_ptr_ce_i,
    input  logic                         bld_ptr_we_i,
    input  logic        [ CUBE_BITS-1:0] bld_ptr_addr_i,
    input  logic        [  PTR_BITS-1:0] bld_ptr_wdata_i,
    output logic        [  PTR_BITS-1:0] bld_ptr_rdata_o,
    input  logic                         bld_ptab_re_i,
    input  logic        [  PTR_BITS-1:0] bld_ptab_raddr_i,
    output ptab_entry_t                  bld_ptab_rdata_o,
    input  logic                         bld_ptab_we_i,
    input  logic        [  PTR_BITS-1:0] bld_ptab_waddr_i,
    input  ptab_entry_t                  bld_ptab_wdata_i,
    input  logic                         bld_next_we_i,
    input  logic        [ PAGE_BITS-1:0] bld_next_addr_i,
    input  logic        [ PAGE_BITS-1:0] bld_next_wdata_i,
    input  logic                         bld_box_we_i,
    input  logic        [ PAGE_BITS-1:0] bld_box_addr_i,
    input  box_t                         bld_box_wdata_i,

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
  typedef logic [BankW-1:0] sel_t;

  logic                          clear_q;
  logic        [   WordBits-1:0] clear_addr_q;
  sel_t                          bld_bank_q;
  sel_t                          smp_bank_q;
  sel_t                          rd_bank_q;
  logic                          build_hold;
  logic                          shared;

  // build side
  logic                          b_occ_re;
  logic                          b_occ_we;
  logic        [   WordBits-1:0] b_occ_waddr;
  logic        [ BlockCubes-1:0] b_occ_wdata;
  logic                          b_ptr_ce;
  logic                          b_ptr_we;
  logic                          b_ptab_re;
  logic                          b_ptab_we;
  logic                          b_next_we;
  logic                          b_box_we;

  // cube and debug side
  logic                          r_occ_re;
  logic        [   WordBits-1:0] r_occ_raddr;
  logic                          r_ptr_ce;
  code_t                         r_ptr_addr;
  logic                          r_ptab_re;
  logic        [   PTR_BITS-1:0] r_ptab_raddr;
  logic                          r_next_ce;
  logic        [  PAGE_BITS-1:0] r_next_addr;
  logic                          r_box_ce;
  logic        [  PAGE_BITS-1:0] r_box_addr;

  // per bank
  logic        [ BlockCubes-1:0] occ_rdata    [BANKS];
  logic        [   PTR_BITS-1:0] ptr_rdata    [BANKS];
  ptab_entry_t                   ptab_rdata   [BANKS];
  logic        [  PAGE_BITS-1:0] next_rdata   [BANKS];
  box_t                          box_rdata    [BANKS];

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

  // bank selects
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bld_bank_q <= '0;
      smp_bank_q <= '0;
      rd_bank_q  <= '0;
    end else begin
      bld_bank_q <= bld_bank_i;
      smp_bank_q <= smp_bank_i;
      rd_bank_q  <= smp_bank_q;
    end
  end

  // bitmap clear of the build bank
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
  assign build_hold = run_i || clear_q;
  assign shared = !build_hold || (smp_bank_q != bld_bank_q);
  assign dbg_issue = dbg_pending_q && shared && !dbg_read_q
                     && !(dbg_table_q == DbgOccBitmap && occ_re_i)
                     && !(dbg_table_q == DbgOccPointer && ptr_re_i)
                     && !(dbg_table_q == DbgPageTable && ptab_re_i)
                     && !(dbg_table_q == DbgNextPage && next_re_i)
                     && !(dbg_table_q == DbgPageBox && box_re_i);

  // build side controls
  always_comb begin
    b_occ_re    = run_i && bld_occ_re_i;
    b_occ_we    = run_i && bld_occ_we_i;
    b_occ_waddr = bld_occ_waddr_i;
    b_occ_wdata = bld_occ_wdata_i;
    if (clear_q) begin
      b_occ_we    = 1'b1;
      b_occ_waddr = clear_addr_q;
      b_occ_wdata = '0;
    end
    b_ptr_ce  = run_i && bld_ptr_ce_i;
    b_ptr_we  = run_i && bld_ptr_we_i;
    b_ptab_re = run_i && bld_ptab_re_i;
    b_ptab_we = run_i && bld_ptab_we_i;
    b_next_we = run_i && bld_next_we_i;
    b_box_we  = run_i && bld_box_we_i;
  end

  // cube and debug side controls
  always_comb begin
    r_occ_re    = 1'b0;
    r_occ_raddr = occ_addr_i;
    if (shared && occ_re_i) begin
      r_occ_re = 1'b1;
    end else if (dbg_issue && dbg_table_q == DbgOccBitmap) begin
      r_occ_re    = 1'b1;
      r_occ_raddr = dbg_addr_q[WordBits-1:0];
    end
  end

  always_comb begin
    r_ptr_ce   = 1'b0;
    r_ptr_addr = ptr_addr_i;
    if (shared && ptr_re_i) begin
      r_ptr_ce = 1'b1;
    end else if (dbg_issue && dbg_table_q == DbgOccPointer) begin
      r_ptr_ce   = 1'b1;
      r_ptr_addr = dbg_addr_q;
    end
  end

  always_comb begin
    r_ptab_re    = 1'b0;
    r_ptab_raddr = ptab_addr_i;
    if (shared && ptab_re_i) begin
      r_ptab_re = 1'b1;
    end else if (dbg_issue && dbg_table_q == DbgPageTable) begin
      r_ptab_re    = 1'b1;
      r_ptab_raddr = dbg_addr_q[PTR_BITS-1:0];
    end
  end

  always_comb begin
    r_next_ce   = 1'b0;
    r_next_addr = next_addr_i;
    if (shared && next_re_i) begin
      r_next_ce = 1'b1;
    end else if (dbg_issue && dbg_table_q == DbgNextPage) begin
      r_next_ce   = 1'b1;
      r_next_addr = dbg_addr_q[PAGE_BITS-1:0];
    end
  end

  always_comb begin
    r_box_ce   = 1'b0;
    r_box_addr = box_addr_i;
    if (shared && box_re_i) begin
      r_box_ce = 1'b1;
    end else if (dbg_issue && dbg_table_q == DbgPageBox) begin
      r_box_ce   = 1'b1;
      r_box_addr = dbg_addr_q[PAGE_BITS-1:0];
    end
  end

  // table banks, each taken by the build side or by the cube and debug side
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic build_here;
    logic read_here;

    assign build_here = build_hold && (bld_bank_q == sel_t'(b));
    assign read_here  = shared && (smp_bank_q == sel_t'(b));

    hfps_ram_1r1w #(
        .DEPTH(Words),
        .WIDTH(64)
    ) u_occ (
        .clk_i  (clk_i),
        .re_i   (build_here ? b_occ_re : read_here && r_occ_re),
        .raddr_i(build_here ? bld_occ_raddr_i : r_occ_raddr),
        .rdata_o(occ_rdata[b]),
        .we_i   (build_here && b_occ_we),
        .waddr_i(b_occ_waddr),
        .wdata_i(b_occ_wdata)
    );

    hfps_ram_sp #(
        .DEPTH(Cubes),
        .WIDTH(PTR_BITS)
    ) u_ptr (
        .clk_i  (clk_i),
        .ce_i   (build_here ? b_ptr_ce : read_here && r_ptr_ce),
        .we_i   (build_here && b_ptr_we),
        .addr_i (build_here ? bld_ptr_addr_i : r_ptr_addr),
        .wdata_i(bld_ptr_wdata_i),
        .rdata_o(ptr_rdata[b])
    );

    hfps_ram_1r1w #(
        .DEPTH(CubeLimit),
        .WIDTH(EntryBits)
    ) u_ptab (
        .clk_i  (clk_i),
        .re_i   (build_here ? b_ptab_re : read_here && r_ptab_re),
        .raddr_i(build_here ? bld_ptab_raddr_i : r_ptab_raddr),
        .rdata_o(ptab_rdata[b]),
        .we_i   (build_here && b_ptab_we),
        .waddr_i(bld_ptab_waddr_i),
        .wdata_i(bld_ptab_wdata_i)
    );

    hfps_ram_sp #(
        .DEPTH(PageLimit),
        .WIDTH(PAGE_BITS)
    ) u_next (
        .clk_i  (clk_i),
        .ce_i   (build_here ? b_next_we : read_here && r_next_ce),
        .we_i   (build_here && b_next_we),
        .addr_i (build_here ? bld_next_addr_i : r_next_addr),
        .wdata_i(bld_next_wdata_i),
        .rdata_o(next_rdata[b])
    );

    hfps_ram_sp #(
        .DEPTH(PageLimit),
        .WIDTH(BoxW)
    ) u_box (
        .clk_i  (clk_i),
        .ce_i   (build_here ? b_box_we : read_here && r_box_ce),
        .we_i   (build_here && b_box_we),
        .addr_i (build_here ? bld_box_addr_i : r_box_addr),
        .wdata_i(bld_box_wdata_i),
        .rdata_o(box_rdata[b])
    );
  end

  // read data by bank
  assign bld_occ_rdata_o  = occ_rdata[bld_bank_q];
  assign bld_ptr_rdata_o  = ptr_rdata[bld_bank_q];
  assign bld_ptab_rdata_o = ptab_rdata[bld_bank_q];

  assign occ_rdata_o  = occ_rdata[rd_bank_q];
  assign ptr_rdata_o  = ptr_rdata[rd_bank_q];
  assign ptab_rdata_o = ptab_rdata[rd_bank_q];
  assign next_rdata_o = next_rdata[rd_bank_q];
  assign box_rdata_o  = box_rdata[rd_bank_q];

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
          DbgOccBitmap:  dbg_rsp_q <= DbgDataBits'(occ_rdata_o);
          DbgOccPointer: dbg_rsp_q <= DbgDataBits'(ptr_rdata_o);
          DbgPageTable:  dbg_rsp_q <= DbgDataBits'(ptab_rdata_o);
          DbgNextPage:   dbg_rsp_q <= DbgDataBits'(next_rdata_o);
          default:       dbg_rsp_q <= DbgDataBits'(box_rdata_o);
        endcase
      end
    end
  end

  assign dbg_rsp_valid_o = dbg_rsp_valid_q;
  assign dbg_rsp_o = dbg_rsp_q;
  // a new select must reach its register before the next read, so a change keeps the clock running
  assign busy_o = clear_q || dbg_in_valid_q || dbg_pending_q || dbg_read_q || dbg_rsp_valid_q
               || (bld_bank_i != bld_bank_q) || (smp_bank_i != smp_bank_q);

`ifndef SYNTHESIS
  // reset sampled by disable iff
  /* verilator lint_off SYNCASYNCNET */
  a_cube_reads_free_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !shared |-> !occ_re_i && !ptr_re_i && !ptab_re_i && !next_re_i && !box_re_i);
  a_cube_bank_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    occ_re_i || ptr_re_i || ptab_re_i || next_re_i || box_re_i |-> smp_bank_i == smp_bank_q);
  a_dbg_one_at_a_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dbg_in_valid_q && dbg_mine |-> !dbg_pending_q && !dbg_read_q);
  a_clear_not_running :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_q |-> !run_i);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
