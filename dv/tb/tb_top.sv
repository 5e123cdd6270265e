/* verilator coverage_off */
module tb_top;
  import tb_pkg::*;

  localparam int ID_BITS = hfps_pkg::CFG.id_bits;
  localparam int ADDR_BITS = hfps_pkg::CFG.addr_bits;
  localparam int DATA_BITS = hfps_pkg::CFG.data_bits;

  // memory map of the testbench
  localparam longint unsigned DRING_DEFAULT = 40'h00_0010_0000;
  localparam longint unsigned CRING_DEFAULT = 40'h00_0018_0000;
  localparam longint unsigned DESC_COPY = 40'h00_0020_0000;
  localparam longint unsigned JOB_BASE = 40'h10_0000_0000;
  localparam longint unsigned JOB_STRIDE = 40'h01_0000_0000;
  localparam longint unsigned PAGE_COORD_OFFSET = 40'h0400_0000;
  localparam longint unsigned PAGE_DIST_OFFSET = 40'h0800_0000;
  localparam longint unsigned SAMPLE_OFFSET = 40'h0C00_0000;
  localparam longint unsigned COORD_OFFSET = 40'h0D00_0000;
  localparam longint unsigned GROUP_OFFSET = 40'h0E00_0000;
  localparam int unsigned POISON = 32'hDEAD_BEEF;

  // clocks and reset
  logic clk = 0;
  logic clock_run;
  logic clk_dut;
  logic rst_n = 1;
  logic test_en = 0;

  always #5 clk = ~clk;
  assign clk_dut = clk & clock_run;

  // register slave
  logic s_axil_awvalid, s_axil_awready;
  logic [11:0] s_axil_awaddr;
  logic [2:0] s_axil_awprot;
  logic s_axil_wvalid, s_axil_wready;
  logic [31:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_bvalid, s_axil_bready;
  logic [1:0] s_axil_bresp;
  logic s_axil_arvalid, s_axil_arready;
  logic [11:0] s_axil_araddr;
  logic [2:0] s_axil_arprot;
  logic s_axil_rvalid, s_axil_rready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;

  // memory master
  logic m_axi_awvalid, m_axi_awready;
  logic [ID_BITS-1:0] m_axi_awid;
  logic [ADDR_BITS-1:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_wvalid, m_axi_wready;
  logic [DATA_BITS-1:0] m_axi_wdata;
  logic [DATA_BITS/8-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_bvalid, m_axi_bready;
  logic [ID_BITS-1:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_arvalid, m_axi_arready;
  logic [ID_BITS-1:0] m_axi_arid;
  logic [ADDR_BITS-1:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_rvalid, m_axi_rready;
  logic [ID_BITS-1:0] m_axi_rid;
  logic [DATA_BITS-1:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;

  logic irq;
  logic qreqn, qacceptn, qdeny, qactive;

  hfps_top u_dut (
    .clk_i(clk_dut),
    .rst_ni(rst_n),
    .test_en_i(test_en),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_awaddr(s_axil_awaddr),
    .s_axil_awprot(s_axil_awprot),
    .s_axil_wvalid(s_axil_wvalid),
    .s_axil_wready(s_axil_wready),
    .s_axil_wdata(s_axil_wdata),
    .s_axil_wstrb(s_axil_wstrb),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_bready(s_axil_bready),
    .s_axil_bresp(s_axil_bresp),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_araddr(s_axil_araddr),
    .s_axil_arprot(s_axil_arprot),
    .s_axil_rvalid(s_axil_rvalid),
    .s_axil_rready(s_axil_rready),
    .s_axil_rdata(s_axil_rdata),
    .s_axil_rresp(s_axil_rresp),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_awid(m_axi_awid),
    .m_axi_awaddr(m_axi_awaddr),
    .m_axi_awlen(m_axi_awlen),
    .m_axi_awsize(m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awcache(m_axi_awcache),
    .m_axi_awprot(m_axi_awprot),
    .m_axi_wvalid(m_axi_wvalid),
    .m_axi_wready(m_axi_wready),
    .m_axi_wdata(m_axi_wdata),
    .m_axi_wstrb(m_axi_wstrb),
    .m_axi_wlast(m_axi_wlast),
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_bready(m_axi_bready),
    .m_axi_bid(m_axi_bid),
    .m_axi_bresp(m_axi_bresp),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_arid(m_axi_arid),
    .m_axi_araddr(m_axi_araddr),
    .m_axi_arlen(m_axi_arlen),
    .m_axi_arsize(m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arcache(m_axi_arcache),
    .m_axi_arprot(m_axi_arprot),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready),
    .m_axi_rid(m_axi_rid),
    .m_axi_rdata(m_axi_rdata),
    .m_axi_rresp(m_axi_rresp),
    .m_axi_rlast(m_axi_rlast),
    .irq_o(irq),
    .qreqn_i(qreqn),
    .qacceptn_o(qacceptn),
    .qdeny_o(qdeny),
    .qactive_o(qactive)
  );

  axi_dram #(
    .ID_BITS(ID_BITS),
    .ADDR_BITS(ADDR_BITS),
    .DATA_BITS(DATA_BITS)
  ) u_dram (
    .clk(clk),
    .rst_n(rst_n),
    .awvalid(m_axi_awvalid),
    .awready(m_axi_awready),
    .awid(m_axi_awid),
    .awaddr(m_axi_awaddr),
    .awlen(m_axi_awlen),
    .awsize(m_axi_awsize),
    .awburst(m_axi_awburst),
    .awcache(m_axi_awcache),
    .awprot(m_axi_awprot),
    .wvalid(m_axi_wvalid),
    .wready(m_axi_wready),
    .wdata(m_axi_wdata),
    .wstrb(m_axi_wstrb),
    .wlast(m_axi_wlast),
    .bvalid(m_axi_bvalid),
    .bready(m_axi_bready),
    .bid(m_axi_bid),
    .bresp(m_axi_bresp),
    .arvalid(m_axi_arvalid),
    .arready(m_axi_arready),
    .arid(m_axi_arid),
    .araddr(m_axi_araddr),
    .arlen(m_axi_arlen),
    .arsize(m_axi_arsize),
    .arburst(m_axi_arburst),
    .arcache(m_axi_arcache),
    .arprot(m_axi_arprot),
    .rvalid(m_axi_rvalid),
    .rready(m_axi_rready),
    .rid(m_axi_rid),
    .rdata(m_axi_rdata),
    .rresp(m_axi_rresp),
    .rlast(m_axi_rlast)
  );

  axil_host u_host (
    .clk(clk),
    .rst_n(rst_n),
    .awvalid(s_axil_awvalid),
    .awready(s_axil_awready),
    .awaddr(s_axil_awaddr),
    .awprot(s_axil_awprot),
    .wvalid(s_axil_wvalid),
    .wready(s_axil_wready),
    .wdata(s_axil_wdata),
    .wstrb(s_axil_wstrb),
    .bvalid(s_axil_bvalid),
    .bready(s_axil_bready),
    .bresp(s_axil_bresp),
    .arvalid(s_axil_arvalid),
    .arready(s_axil_arready),
    .araddr(s_axil_araddr),
    .arprot(s_axil_arprot),
    .rvalid(s_axil_rvalid),
    .rready(s_axil_rready),
    .rdata(s_axil_rdata),
    .rresp(s_axil_rresp)
  );

  qchan_ctrl u_qch (
    .clk(clk),
    .rst_n(rst_n),
    .qreqn(qreqn),
    .qacceptn(qacceptn),
    .qdeny(qdeny),
    .qactive(qactive),
    .clock_run(clock_run)
  );

  // run state
  string test_name = "fps";
  int unsigned seed = 1;
  longint unsigned timeout_cycles = 3_000_000;
  longint unsigned cycle = 0;
  int errors = 0;
  int checks = 0;
  bit finished = 0;

  // ring state of the host
  longint unsigned dring_base = DRING_DEFAULT;
  longint unsigned cring_base = CRING_DEFAULT;
  int dring_size = 16;
  int cring_size = 16;
  int dring_prod = 0;
  int cring_cons = 0;
  int job_serial = 0;
  longint unsigned doorbell_cycle = 0;

  // the testbench's view of work in flight, for the quiescence checks
  int jobs_submitted = 0;
  int jobs_rung = 0;
  int records_seen = 0;
  int cpl_writes_at_reset = 0;

  // watchdog
  always @(posedge clk) begin
    cycle++;
    if (cycle > timeout_cycles && !finished) begin
      fail($sformatf("watchdog: test %s still running after %0d cycles", test_name, cycle));
      finish();
    end
  end

  // no port accepts or starts a transfer during reset and the first edges after it
  localparam int SLAVE_CLOSED_EDGES = 3;
  localparam int MASTER_CLOSED_EDGES = 2;
  int edges_after_reset = 0;
  always @(posedge clk_dut or negedge rst_n) begin
    if (!rst_n) begin
      edges_after_reset <= 0;
    end else if (edges_after_reset < 1000) begin
      edges_after_reset <= edges_after_reset + 1;
    end
  end

  // the first edge in reset is skipped, because a flop whose reset saw no
  // falling edge from a random start state is only reset by that clock edge
  int edges_in_reset = 0;
  always @(posedge clk_dut) begin
    if (!rst_n) edges_in_reset <= edges_in_reset + 1;
    else edges_in_reset <= 0;
  end

  always @(posedge clk_dut) begin
    if ((!rst_n && edges_in_reset > 0) || (rst_n && edges_after_reset < SLAVE_CLOSED_EDGES))
      if (s_axil_awready === 1'b1 || s_axil_wready === 1'b1 || s_axil_arready === 1'b1)
        fail($sformatf("register slave readies aw %b w %b ar %b at edge %0d after reset (reset %b)",
                       s_axil_awready, s_axil_wready, s_axil_arready, edges_after_reset, rst_n));
    if ((!rst_n && edges_in_reset > 0) || (rst_n && edges_after_reset < MASTER_CLOSED_EDGES)) begin
      if (m_axi_arvalid === 1'b1 || m_axi_awvalid === 1'b1 || m_axi_wvalid === 1'b1)
        fail($sformatf("memory master valids ar %b aw %b w %b at edge %0d after reset (reset %b)",
                       m_axi_arvalid, m_axi_awvalid, m_axi_wvalid, edges_after_reset, rst_n));
      if (m_axi_rready === 1'b1 || m_axi_bready === 1'b1)
        fail($sformatf("memory master readies r %b b %b at edge %0d after reset (reset %b)",
                       m_axi_rready, m_axi_bready, edges_after_reset, rst_n));
    end
  end

  // nothing moves on the memory bus while the block is stopped
  always @(posedge clk) begin
    if (rst_n && qacceptn === 1'b0 && (m_axi_arvalid === 1'b1 || m_axi_awvalid === 1'b1))
      fail("memory request issued while the Q-Channel is stopped");
  end

  // an accepted quiescence request finds no job, descriptor or transfer in flight
  always @(posedge clk) begin
    if (rst_n && $fell(qacceptn)) begin
      if (u_dram.reads_open() != 0 || u_dram.writes_outstanding() != 0)
        fail($sformatf("quiescence accepted with %0d reads and %0d writes outstanding",
                       u_dram.reads_open(), u_dram.writes_outstanding()));
      if (u_dram.cpl_writes - cpl_writes_at_reset < jobs_rung)
        fail($sformatf("quiescence accepted with %0d of %0d jobs unfinished",
                       jobs_rung - (u_dram.cpl_writes - cpl_writes_at_reset), jobs_rung));
    end
  end

  a_outputs_known: assert property (@(posedge clk_dut) disable iff (!rst_n)
      edges_after_reset >= 2 |-> !$isunknown({irq, qacceptn, qdeny, qactive, s_axil_bvalid, s_axil_rvalid,
                   s_axil_awready, s_axil_wready, s_axil_arready,
                   m_axi_arvalid, m_axi_awvalid, m_axi_wvalid, m_axi_rready, m_axi_bready}))
    else fail("a control output of the block is unknown");

  // reporting

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  function automatic void check(bit ok, string message);
    checks++;
    if (!ok) fail(message);
  endfunction

  task automatic finish();
    int total;
    finished = 1;
    total = errors + u_host.errors + u_dram.protocol_errors + u_qch.errors;
    $display("test %s seed %0d: %0d checks, %0d errors, %0d cycles", test_name, seed, checks, total,
             cycle);
    if (total == 0 && checks > 0) $display("TEST PASSED");
    else begin
      if (checks == 0) $error("test %s made no check", test_name);
      $display("TEST FAILED");
    end
    $finish;
  endtask

  // registers

  task automatic reg_write(logic [11:0] addr, logic [31:0] data);
    u_host.write32(addr, data);
  endtask

  task automatic reg_read(logic [11:0] addr, output logic [31:0] data);
    u_host.read32(addr, data);
  endtask

  task automatic reg_expect(logic [11:0] addr, logic [31:0] expected, string name);
    logic [31:0] value;
    reg_read(addr, value);
    check(value === expected, $sformatf("register %s reads %h, expected %h", name, value, expected));
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // reset

  task automatic apply_reset(int cycles = 8);
    @(negedge clk);
    rst_n = 0;
    u_host.drop();
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1;
    dring_prod = 0;
    cring_cons = 0;
    jobs_submitted = 0;
    jobs_rung = 0;
    records_seen = 0;
    cpl_writes_at_reset = u_dram.cpl_writes;
  endtask

  // debug window

  task automatic dbg_read(int table_select, int unsigned addr, output logic [95:0] data,
                          output bit ok);
    logic [31:0] status;
    logic [31:0] word;
    int guard = 0;
    ok = 0;
    data = '0;
    reg_write(REG_DBG_ADDR, addr);
    reg_write(REG_DBG_CTRL, table_select);
    do begin
      reg_read(REG_DBG_STATUS, status);
      guard++;
    end while (status[0] && guard < 10000);
    if (status[0] || status[2] || status[3] || !status[1]) return;
    reg_read(REG_DBG_DATA0, word);
    data[31:0] = word;
    if (table_select inside {DBG_BITMAP, DBG_PAGE_TABLE, DBG_PAGE_BOX, DBG_LEVEL0, DBG_LEVEL1,
                             DBG_LEVEL2, DBG_LEVEL3, DBG_TOP, DBG_LEAF}) begin
      reg_read(REG_DBG_DATA1, word);
      data[63:32] = word;
    end
    if (table_select == DBG_PAGE_TABLE) begin
      reg_read(REG_DBG_DATA2, word);
      data[95:64] = word;
    end
    ok = 1;
  endtask

  task automatic dbg_expect(int table_select, int unsigned addr, output logic [95:0] data);
    bit ok;
    dbg_read(table_select, addr, data, ok);
    check(ok, $sformatf("debug read of table %0d entry %0d was refused or failed", table_select,
                        addr));
  endtask

  // jobs

  function automatic longint unsigned job_base(int slot);
    return JOB_BASE + longint'(slot) * JOB_STRIDE;
  endfunction

  bit aligned_arrays = 0;

  // the input and output arrays start at random multiples of 256 bytes
  function automatic longint unsigned array_offset();
    return aligned_arrays ? 0 : 256 * longint'($urandom_range(15));
  endfunction

  function automatic job_t default_job(int slot);
    job_t job;
    longint unsigned base = job_base(slot);
    job.mode = MODE_FPS;
    job.format = FMT_FP32;
    job.sx = 7;
    job.sy = 7;
    job.sz = 3;
    job.scale = 8;
    job.n = 1000;
    job.m = 100;
    job.start = 0;
    job.k = 16;
    job.radius2 = 65536;
    job.ox = -16384;
    job.oy = -16384;
    job.oz = -512;
    job.tag = 32'h1000_0000 + slot;
    job.input_addr = base + array_offset();
    job.page_coord_addr = base + PAGE_COORD_OFFSET;
    job.page_dist_addr = base + PAGE_DIST_OFFSET;
    job.sample_addr = base + SAMPLE_OFFSET + array_offset();
    job.coord_addr = base + COORD_OFFSET + array_offset();
    job.group_addr = base + GROUP_OFFSET + array_offset();
    return job;
  endfunction

  // puts a generated scene at the job's input and fills the framing fields
  task automatic load_scene(inout job_t job, input int kind, input int n, input int unsigned scene_seed,
                            input int format);
    int status;
    status = tb_scene_make(kind, n, longint'(scene_seed), format);
    check(status == 0, $sformatf("scene %0d of %0d points could not be made", kind, n));
    tb_scene_load(job.input_addr);
    job.n = n;
    job.format = format;
    job.scale = tb_scene_scale();
    job.ox = tb_scene_origin(0);
    job.oy = tb_scene_origin(1);
    job.oz = tb_scene_origin(2);
    job.start = tb_scene_start_hint();
    job.radius2 = tb_scene_radius2_hint();
  endtask

  // an admitted start point picked by the test's own random stream
  task automatic pick_start(inout job_t job);
    int tries = 0;
    void'(tb_ref_ingest_dram(job.input_addr, job.n, job.format, job.scale, job.ox, job.oy, job.oz));
    do begin
      job.start = $urandom_range(job.n - 1);
      tries++;
    end while (!ref_admitted(job.start) && tries < 1000);
  endtask

  // the host's indices follow the block's, so the rings can be moved between jobs
  task automatic program_rings(int dslots, int cslots);
    logic [31:0] value;
    dring_size = dslots;
    cring_size = cslots;
    reg_write(REG_DRING_BASE_LO, dring_base[31:0]);
    reg_write(REG_DRING_BASE_HI, 32'(dring_base[39:32]));
    reg_write(REG_DRING_SIZE, dslots);
    reg_write(REG_CRING_BASE_LO, cring_base[31:0]);
    reg_write(REG_CRING_BASE_HI, 32'(cring_base[39:32]));
    reg_write(REG_CRING_SIZE, cslots);
    reg_write(REG_IRQ_ENABLE, 32'h0000_000f);
    reg_read(REG_DRING_CONS, value);
    dring_prod = value % dslots;
    reg_write(REG_DRING_PROD, dring_prod);
    reg_read(REG_CRING_PROD, value);
    cring_cons = value % cslots;
    reg_write(REG_CRING_CONS, cring_cons);
    u_dram.cring_low = cring_base;
    u_dram.cring_high = cring_base + 32 * longint'(cslots);
  endtask

  task automatic poison_outputs(job_t job);
    int k = (job.mode == MODE_FPS) ? 0 : job.k;
    dram_fill(job.sample_addr, 4 * longint'(job.m) + 64, POISON);
    dram_fill(job.coord_addr, 8 * longint'(job.m) + 64, POISON);
    dram_fill(job.group_addr, 4 * longint'(job.m) * k + 64, POISON);
  endtask

  function automatic longint unsigned desc_copy_addr(int serial);
    return DESC_COPY + 64 * longint'(serial % 4096);
  endfunction

  // writes the descriptor into the next ring slot; the doorbell is separate
  task automatic post_desc(inout job_t job, input bit poison = 1);
    longint unsigned slot_addr = dring_base + 64 * longint'(dring_prod);
    for (int word = 0; word < 16; word++) begin
      dram_write32(slot_addr + 4 * word, desc_word(job, word));
      dram_write32(desc_copy_addr(job_serial) + 4 * word, desc_word(job, word));
    end
    if (poison) poison_outputs(job);
    job_serial++;
    dring_prod = (dring_prod + 1) % dring_size;
    jobs_submitted++;
  endtask

  task automatic ring_doorbell();
    int posted = jobs_submitted;
    reg_write(REG_DRING_PROD, dring_prod);
    jobs_rung = posted;
    doorbell_cycle = cycle;
  endtask

  task automatic submit(inout job_t job);
    post_desc(job);
    ring_doorbell();
  endtask

  function automatic cpl_t read_record(int slot);
    cpl_t cpl;
    longint unsigned addr = cring_base + 32 * longint'(slot);
    cpl.tag = dram_read32(addr);
    cpl.status = dram_read32(addr + 4) & 32'hff;
    cpl.client = (dram_read32(addr + 4) >> 8) & 32'h7;
    cpl.admitted = dram_read32(addr + 8);
    cpl.crop = dram_read32(addr + 12);
    cpl.nan = dram_read32(addr + 16);
    cpl.samples = dram_read32(addr + 20);
    cpl.cycles = dram_read32(addr + 24);
    cpl.err_addr = dram_read32(addr + 28);
    return cpl;
  endfunction

  // waits for the next completion record, reads it and hands the slot back
  task automatic wait_record(output cpl_t cpl, input longint unsigned limit = 0,
                             input bit release_slot = 1);
    logic [31:0] prod;
    longint unsigned start = cycle;
    forever begin
      for (int i = 0; i < 256 && irq !== 1'b1; i++) @(posedge clk);
      reg_read(REG_CRING_PROD, prod);
      if (prod[15:0] != cring_cons) break;
      if (limit != 0 && cycle - start > limit) begin
        fail($sformatf("no completion record within %0d cycles", limit));
        cpl = '{default: 0};
        cpl.status = -1;
        return;
      end
    end
    cpl = read_record(cring_cons);
    records_seen++;
    if (release_slot) begin
      cring_cons = (cring_cons + 1) % cring_size;
      reg_write(REG_CRING_CONS, cring_cons);
    end
  endtask

  // model expectations

  function automatic int expected_status(job_t job, int serial);
    void'(tb_ref_ingest_dram(job.input_addr, job.n, job.format, job.scale, job.ox, job.oy, job.oz));
    return tb_ref_expected_status(desc_copy_addr(serial));
  endfunction

  int mismatch_limit = 8;

  task automatic check_samples(job_t job, string label);
    int bad = 0;
    int bad_coords = 0;
    void'(tb_ref_ingest_dram(job.input_addr, job.n, job.format, job.scale, job.ox, job.oy, job.oz));
    if (ref_fps(job.start, job.m) != 0) begin
      fail($sformatf("%s: the model refuses start %0d and M %0d", label, job.start, job.m));
      return;
    end
    for (int j = 0; j < job.m; j++) begin
      int unsigned got = dram_read32(job.sample_addr + 4 * longint'(j));
      int unsigned expected = ref_sample(j);
      if (got != expected) begin
        bad++;
        if (bad <= mismatch_limit)
          fail($sformatf("%s: sample %0d is index %0d, model %0d (model distance %0d)", label, j,
                         got, expected, ref_sample_dist2(j)));
      end
    end
    for (int j = 0; j < job.m; j++) begin
      logic [63:0] record = dram_read64(job.coord_addr + 8 * longint'(j));
      int unsigned index = ref_sample(j);
      logic [15:0] ex = 16'(int'(ref_coord(index, 0)) + job.ox);
      logic [15:0] ey = 16'(int'(ref_coord(index, 1)) + job.oy);
      logic [15:0] ez = 16'(int'(ref_coord(index, 2)) + job.oz);
      logic [63:0] expected = {16'd0, ez, ey, ex};
      if (record !== expected) begin
        bad_coords++;
        if (bad_coords <= mismatch_limit)
          fail($sformatf("%s: sample coordinate %0d is %h, model %h", label, j, record, expected));
      end
    end
    check(dram_read32(job.sample_addr + 4 * longint'(job.m)) == POISON,
          $sformatf("%s: sample list written past its end", label));
    check(dram_read32(job.coord_addr + 8 * longint'(job.m)) == POISON,
          $sformatf("%s: sample coordinates written past their end", label));
    check(bad == 0 && bad_coords == 0,
          $sformatf("%s: %0d of %0d samples and %0d coordinates differ from the model", label, bad,
                    job.m, bad_coords));
  endtask

  task automatic check_groups(job_t job, string label);
    int bad = 0;
    if (job.mode == MODE_BALL) void'(ref_ball(job.radius2, job.k));
    else void'(ref_knn(job.k));
    for (int j = 0; j < job.m; j++) begin
      for (int s = 0; s < job.k; s++) begin
        int unsigned got = dram_read32(job.group_addr + 4 * (longint'(j) * job.k + s));
        int unsigned expected = ref_group(j, s);
        if (got != expected) begin
          bad++;
          if (bad <= mismatch_limit)
            fail($sformatf("%s: group row %0d slot %0d is %0d, model %0d", label, j, s, got,
                           expected));
        end
      end
    end
    check(dram_read32(job.group_addr + 4 * longint'(job.m) * job.k) == POISON,
          $sformatf("%s: group table written past its end", label));
    check(bad == 0, $sformatf("%s: %0d group entries differ from the model", label, bad));
  endtask

  // checks a record against the model and, for a completed job, every output
  task automatic check_job(job_t job, int serial, cpl_t cpl, int expected = -1,
                           int expected_client = -1);
    string label = $sformatf("%s job tag %h", test_name, job.tag);
    int model_status = expected_status(job, serial);
    if (expected < 0) expected = model_status;
    check(cpl.tag == ((expected == STS_BUS && expected_client == CL_DESC) ? 0 : job.tag),
          $sformatf("%s: record tag %h", label, cpl.tag));
    check(cpl.status == expected,
          $sformatf("%s: status %0d (%s), expected %0d (%s)", label, cpl.status,
                    status_name(cpl.status), expected, status_name(expected)));
    if (expected == STS_BUS && expected_client >= 0)
      check(cpl.client == expected_client,
            $sformatf("%s: bus error client %0d, expected %0d", label, cpl.client,
                      expected_client));
    // word 7 is the failing burst's address for a job's own bus error and zero otherwise. The
    // address comes from the memory model, so a test that expects a bus error clears
    // u_dram.first_error_valid before the job.
    if (expected == STS_BUS && expected_client != CL_DESC) begin
      check(u_dram.first_error_valid,
            $sformatf("%s: bus error expected, but no error response was handed out", label));
      check(cpl.err_addr == u_dram.first_error_addr[31:0],
            $sformatf("%s: record word 7 is %h, the first failing burst starts at %h", label,
                      cpl.err_addr, u_dram.first_error_addr));
    end else begin
      check(cpl.err_addr == 0, $sformatf("%s: record word 7 is %h, expected zero", label,
                                         cpl.err_addr));
    end
    if (expected == STS_OK || expected == STS_OK_DROPS) begin
      check(cpl.admitted == ref_admitted_count() && cpl.crop == ref_crop_drops() &&
            cpl.nan == ref_nan_drops(),
            $sformatf("%s: counts %0d/%0d/%0d, model %0d/%0d/%0d", label, cpl.admitted, cpl.crop,
                      cpl.nan, ref_admitted_count(), ref_crop_drops(), ref_nan_drops()));
      check(cpl.samples == job.m, $sformatf("%s: %0d samples written, expected %0d", label,
                                            cpl.samples, job.m));
      check_samples(job, label);
      if (job.mode != MODE_FPS) check_groups(job, label);
    end else begin
      check(cpl.samples == 0, $sformatf("%s: %0d samples reported for a failed job", label,
                                        cpl.samples));
      check_counts(job, cpl, expected == STS_DESC || (expected == STS_BUS && expected_client == CL_DESC),
                   label);
    end
  endtask

  // one job from submission to checked outputs
  task automatic run_job(inout job_t job, input int expected = -1, input int expected_client = -1,
                         input longint unsigned limit = 0);
    cpl_t cpl;
    int serial = job_serial;
    longint unsigned started;
    submit(job);
    started = cycle;
    wait_record(cpl, limit);
    if (cpl.status < 0) return;
    check(cpl.cycles > 0 && longint'(cpl.cycles) <= cycle - started + 16,
          $sformatf("record cycle count %0d outside the %0d cycles the testbench saw", cpl.cycles,
                    cycle - started));
    check_job(job, serial, cpl, expected, expected_client);
  endtask

  task automatic read_perf(output int unsigned perf[16]);
    logic [31:0] value;
    for (int i = 0; i < 16; i++) begin
      reg_read(REG_PERF + 12'(4 * i), value);
      perf[i] = value;
    end
  endtask

  task automatic expect_idle_status();
    logic [31:0] status;
    reg_read(REG_STATUS, status);
    check(status[ST_ACTIVE] == 0 && status[ST_PAUSED] == 0,
          $sformatf("STATUS %h after the job, expected idle", status));
  endtask

  `include "tb_tests.svh"
  `include "tb_tests_driver.svh"
  `include "tb_tests_iface.svh"
  `include "tb_tests_overlap.svh"
  `include "tb_tests_slots.svh"
  `include "tb_tests_stream.svh"
  `include "tb_tests_mport.svh"
  `include "tb_tests_reset.svh"
  `include "tb_tests_limits.svh"
  `include "tb_tests_cachestress.svh"
  `include "tb_tests_qpress.svh"
  `include "tb_cover.svh"

  initial begin
    int value;
    void'($value$plusargs("test=%s", test_name));
    if ($value$plusargs("seed=%d", value)) seed = value;
    else seed = $urandom;
    if ($value$plusargs("timeout=%d", value)) timeout_cycles = value;
    if ($test$plusargs("aligned")) aligned_arrays = 1;
    dram_clear();
    // a falling edge on the reset at once, so that no flop waits for a clock to leave X
    #1 rst_n = 0;
    apply_reset(10);
    wait_cycles(4);
    begin
      bit found;
      run_driver_test(test_name, found);
      if (!found) run_iface_test(test_name, found);
      if (!found) run_overlap_test(test_name, found);
      if (!found) run_slot_test(test_name, found);
      if (!found) run_stream_test(test_name, found);
      if (!found) run_mport_test(test_name, found);
      if (!found) run_cover_test(test_name, found);
      if (!found) run_reset_test(test_name, found);
      if (!found) run_limits_test(test_name, found);
      if (!found) run_cachestress_test(test_name, found);
      if (!found) run_qpress_test(test_name, found);
      if (!found) run_test(test_name);
    end
    finish();
  end

endmodule
/* verilator coverage_on */
