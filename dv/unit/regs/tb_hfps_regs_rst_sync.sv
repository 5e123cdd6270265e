/* verilator coverage_off */
module tb_hfps_regs_rst_sync;
  import hfps_pkg::*;

  localparam int unsigned HalfPeriod = 5;
  localparam int unsigned Watchdog = 100000;
  localparam int unsigned RunEdges = 40;
  localparam int unsigned ResponseLimit = 10;
  localparam int unsigned MinAccesses = 5;
  localparam logic [31:0] IdValue = 32'h4846_5053;
  localparam logic [31:0] DbgAddrMask = 32'h000F_FFFF;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;
  logic test_en = 1'b0;

  always #HalfPeriod clk_i = !clk_i;

  // a falling edge before the first clock, so flops that start at random values are reset
  initial #1 rst_ni = 1'b0;

  // register slave
  logic        s_awvalid = 1'b0;
  logic        s_awready;
  logic [11:0] s_awaddr = '0;
  logic        s_wvalid = 1'b0;
  logic        s_wready;
  logic [31:0] s_wdata = '0;
  logic [ 3:0] s_wstrb = 4'hF;
  logic        s_bvalid;
  logic        s_bready = 1'b1;
  logic [ 1:0] s_bresp;
  logic        s_arvalid = 1'b0;
  logic        s_arready;
  logic [11:0] s_araddr = '0;
  logic        s_rvalid;
  logic        s_rready = 1'b1;
  logic [31:0] s_rdata;
  logic [ 1:0] s_rresp;
  logic        irq;

  // other ports, held idle
  logic                 rd_req_valid;
  rd_req_t              rd_req;
  logic                 rd_rsp_ready;
  logic                 job_valid;
  job_t                 job;
  logic                 abort;
  logic                 checkpoint_valid;
  logic [CountBits-1:0] checkpoint;
  logic                 resume;
  logic                 halted;
  logic [ AddrBits-1:0] cpl_addr;
  logic                 dbg_req_valid;
  dbg_req_t             dbg_req;
  logic                 regs_busy;
  logic                 desc_pending;

  // synchronizer and register block, wired as in hfps_top
  logic rst_n;
  logic rst_live;

  hfps_rst_sync u_rst_sync (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .test_en_i(test_en),
    .rst_no   (rst_n),
    .live_o   (rst_live)
  );

  hfps_regs #(
    .CFG      (CFG),
    .job_t    (job_t),
    .rd_req_t (rd_req_t),
    .rd_rsp_t (rd_rsp_t),
    .dbg_req_t(dbg_req_t)
  ) dut (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .live_i            (rst_live),
    .s_awvalid_i       (s_awvalid),
    .s_awready_o       (s_awready),
    .s_awaddr_i        (s_awaddr),
    .s_wvalid_i        (s_wvalid),
    .s_wready_o        (s_wready),
    .s_wdata_i         (s_wdata),
    .s_wstrb_i         (s_wstrb),
    .s_bvalid_o        (s_bvalid),
    .s_bready_i        (s_bready),
    .s_bresp_o         (s_bresp),
    .s_arvalid_i       (s_arvalid),
    .s_arready_o       (s_arready),
    .s_araddr_i        (s_araddr),
    .s_rvalid_o        (s_rvalid),
    .s_rready_i        (s_rready),
    .s_rdata_o         (s_rdata),
    .s_rresp_o         (s_rresp),
    .irq_o             (irq),
    .rd_req_valid_o    (rd_req_valid),
    .rd_req_ready_i    (1'b0),
    .rd_req_o          (rd_req),
    .rd_rsp_valid_i    (1'b0),
    .rd_rsp_ready_o    (rd_rsp_ready),
    .rd_rsp_i          ('0),
    .job_valid_o       (job_valid),
    .job_ready_i       (1'b0),
    .job_o             (job),
    .status_i          ('0),
    .iteration_i       ('0),
    .abort_o           (abort),
    .checkpoint_valid_o(checkpoint_valid),
    .checkpoint_o      (checkpoint),
    .resume_o          (resume),
    .halted_o          (halted),
    .cpl_addr_o        (cpl_addr),
    .cpl_done_i        (1'b0),
    .cpl_err_i         (1'b0),
    .cpl_resp_i        (RespOkay),
    .cpl_i             ('0),
    .cpl_buserr_i      ('0),
    .dbg_req_valid_o   (dbg_req_valid),
    .dbg_req_o         (dbg_req),
    .dbg_build_valid_i (1'b0),
    .dbg_build_data_i  ('0),
    .dbg_max_valid_i   (1'b0),
    .dbg_max_data_i    ('0),
    .perf_i            ('0),
    .fetch_block_i     (1'b0),
    .qstopped_i        (1'b0),
    .regs_busy_o       (regs_busy),
    .desc_pending_o    (desc_pending)
  );

  // bookkeeping
  int errors = 0;
  int checks = 0;
  longint unsigned cycle = 0;
  string label;

  always @(posedge clk_i) cycle <= cycle + 1;

  task automatic fail(input string msg);
    errors++;
    $error("[%0d] %s: %s", cycle, label, msg);
  endtask

  task automatic check(input bit ok, input string msg);
    checks++;
    if (!ok) fail(msg);
  endtask

  initial begin
    repeat (Watchdog) @(posedge clk_i);
    fail("watchdog expired, the test hung");
    $display("TEST FAILED");
    $finish;
  end

  // no ready while the registers behind it are in reset, checked in the middle of every cycle
  always @(negedge clk_i) begin
    if (rst_n !== 1'b1 && (s_awready !== 1'b0 || s_wready !== 1'b0 || s_arready !== 1'b0)) begin
      fail($sformatf("ready high while the register slave is in reset (aw %b w %b ar %b)",
                     s_awready, s_wready, s_arready));
    end
  end

  // registers behind the first stage, {live_q, sync_q}
  function automatic logic [1:0] followers();
    return {u_rst_sync.live_q, u_rst_sync.sync_q};
  endfunction

  // a register behind the first stage takes its settled value, just after the edge it sampled at
  task automatic settle(input int index, input bit level);
    if (index == 0) begin
      if (level) force u_rst_sync.sync_q = 1'b1;
      else force u_rst_sync.sync_q = 1'b0;
      release u_rst_sync.sync_q;
    end else begin
      if (level) force u_rst_sync.live_q = 1'b1;
      else force u_rst_sync.live_q = 1'b0;
      release u_rst_sync.live_q;
    end
  endtask

  // one release, with a write and a read presented in every cycle from it. late raises rst_ni one
  // time unit before the first edge, and first_low then lets the first stage settle low at that
  // edge. the registers in mask settle to levels just after the second edge, and seen returns what
  // they sampled there
  task automatic release_case(input bit late, input bit first_low, input logic [1:0] mask,
                              input logic [1:0] levels, output logic [1:0] seen);
    int edges;
    int first_open;
    int first_write_at;
    int first_read_at;
    int write_taken_at;
    int read_taken_at;
    int writes;
    int reads;
    bit write_busy;
    bit read_busy;
    bit aw_done;
    bit w_done;
    bit write_taken;
    bit read_taken;
    logic [31:0] write_value;
    logic [31:0] last_written;
    logic [31:0] data;

    @(negedge clk_i);
    rst_ni = 1'b0;
    s_awvalid = 1'b0;
    s_wvalid = 1'b0;
    s_arvalid = 1'b0;
    repeat (3) @(negedge clk_i);

    edges = 0;
    first_open = -1;
    first_write_at = -1;
    first_read_at = -1;
    write_taken_at = 0;
    read_taken_at = 0;
    writes = 0;
    reads = 0;
    write_busy = 1'b0;
    read_busy = 1'b0;
    aw_done = 1'b0;
    w_done = 1'b0;
    write_taken = 1'b0;
    read_taken = 1'b0;
    write_value = '0;
    last_written = '0;
    seen = 'x;

    // the first accesses are presented in the cycle of the release
    while (edges < RunEdges || write_busy || read_busy) begin
      if (edges < RunEdges) begin
        if (!write_busy) begin
          write_value = $urandom & DbgAddrMask;
          s_awvalid = 1'b1;
          s_awaddr = RegDbgAddr;
          s_wvalid = 1'b1;
          s_wdata = write_value;
          write_busy = 1'b1;
          aw_done = 1'b0;
          w_done = 1'b0;
        end
        if (!read_busy) begin
          s_arvalid = 1'b1;
          s_araddr = RegId;
          read_busy = 1'b1;
        end
      end
      if (edges == 0) begin
        if (late) #(HalfPeriod - 1);
        rst_ni = 1'b1;
      end

      @(posedge clk_i);
      edges++;

      // responses, which only an access taken at an earlier edge may have
      if (s_bvalid) begin
        check(write_taken, $sformatf("write response at edge %0d with no write taken", edges));
        check(s_bresp == RespOkay, "write response not OKAY");
        if (write_taken) begin
          last_written = write_value;
          writes++;
        end
        write_busy = 1'b0;
        write_taken = 1'b0;
      end
      if (s_rvalid) begin
        check(read_taken, $sformatf("read response at edge %0d with no read taken", edges));
        check(s_rresp == RespOkay, "read response not OKAY");
        check(s_rdata == IdValue, $sformatf("ID reads 0x%08h", s_rdata));
        if (read_taken) reads++;
        read_busy = 1'b0;
        read_taken = 1'b0;
      end

      // handshakes
      if (s_awvalid && s_awready) aw_done = 1'b1;
      if (s_wvalid && s_wready) w_done = 1'b1;
      if (write_busy && !write_taken && aw_done && w_done) begin
        write_taken = 1'b1;
        write_taken_at = edges;
        if (first_write_at < 0) first_write_at = edges;
      end
      if (s_arvalid && s_arready) begin
        read_taken = 1'b1;
        read_taken_at = edges;
        if (first_read_at < 0) first_read_at = edges;
      end

      // the first stage is metastable after the first edge, and each register that samples it at
      // the second edge settles on its own
      if (edges == 1 && first_low) begin
        #1 force u_rst_sync.meta_q = 1'b0;
        release u_rst_sync.meta_q;
      end
      if (edges == 2) begin
        #1 seen = followers();
        for (int index = 0; index < 2; index++) begin
          if (mask[index]) settle(index, levels[index]);
        end
      end

      @(negedge clk_i);
      if (aw_done) s_awvalid = 1'b0;
      if (w_done) s_wvalid = 1'b0;
      if (read_taken) s_arvalid = 1'b0;

      // cycle watchdog of every access taken
      if (write_taken && edges - write_taken_at >= ResponseLimit) begin
        fail($sformatf("write taken at edge %0d never answered", write_taken_at));
        break;
      end
      if (read_taken && edges - read_taken_at >= ResponseLimit) begin
        fail($sformatf("read taken at edge %0d never answered", read_taken_at));
        break;
      end

      // reset and readies, counted in rising edges from the release
      if (first_open < 0 && (s_awready || s_wready || s_arready)) begin
        first_open = edges;
        check(s_awready && s_wready && s_arready,
              $sformatf("readies open apart after edge %0d (aw %b w %b ar %b)", edges, s_awready,
                        s_wready, s_arready));
      end
      if (edges < 2) check(!rst_n, $sformatf("reset released after edge %0d", edges));
      if (edges >= 3 || (edges == 2 && !late)) begin
        check(rst_n, $sformatf("reset still asserted after edge %0d", edges));
      end
      if (edges > RunEdges + 2 * ResponseLimit) begin
        fail("accesses still open at the end of the run");
        break;
      end
    end

    s_awvalid = 1'b0;
    s_wvalid = 1'b0;
    s_arvalid = 1'b0;

    if (late) begin
      check(first_open == 3 || first_open == 4,
            $sformatf("readies first high after edge %0d, expected 3 or 4", first_open));
    end else begin
      check(first_open == 3,
            $sformatf("readies first high after edge %0d, expected 3", first_open));
    end
    check(first_write_at == first_open + 1 && first_read_at == first_open + 1,
          $sformatf("first write taken at edge %0d and first read at %0d, readies open after %0d",
                    first_write_at, first_read_at, first_open));
    check(writes >= MinAccesses && reads >= MinAccesses,
          $sformatf("%0d writes and %0d reads answered, expected %0d of each", writes, reads,
                    MinAccesses));

    // the last write answered is the one in the register
    read_once(RegDbgAddr, data);
    check(data == last_written, $sformatf("DBG_ADDR reads 0x%08h after writing 0x%08h", data,
                                          last_written));
    $display("%s: readies open after edge %0d, %0d writes and %0d reads answered", label,
             first_open, writes, reads);
  endtask

  task automatic read_once(input logic [11:0] addr, output logic [31:0] data);
    bit taken;
    data = 'x;
    @(negedge clk_i);
    s_arvalid = 1'b1;
    s_araddr = addr;
    taken = 1'b0;
    for (int waited = 0; waited < ResponseLimit && !taken; waited++) begin
      @(posedge clk_i);
      taken = s_arready;
    end
    @(negedge clk_i);
    s_arvalid = 1'b0;
    if (!taken) begin
      fail($sformatf("read of 0x%03h not taken", addr));
      return;
    end
    for (int waited = 0; waited < ResponseLimit; waited++) begin
      @(posedge clk_i);
      if (s_rvalid) begin
        data = s_rdata;
        return;
      end
    end
    fail($sformatf("read of 0x%03h never answered", addr));
  endtask

  initial begin
    logic [1:0] seen_high;
    logic [1:0] seen_low;
    logic [1:0] samplers;
    logic [1:0] ignored;

    @(negedge clk_i);

    label = "release between edges";
    release_case(1'b0, 1'b0, 2'b00, 2'b00, ignored);

    // registers that sample the first stage at the second edge
    label = "release at the edge, first stage settled high";
    release_case(1'b1, 1'b0, 2'b00, 2'b00, seen_high);
    label = "release at the edge, first stage settled low";
    release_case(1'b1, 1'b1, 2'b00, 2'b00, seen_low);
    samplers = seen_high ^ seen_low;
    $display("sampling the first stage: sync_q %b, live_q %b", samplers[0], samplers[1]);
    check(samplers != 2'b00, "no register samples the first stage");

    // each of them settles on its own, in every combination
    for (int levels = 0; levels < 4; levels++) begin
      if ((2'(levels) & ~samplers) != 2'b00) continue;
      label = "release at the edge, settled to";
      if (samplers[0]) label = $sformatf("%s sync_q %b", label, levels[0]);
      if (samplers[1]) label = $sformatf("%s live_q %b", label, levels[1]);
      release_case(1'b1, 1'b0, samplers, 2'(levels), ignored);
    end

    // test mode passes rst_ni straight through
    label = "test mode";
    @(negedge clk_i);
    test_en = 1'b1;
    #1;
    check(rst_n === rst_ni && rst_live === rst_ni, "test mode does not pass the reset through");
    #2 rst_ni = 1'b0;
    #1;
    check(rst_n === 1'b0 && rst_live === 1'b0, "test mode does not pass the reset through");
    #2 rst_ni = 1'b1;
    #1;
    check(rst_n === 1'b1 && rst_live === 1'b1, "test mode does not pass the release through");
    @(negedge clk_i);
    test_en = 1'b0;

    label = "release between edges, again";
    release_case(1'b0, 1'b0, 2'b00, 2'b00, ignored);

    repeat (5) @(negedge clk_i);
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
/* verilator coverage_on */
