/* verilator coverage_off */
module tb_hfps_regs;
  import hfps_pkg::*;

  localparam int unsigned Watchdog = 400000;
  localparam int unsigned FetchLen = 1;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;

  always #5 clk_i = !clk_i;

  // a falling edge before the first clock, so flops that start at random values are reset
  initial #1 rst_ni = 1'b0;

  // register slave
  logic        s_awvalid = 1'b0;
  logic        s_awready;
  logic [11:0] s_awaddr = '0;
  logic        s_wvalid = 1'b0;
  logic        s_wready;
  logic [31:0] s_wdata = '0;
  logic [ 3:0] s_wstrb = '0;
  logic        s_bvalid;
  logic        s_bready = 1'b0;
  logic [ 1:0] s_bresp;
  logic        s_arvalid = 1'b0;
  logic        s_arready;
  logic [11:0] s_araddr = '0;
  logic        s_rvalid;
  logic        s_rready = 1'b0;
  logic [31:0] s_rdata;
  logic [ 1:0] s_rresp;
  logic        irq;

  // memory port
  logic    rd_req_valid;
  logic    rd_req_ready = 1'b0;
  rd_req_t rd_req;
  logic    rd_rsp_valid = 1'b0;
  logic    rd_rsp_ready;
  rd_rsp_t rd_rsp = '0;

  // sequencer
  logic                 job_valid;
  logic                 job_ready = 1'b0;
  job_t                 job;
  seq_status_t          status = '0;
  logic                 job_active;
  logic                 paused = 1'b0;
  logic [CountBits-1:0] iteration = '0;
  logic                 abort;
  logic                 checkpoint_valid;
  logic [CountBits-1:0] checkpoint;
  logic                 resume;
  logic [AddrBits-1:0]  cpl_addr;
  logic                 cpl_done = 1'b0;
  logic                 cpl_err = 1'b0;
  cpl_t                 cpl = '0;
  logic [1:0]           cpl_resp = RespOkay;
  bus_err_t             cpl_buserr = '0;
  logic                 halted;

  // debug and power
  logic      dbg_req_valid;
  dbg_req_t  dbg_req;
  logic      dbg_build_valid = 1'b0;
  dbg_data_t dbg_build_data = '0;
  logic      dbg_max_valid = 1'b0;
  dbg_data_t dbg_max_data = '0;
  perf_t     perf = '0;
  logic      fetch_block = 1'b0;
  logic      qstopped = 1'b0;
  logic      regs_busy;
  logic      desc_pending;

  hfps_regs #(
    .CFG      (CFG),
    .job_t    (job_t),
    .rd_req_t (rd_req_t),
    .rd_rsp_t (rd_rsp_t),
    .dbg_req_t(dbg_req_t)
  ) dut (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .live_i            (rst_ni),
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
    .rd_req_ready_i    (rd_req_ready),
    .rd_req_o          (rd_req),
    .rd_rsp_valid_i    (rd_rsp_valid),
    .rd_rsp_ready_o    (rd_rsp_ready),
    .rd_rsp_i          (rd_rsp),
    .job_valid_o       (job_valid),
    .job_ready_i       (job_ready),
    .job_o             (job),
    .status_i          (status),
    .iteration_i       (iteration),
    .abort_o           (abort),
    .checkpoint_valid_o(checkpoint_valid),
    .checkpoint_o      (checkpoint),
    .resume_o          (resume),
    .halted_o          (halted),
    .cpl_addr_o        (cpl_addr),
    .cpl_done_i        (cpl_done),
    .cpl_err_i         (cpl_err),
    .cpl_resp_i        (cpl_resp),
    .cpl_i             (cpl),
    .cpl_buserr_i      (cpl_buserr),
    .dbg_req_valid_o   (dbg_req_valid),
    .dbg_req_o         (dbg_req),
    .dbg_build_valid_i (dbg_build_valid),
    .dbg_build_data_i  (dbg_build_data),
    .dbg_max_valid_i   (dbg_max_valid),
    .dbg_max_data_i    (dbg_max_data),
    .perf_i            (perf),
    .fetch_block_i     (fetch_block),
    .qstopped_i        (qstopped),
    .regs_busy_o       (regs_busy),
    .desc_pending_o    (desc_pending)
  );

  // bookkeeping
  int errors = 0;
  longint unsigned cycle = 0;
  string test_name;

  always @(posedge clk_i) cycle <= cycle + 1;

  task automatic fail(input string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
  endtask

  task automatic expect_eq(input string what, input logic [63:0] got, input logic [63:0] expected);
    if (got !== expected) begin
      fail($sformatf("%s: got 0x%0h, expected 0x%0h", what, got, expected));
    end
  endtask

  initial begin
    repeat (Watchdog) @(posedge clk_i);
    fail("watchdog expired, the test hung");
    $display("TEST FAILED");
    $finish;
  end

  // knobs
  int ready_pct = 75;   // rd_req_ready, job_ready and bready/rready probability
  int latency_max = 12; // memory latency in cycles
  int hold_min = 2;     // cycles a job stays active
  int hold_max = 20;
  bit seq_hold = 1'b0;  // keeps the running job active
  bit job_hold = 1'b0;  // keeps job_ready low
  int start_delay = 0;  // cycles from the take to the job's start
  bit mem_hold = 1'b0;  // holds every read response
  bit write_open = 1'b0;
  int dbg_delay_min = 0;
  int dbg_delay_max = 6;
  bit cpl_err_queue[$]; // error flag of the next completion records

  function automatic bit chance(int pct);
    return $urandom_range(0, 99) < pct;
  endfunction

  // reference model of the visible state, written from the register table
  logic [31:0] m_dring_base_lo;
  logic [31:0] m_dring_base_hi;
  logic [31:0] m_dring_size;
  logic [31:0] m_dring_prod;
  logic [31:0] m_dring_cons;
  logic [31:0] m_cring_base_lo;
  logic [31:0] m_cring_base_hi;
  logic [31:0] m_cring_size;
  logic [31:0] m_cring_prod;
  logic [31:0] m_cring_cons;
  bit          m_cpl_error;
  bit          m_fetch_error;
  logic [31:0] m_irq_enable;
  logic [31:0] m_checkpoint;
  logic [31:0] m_cpl_err_tag;
  logic [31:0] m_cpl_err_status;
  logic [31:0] m_job_tag;
  logic [31:0] m_dbg_ctrl;
  logic [31:0] m_dbg_addr;
  logic [31:0] m_dbg_status;
  logic [95:0] m_dbg_data;
  bus_err_t    m_bus_err;
  int          m_aborts;
  int          m_resumes;
  int          m_fetches;
  int          m_jobs;
  int          m_cpls;

  task automatic model_reset();
    m_dring_base_lo = 0;
    m_dring_base_hi = 0;
    m_dring_size = 0;
    m_dring_prod = 0;
    m_dring_cons = 0;
    m_cring_base_lo = 0;
    m_cring_base_hi = 0;
    m_cring_size = 0;
    m_cring_prod = 0;
    m_cring_cons = 0;
    m_cpl_error = 0;
    m_fetch_error = 0;
    m_irq_enable = 0;
    m_checkpoint = 0;
    m_cpl_err_tag = 0;
    m_cpl_err_status = 0;
    m_job_tag = 0;
    m_dbg_ctrl = 0;
    m_dbg_addr = 0;
    m_dbg_status = 0;
    m_dbg_data = 0;
    m_bus_err = '0;
  endtask

  function automatic logic [31:0] ring_inc(logic [31:0] index, logic [31:0] size);
    logic [31:0] next;
    next = index + 1;
    if (next == size || next == 32'h10000) begin
      next = 0;
    end
    return next;
  endfunction

  function automatic logic [31:0] rw_mask(logic [11:0] addr);
    case (addr & 12'hFFC)
      RegDringBaseLo: return 32'hFFFF_FFC0;
      RegDringBaseHi: return 32'h0000_00FF;
      RegDringSize: return 32'h0001_FFFF;
      RegDringProd: return 32'h0000_FFFF;
      RegCringBaseLo: return 32'hFFFF_FFE0;
      RegCringBaseHi: return 32'h0000_00FF;
      RegCringSize: return 32'h0001_FFFF;
      RegCringCons: return 32'h0000_FFFF;
      RegIrqEnable: return 32'h0000_000F;
      RegCheckpoint: return 32'h8003_FFFF;
      RegDbgCtrl: return 32'h0000_000F;
      RegDbgAddr: return 32'h000F_FFFF;
      default: return 32'h0;
    endcase
  endfunction

  function automatic logic [31:0] strobe_mask(logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function automatic logic [31:0] model_irq_status();
    return {28'b0, m_fetch_error, status.paused, m_cpl_error, m_cring_prod != m_cring_cons};
  endfunction

  function automatic logic [31:0] model_read(logic [11:0] addr);
    logic [11:0] a;
    a = addr & 12'hFFC;
    if (a >= RegPerfBase && a < RegPerfBase + 12'h40) begin
      return perf[(a - RegPerfBase) >> 2];
    end
    case (a)
      RegId: return 32'h4846_5053;
      RegVersion: return 32'h0001_0101;
      RegDringBaseLo: return m_dring_base_lo;
      RegDringBaseHi: return m_dring_base_hi;
      RegDringSize: return m_dring_size;
      RegDringProd: return m_dring_prod;
      RegDringCons: return m_dring_cons;
      RegCringBaseLo: return m_cring_base_lo;
      RegCringBaseHi: return m_cring_base_hi;
      RegCringSize: return m_cring_size;
      RegCringProd: return m_cring_prod;
      RegCringCons: return m_cring_cons;
      RegIrqStatus: return model_irq_status();
      RegIrqEnable: return m_irq_enable;
      RegStatus:
      return {17'b0, 3'(status.bld_phase), status.bld_serial, status.smp_busy, status.bld_busy,
              m_dbg_status[0], 1'b0, 3'(status.phase), 1'b0, m_cpl_error, status.paused,
              status.active};
      RegCheckpoint: return m_checkpoint;
      RegCplErrTag: return m_cpl_err_tag;
      RegCplErrStatus: return m_cpl_err_status;
      RegBusErrInfo: return {26'b0, m_bus_err.resp, 3'(m_bus_err.client), m_bus_err.valid};
      RegBusErrAddrLo: return m_bus_err.addr[31:0];
      RegBusErrAddrHi: return {24'b0, m_bus_err.addr[39:32]};
      RegJobTag: return status.tag;
      RegIteration: return {14'b0, iteration};
      RegBuildTag: return status.bld_tag;
      RegDbgCtrl: return m_dbg_ctrl;
      RegDbgAddr: return m_dbg_addr;
      RegDbgStatus: return m_dbg_status;
      RegDbgData0: return m_dbg_data[31:0];
      RegDbgData1: return m_dbg_data[63:32];
      RegDbgData2: return m_dbg_data[95:64];
      default: return 32'h0;
    endcase
  endfunction

  // applies a host write to the model, except the debug start
  task automatic model_write(input logic [11:0] addr, input logic [31:0] data,
                             input logic [3:0] strb);
    logic [31:0] mask;
    logic [11:0] a;
    a = addr & 12'hFFC;
    mask = rw_mask(a) & strobe_mask(strb);
    case (a)
      RegDringBaseLo: m_dring_base_lo = (m_dring_base_lo & ~mask) | (data & mask);
      RegDringBaseHi: m_dring_base_hi = (m_dring_base_hi & ~mask) | (data & mask);
      RegDringSize: m_dring_size = (m_dring_size & ~mask) | (data & mask);
      RegDringProd: m_dring_prod = (m_dring_prod & ~mask) | (data & mask);
      RegCringBaseLo: m_cring_base_lo = (m_cring_base_lo & ~mask) | (data & mask);
      RegCringBaseHi: m_cring_base_hi = (m_cring_base_hi & ~mask) | (data & mask);
      RegCringSize: m_cring_size = (m_cring_size & ~mask) | (data & mask);
      RegCringCons: m_cring_cons = (m_cring_cons & ~mask) | (data & mask);
      RegIrqEnable: m_irq_enable = (m_irq_enable & ~mask) | (data & mask);
      RegCheckpoint: m_checkpoint = (m_checkpoint & ~mask) | (data & mask);
      RegDbgCtrl: m_dbg_ctrl = (m_dbg_ctrl & ~mask) | (data & mask);
      RegDbgAddr: m_dbg_addr = (m_dbg_addr & ~mask) | (data & mask);
      RegIrqStatus: begin
        if (strb[0] && data[1]) m_cpl_error = 0;
        if (strb[0] && data[3]) m_fetch_error = 0;
      end
      RegAbort: if (strb[0] && data[0]) m_aborts++;
      RegResume: if (strb[0] && data[0]) m_resumes++;
      default: ;
    endcase
  endtask

  // AXI4-Lite host, every task starts and ends at a falling edge
  task automatic axil_write(input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strb = 4'hF);
    int aw_delay;
    int w_delay;
    // the model runs ahead of the block, which only widens what the fetch check allows
    model_write(addr, data, strb);
    write_open = 1'b1;
    aw_delay = $urandom_range(0, 3);
    w_delay = chance(30) ? aw_delay : $urandom_range(0, 3);
    fork
      begin
        repeat (aw_delay) @(negedge clk_i);
        s_awvalid = 1'b1;
        s_awaddr = addr;
        do @(posedge clk_i); while (!s_awready);
        @(negedge clk_i);
        s_awvalid = 1'b0;
        s_awaddr = 12'($urandom);
      end
      begin
        repeat (w_delay) @(negedge clk_i);
        s_wvalid = 1'b1;
        s_wdata = data;
        s_wstrb = strb;
        do @(posedge clk_i); while (!s_wready);
        @(negedge clk_i);
        s_wvalid = 1'b0;
        s_wdata = $urandom;
        s_wstrb = 4'($urandom);
      end
    join
    repeat ($urandom_range(0, 2)) @(negedge clk_i);
    s_bready = 1'b1;
    do @(posedge clk_i); while (!s_bvalid);
    expect_eq("bresp", s_bresp, RespOkay);
    write_open = 1'b0;
    @(negedge clk_i);
    s_bready = 1'b0;
  endtask

  task automatic axil_read(input logic [11:0] addr, output logic [31:0] data);
    repeat ($urandom_range(0, 2)) @(negedge clk_i);
    s_arvalid = 1'b1;
    s_araddr = addr;
    do @(posedge clk_i); while (!s_arready);
    @(negedge clk_i);
    s_arvalid = 1'b0;
    s_araddr = 12'($urandom);
    repeat ($urandom_range(0, 2)) @(negedge clk_i);
    s_rready = 1'b1;
    do @(posedge clk_i); while (!s_rvalid);
    data = s_rdata;
    expect_eq("rresp", s_rresp, RespOkay);
    @(negedge clk_i);
    s_rready = 1'b0;
  endtask

  task automatic read_check(input logic [11:0] addr);
    logic [31:0] data;
    axil_read(addr, data);
    expect_eq($sformatf("register 0x%03h", addr), data, model_read(addr));
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk_i);
  endtask

  // bursts back to back, for registers whose value the test keeps stable
  task automatic check_all_registers();
    for (int a = 0; a < 12'h140; a += 4) begin
      read_check(12'(a));
    end
  endtask

  // memory: 32-byte beats with injectable error responses
  logic [255:0] mem[logic [34:0]];
  logic [1:0] mem_err[logic [34:0]];

  function automatic logic [255:0] mem_beat(logic [39:0] addr);
    logic [34:0] beat;
    beat = addr[39:5];
    if (mem.exists(beat)) begin
      return mem[beat];
    end
    return {8{addr[39:8], 24'h0}};
  endfunction

  task automatic mem_write_word(input logic [39:0] addr, input logic [31:0] data);
    logic [255:0] beat;
    beat = mem_beat(addr);
    beat[32*addr[4:2]+:32] = data;
    mem[addr[39:5]] = beat;
  endtask

  function automatic logic [1:0] beat_resp(logic [39:0] addr);
    if (mem_err.exists(addr[39:5])) begin
      return mem_err[addr[39:5]];
    end
    return RespOkay;
  endfunction

  typedef struct {
    logic [39:0]        addr;
    int                 beats;
    logic [LidBits-1:0] id;
    longint unsigned    due;
  } read_t;

  read_t rd_queue[$];
  int rd_beat = 0;
  int rd_count = 0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_queue.delete();
      rd_beat = 0;
    end else begin
      if (rd_rsp_valid && rd_rsp_ready) begin
        rd_beat++;
        if (rd_beat == rd_queue[0].beats) begin
          void'(rd_queue.pop_front());
          rd_beat = 0;
        end
      end
      if (rd_req_valid && rd_req_ready) begin
        read_t read;
        read.addr = rd_req.addr;
        read.beats = int'(rd_req.len) + 1;
        read.id = rd_req.id;
        read.due = cycle + $urandom_range(1, latency_max);
        rd_queue.push_back(read);
        rd_count++;
      end
    end
  end

  always @(negedge clk_i) begin
    rd_req_ready <= rst_ni && chance(ready_pct);
    if (!rst_ni) begin
      rd_rsp_valid <= 1'b0;
    end else if (rd_rsp_valid && !rd_rsp_ready) begin
      // hold the beat
    end else if (rd_queue.size() > 0 && cycle >= rd_queue[0].due && chance(80) && !mem_hold) begin
      logic [39:0] addr;
      addr = rd_queue[0].addr + 40'(32 * rd_beat);
      rd_rsp_valid <= 1'b1;
      rd_rsp.data <= mem_beat(addr);
      rd_rsp.resp <= beat_resp(addr);
      rd_rsp.id <= rd_queue[0].id;
      rd_rsp.last <= (rd_beat == rd_queue[0].beats - 1);
    end else begin
      rd_rsp_valid <= 1'b0;
      rd_rsp.data <= {8{$urandom}};
      rd_rsp.resp <= 2'($urandom);
      rd_rsp.id <= LidBits'($urandom);
      rd_rsp.last <= 1'($urandom);
    end
  end

  // descriptors, words as laid out in the descriptor table
  typedef logic [31:0] desc_words_t[16];

  function automatic logic [39:0] dring_base();
    return {m_dring_base_hi[7:0], m_dring_base_lo};
  endfunction

  function automatic logic [39:0] cring_base();
    return {m_cring_base_hi[7:0], m_cring_base_lo};
  endfunction

  function automatic desc_words_t read_desc(logic [39:0] addr);
    desc_words_t words;
    for (int w = 0; w < 16; w++) begin
      logic [255:0] beat;
      beat = mem_beat(addr + 40'(4 * w));
      words[w] = beat[32*((addr[4:2] + w) % 8)+:32];
    end
    return words;
  endfunction

  task automatic write_desc(input logic [39:0] addr, input desc_words_t words);
    for (int w = 0; w < 16; w++) begin
      mem_write_word(addr + 40'(4 * w), words[w]);
    end
  endtask

  function automatic desc_words_t random_desc();
    desc_words_t words;
    int sx;
    int sy;
    int sz;
    int n;
    int mode;
    for (int w = 0; w < 16; w++) words[w] = $urandom;
    mode = $urandom_range(0, 2);
    do begin
      sx = $urandom_range(1, 8);
      sy = $urandom_range(1, 8);
      sz = 17 - sx - sy;
    end while (sz < 1 || sz > 8);
    n = chance(20) ? 131072 : $urandom_range(1, 131072);
    words[0] = (words[0] & 32'hFF00_00F8) | mode | (sx << 8) | (sy << 12) | (sz << 16);
    words[1] = (words[1] & 32'hFFFC_0000) | n;
    words[2] = (words[2] & 32'hFFFC_0000) | $urandom_range(1, n);
    words[3] = (words[3] & 32'hFFFE_0000) | $urandom_range(0, n - 1);
    words[4] = (words[4] & 32'hFFFF_FF80) | $urandom_range(1, 64);
    words[6] = {16'($urandom_range(0, 32768) * -1), 16'($urandom_range(0, 32768) * -1)};
    words[7] = (words[7] & 32'hFFFF_0000) | 16'($urandom_range(0, 63488) - 32768);
    words[10] = words[10] & 32'hFFFF_FFF0;
    words[11] = words[11] & 32'hFFFF_FFF0;
    return words;
  endfunction

  // regions of a descriptor at their largest extent, as half-open byte intervals
  typedef struct {
    longint unsigned start;
    longint unsigned stop;
  } span_t;

  typedef span_t regions_t[6];

  localparam int RegionInput = 0;
  localparam int RegionPageCoord = 1;
  localparam int RegionPageDist = 2;
  localparam int RegionSample = 3;
  localparam int RegionCoord = 4;
  localparam int RegionGroup = 5;
  localparam longint unsigned AddrTop = 64'd1 << 40;
  localparam longint unsigned PageCount = 64'd1 << CFG.page_bits;

  function automatic regions_t desc_regions(desc_words_t w);
    regions_t r;
    longint unsigned n;
    longint unsigned m;
    longint unsigned k;
    n = w[1] & 32'h3FFFF;
    m = w[2] & 32'h3FFFF;
    k = w[4] & 32'h7F;
    for (int i = 0; i < 6; i++) r[i].start = longint'(w[9+i]) << 8;
    r[RegionInput].stop = r[RegionInput].start + (w[0][2] ? 8 * n : 16 * n);
    r[RegionPageCoord].stop = r[RegionPageCoord].start + 128 * PageCount;
    r[RegionPageDist].stop = r[RegionPageDist].start + 64 * PageCount;
    r[RegionSample].stop = r[RegionSample].start + 4 * m;
    r[RegionCoord].stop = r[RegionCoord].start + 8 * m;
    r[RegionGroup].stop = r[RegionGroup].start + ((w[0][1:0] == 0) ? 0 : 4 * m * k);
    return r;
  endfunction

  function automatic bit spans_overlap(span_t a, span_t b);
    return (a.stop > a.start) && (b.stop > b.start) && (a.start < b.stop) && (b.start < a.stop);
  endfunction

  // the new job's input and page regions against the earlier job's page and output regions
  function automatic bit regions_clash(regions_t fresh, regions_t earlier);
    for (int a = RegionInput; a <= RegionPageDist; a++) begin
      for (int b = RegionPageCoord; b <= RegionGroup; b++) begin
        if (spans_overlap(fresh[a], earlier[b])) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit regions_past_top(desc_words_t w);
    regions_t r;
    r = desc_regions(w);
    foreach (r[i]) begin
      if (r[i].stop > AddrTop) return 1'b1;
    end
    return 1'b0;
  endfunction

  // expected status of a descriptor
  function automatic logic [7:0] desc_status(desc_words_t w);
    int mode;
    int sx;
    int sy;
    int sz;
    int n;
    int m;
    int start;
    int k;
    int ox;
    int oy;
    int oz;
    bit ok;
    mode = w[0] & 3;
    sx = (w[0] >> 8) & 15;
    sy = (w[0] >> 12) & 15;
    sz = (w[0] >> 16) & 15;
    n = w[1] & 32'h3FFFF;
    m = w[2] & 32'h3FFFF;
    start = w[3] & 32'h1FFFF;
    k = w[4] & 32'h7F;
    ox = int'($signed(w[6][15:0]));
    oy = int'($signed(w[6][31:16]));
    oz = int'($signed(w[7][15:0]));
    ok = 1;
    if (mode > 2) ok = 0;
    if (sx < 1 || sx > 8 || sy < 1 || sy > 8 || sz < 1 || sz > 8) ok = 0;
    if (sx + sy + sz != 17) ok = 0;
    if (n < 1 || n > 131072) ok = 0;
    if (m < 1 || m > n) ok = 0;
    if (start >= n) ok = 0;
    if (mode != 0 && (k < 1 || k > 64)) ok = 0;
    if (ox < -32768 || ox > 0 || oy < -32768 || oy > 0) ok = 0;
    if (oz < -32768 || oz > 30720) ok = 0;
    if ((w[10] & 15) != 0 || (w[11] & 15) != 0) ok = 0;
    if (regions_past_top(w)) ok = 0;
    return ok ? StatusOk : StatusDescError;
  endfunction

  task automatic check_job(input job_t got, input desc_words_t w, input bit bus_error);
    if (bus_error) begin
      expect_eq("job status", got.status, StatusBusError);
      expect_eq("job tag", got.tag, 0);
      expect_eq("job serial", got.serial, 0);
      return;
    end
    expect_eq("job status", got.status, desc_status(w));
    expect_eq("job mode", got.mode, w[0][1:0]);
    expect_eq("job format", got.format, w[0][2]);
    expect_eq("job sx", got.split.sx, w[0][11:8]);
    expect_eq("job sy", got.split.sy, w[0][15:12]);
    expect_eq("job sz", got.split.sz, w[0][19:16]);
    expect_eq("job scale", $unsigned(got.scale), w[0][31:24]);
    expect_eq("job n", got.n, w[1][17:0]);
    expect_eq("job m", got.m, w[2][17:0]);
    expect_eq("job start", got.start, w[3][16:0]);
    expect_eq("job k", got.k, w[4][6:0]);
    expect_eq("job radius", got.radius_sq, w[5]);
    expect_eq("job ox", $unsigned(got.ox), w[6][15:0]);
    expect_eq("job oy", $unsigned(got.oy), w[6][31:16]);
    expect_eq("job oz", $unsigned(got.oz), w[7][15:0]);
    expect_eq("job tag", got.tag, w[8]);
    expect_eq("job input", got.input_addr, {w[9], 8'h0});
    expect_eq("job page coord", got.page_coord_addr, {w[10], 8'h0});
    expect_eq("job page dist", got.page_dist_addr, {w[11], 8'h0});
    expect_eq("job samples", got.sample_addr, {w[12], 8'h0});
    expect_eq("job coord out", got.coord_out_addr, {w[13], 8'h0});
    expect_eq("job groups", got.group_addr, {w[14], 8'h0});
  endtask

  // fetch monitor: address, conditions and the expected job
  typedef struct {
    desc_words_t words;
    bit          bus_error;
  } expected_job_t;

  expected_job_t expected_jobs[$];
  regions_t held_regions;
  bit held_valid = 1'b0;
  bit smp_seen_busy = 1'b0;
  bit smp_seen_free = 1'b0;
  bit take_prev = 1'b0;
  int serial_jobs = 0;
  int clash_jobs = 0;
  bit fetch_ok_prev = 1'b0;
  bit req_seen_prev = 1'b0;
  bit fetch_inflight = 1'b0;
  bit fetch_open = 1'b0;
  bit aw_open = 1'b0;
  bit w_open = 1'b0;
  bit ar_open = 1'b0;
  int fetch_beats = 0;
  bit fetch_bus_error = 1'b0;
  int dbg_reads = 0;
  logic [39:0] dbg_read_addr;
  bit dbg_read_open = 1'b0;
  bit dbg_answer_pending = 1'b0;

  function automatic bit fetch_allowed();
    return !status.bld_busy && !take_prev && !fetch_open && !m_cpl_error && !fetch_block
        && (m_dring_prod != m_dring_cons)
        && (ring_inc(m_cring_prod, m_cring_size) != m_cring_cons)
        && (!status.smp_busy
            || ring_inc(ring_inc(m_cring_prod, m_cring_size), m_cring_size) != m_cring_cons);
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_ok_prev = 1'b0;
      req_seen_prev = 1'b0;
      fetch_inflight = 1'b0;
      fetch_open = 1'b0;
      aw_open = 1'b0;
      w_open = 1'b0;
      ar_open = 1'b0;
      fetch_beats = 0;
      dbg_read_open = 1'b0;
      held_valid = 1'b0;
      take_prev = 1'b0;
      expected_jobs.delete();
    end else begin
      bit now_ok;
      bit fetch_seen;
      now_ok = fetch_allowed();
      fetch_seen = fetch_open || (rd_req_valid && rd_req.len == LenBits'(FetchLen));

      // a served debug read and a fetch never overlap
      if (dbg_req_valid || (rd_req_valid && rd_req_ready && rd_req.len == 0)) begin
        if (fetch_seen) begin
          fail("debug read served while a descriptor fetch is open");
        end
        if ((status.bld_busy || status.smp_busy || take_prev) && !status.paused) begin
          fail("debug read served while a slot holds a job and nothing is paused");
        end
      end
      if (rd_req_valid && !req_seen_prev && rd_req.len == LenBits'(FetchLen)
          && (dbg_answer_pending || dbg_read_open)) begin
        fail("descriptor fetch started while a debug read is busy");
      end

      // activity reported to the power manager
      if (!write_open) begin
        expect_eq("desc_pending", desc_pending,
                  (m_dring_prod != m_dring_cons) || (rd_req_valid && rd_req.len == LenBits'(FetchLen))
                  || fetch_open || take_prev);
        expect_eq("halted", halted, m_cpl_error);
      end
      if ((aw_open || w_open || ar_open) && !regs_busy) begin
        fail("register access open without regs_busy");
      end
      if (s_awvalid && s_awready) aw_open = 1'b1;
      if (s_wvalid && s_wready) w_open = 1'b1;
      if (s_bvalid && s_bready) begin
        aw_open = 1'b0;
        w_open = 1'b0;
      end
      if (s_arvalid && s_arready) ar_open = 1'b1;
      if (s_rvalid && s_rready) ar_open = 1'b0;

      if (rd_req_valid && !req_seen_prev && rd_req.len == LenBits'(FetchLen)) begin
        if (!fetch_ok_prev) begin
          fail("descriptor fetch started while not allowed");
        end
        if (fetch_inflight) begin
          fail("second descriptor fetch in flight");
        end
      end
      if (rd_req_valid && rd_req_ready) begin
        if (rd_req.len == LenBits'(FetchLen)) begin
          expected_job_t expected;
          expect_eq("fetch address", rd_req.addr, dring_base() + 40'(64 * m_dring_cons));
          expect_eq("fetch id", rd_req.id, 0);
          expected.words = read_desc(rd_req.addr);
          expected.bus_error = (beat_resp(rd_req.addr) != RespOkay)
                            || (beat_resp(rd_req.addr + 32) != RespOkay);
          expected_jobs.push_back(expected);
          fetch_inflight = 1'b1;
          fetch_open = 1'b1;
          fetch_beats = 0;
          smp_seen_busy = 1'b0;
          smp_seen_free = 1'b0;
          m_fetches++;
        end else if (rd_req.len == 0) begin
          dbg_reads++;
          dbg_read_addr = rd_req.addr;
          dbg_read_open = 1'b1;
          if (rd_req.id == 0) begin
            fail("debug read uses the descriptor id");
          end
        end else begin
          fail($sformatf("unexpected read length %0d", rd_req.len));
        end
      end
      req_seen_prev = rd_req_valid && !rd_req_ready;

      if (rd_rsp_valid && rd_rsp_ready && rd_rsp.id != 0) begin
        dbg_read_open = 1'b0;
      end

      // the consumer index advances when the last beat arrives
      if (rd_rsp_valid && rd_rsp_ready && fetch_inflight && rd_rsp.id == 0) begin
        fetch_beats++;
        if (fetch_beats == 2) begin
          fetch_inflight = 1'b0;
          m_dring_cons = ring_inc(m_dring_cons, m_dring_size);
          if (expected_jobs[$].bus_error) begin
            m_fetch_error = 1'b1;
          end
        end
      end

      // the sample slot as the region check may have seen it
      if (fetch_open) begin
        if (status.smp_busy) smp_seen_busy = 1'b1;
        else smp_seen_free = 1'b1;
      end

      // job handed over, with the region rule against the last job handed
      take_prev = job_valid && job_ready;
      if (job_valid && job_ready) begin
        if (expected_jobs.size() == 0) begin
          fail("job without a fetch");
        end else begin
          expected_job_t expected;
          bit checked;
          bit clash;
          expected = expected_jobs.pop_front();
          check_job(job, expected.words, expected.bus_error);
          m_job_tag = expected.bus_error ? 0 : expected.words[8];
          checked = !expected.bus_error && desc_status(expected.words) == StatusOk;
          clash = checked && held_valid
               && regions_clash(desc_regions(expected.words), held_regions);
          if (clash) clash_jobs++;
          if (clash && smp_seen_busy && !smp_seen_free) begin
            expect_eq("serial with a clash behind a busy sample slot", job.serial, 1);
          end else if (!clash || !smp_seen_busy) begin
            expect_eq("serial without a clash or with the sample slot free", job.serial, 0);
          end
          if (job.serial) serial_jobs++;
          held_valid = checked;
          if (checked) held_regions = desc_regions(expected.words);
        end
        fetch_open = 1'b0;
        m_jobs++;
      end

      // completion record, and the bus error registers of a job that passed its checks
      if (cpl_done) begin
        expect_eq("completion address", cpl_addr, cring_base() + 40'(32 * m_cring_prod));
        if (cpl.status != StatusDescError
            && !(cpl.status == StatusBusError && cpl.client == ClientDesc)) begin
          if (cpl_buserr.valid) begin
            m_bus_err = cpl_buserr;
          end else if (cpl_err) begin
            m_bus_err.valid = 1'b1;
            m_bus_err.client = ClientOut;
            m_bus_err.resp = cpl_resp;
            m_bus_err.addr = cring_base() + 40'(32 * m_cring_prod);
          end else begin
            m_bus_err = '0;
          end
        end
        m_cpls++;
        if (cpl_err) begin
          m_cpl_error = 1'b1;
          m_cpl_err_tag = cpl.tag;
          m_cpl_err_status = {21'b0, cpl.client, cpl.status};
        end else begin
          m_cring_prod = ring_inc(m_cring_prod, m_cring_size);
        end
      end

      fetch_ok_prev = now_ok;
    end
  end

  // sequencer model: a build slot and a sample slot, records in order
  job_t     seq_job;
  job_t     bld_job;
  job_t     smp_job;
  bit       seq_taken = 1'b0;
  bit       bld_full = 1'b0;
  bit       bld_started = 1'b0;
  bit       smp_full = 1'b0;
  bit       smp_record = 1'b0;
  int       bld_count = 0;
  int       bld_wait = 0;
  int       smp_count = 0;
  int       buserr_pct = 0;     // records of checked jobs that carry a first bus error
  bit       status_free = 1'b0; // the test drives the status record itself
  bit       bld_hold = 1'b0;    // keeps the build slot's job from handing off
  bit       seq_freeze = 1'b0;  // holds both slots and takes no job
  bus_err_t buserr_queue[$];    // first bus error of the next checked records

  assign job_active = status.active;

  always @(posedge clk_i) begin
    if (job_valid && job_ready) begin
      seq_job <= job;
      seq_taken <= 1'b1;
    end else begin
      seq_taken <= 1'b0;
    end
  end

  task automatic send_record();
    bit checked;
    bit write_error;
    bus_err_t first;
    checked = (smp_job.status == StatusOk);
    first = '0;
    if (checked && buserr_queue.size() > 0) begin
      first = buserr_queue.pop_front();
    end else if (checked && chance(buserr_pct)) begin
      first.valid = 1'b1;
      first.client = client_e'($urandom_range(1, 6));
      first.resp = chance(50) ? RespSlvErr : RespDecErr;
      first.addr = {8'($urandom), $urandom};
    end
    write_error = (cpl_err_queue.size() > 0) ? cpl_err_queue.pop_front() : 1'b0;
    cpl_done <= 1'b1;
    cpl_err <= write_error;
    cpl_resp <= !write_error ? RespOkay : chance(50) ? RespSlvErr : RespDecErr;
    cpl_buserr <= first;
    cpl.tag <= smp_job.tag;
    cpl.status <= first.valid ? StatusBusError : smp_job.status;
    cpl.client <= first.valid ? 3'(first.client)
                : (smp_job.status == StatusBusError) ? 3'(ClientDesc) : 3'($urandom);
    cpl.cycles <= $urandom;
    cpl.err_addr <= first.valid ? first.addr[31:0] : '0;
    smp_record = 1'b1;
  endtask

  always @(negedge clk_i) begin
    if (!rst_ni) begin
      job_ready <= 1'b0;
      cpl_done <= 1'b0;
      cpl_err <= 1'b0;
      bld_full = 1'b0;
      bld_started = 1'b0;
      smp_full = 1'b0;
      smp_record = 1'b0;
      if (!status_free) status = '0;
    end else begin
      // the record of the last cycle ends the sample slot's job
      if (cpl_done) begin
        smp_full = 1'b0;
        smp_record = 1'b0;
      end
      cpl_done <= 1'b0;
      cpl_err <= 1'b0;
      cpl_buserr <= '0;
      cpl_resp <= 2'($urandom);

      if (seq_taken) begin
        bld_full = 1'b1;
        bld_started = 1'b0;
        bld_job = seq_job;
        bld_count = $urandom_range(hold_min, hold_max);
        bld_wait = start_delay;
      end

      // build slot: start, build, then hand off to a free sample slot unless halted
      if (bld_full && !seq_freeze) begin
        if (bld_wait > 0) begin
          bld_wait--;
        end else if (!bld_started && !(bld_job.serial && smp_full)) begin
          bld_started = 1'b1;
        end else if (bld_started && bld_count > 0) begin
          bld_count--;
        end else if (bld_started && !smp_full && !halted && !bld_hold) begin
          smp_full = 1'b1;
          smp_job = bld_job;
          smp_count = $urandom_range(hold_min, hold_max);
          bld_full = 1'b0;
        end
      end

      // sample slot
      if (smp_full && !smp_record && !seq_hold && !seq_freeze) begin
        if (smp_count > 0) begin
          smp_count--;
        end else begin
          send_record();
        end
      end

      if (!status_free) begin
        status.bld_busy = bld_full;
        status.smp_busy = smp_full;
        status.bld_serial = bld_full && !bld_started && bld_job.serial;
        status.bld_phase = !bld_full ? PhaseIdle : (!bld_started || bld_count == 0) ? PhaseWait
                         : PhaseBuild;
        status.active = smp_full || (bld_full && bld_started);
        status.phase = smp_full ? PhaseSample : status.active ? PhaseBuild : PhaseIdle;
        status.paused = paused;
        if (smp_full) status.tag = smp_job.tag;
        else if (bld_full && bld_started) status.tag = bld_job.tag;
        if (bld_full) status.bld_tag = bld_job.tag;
        if (smp_full) status.dbg_dist_addr = smp_job.page_dist_addr;
      end

      job_ready <= !bld_full && !seq_taken && chance(ready_pct) && !job_hold && !seq_freeze;
    end
  end

  // debug responders for the build and max units
  int dbg_unit_requests = 0;
  dbg_req_t dbg_last_req;
  int dbg_answer_delay = 0;
  dbg_data_t dbg_expected_data;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dbg_answer_pending = 1'b0;
    end else if (dbg_req_valid) begin
      dbg_unit_requests++;
      dbg_last_req = dbg_req;
      if (dbg_req.table_sel > DbgLeaf) begin
        fail("debug request for a table no unit owns");
      end
      dbg_answer_pending = 1'b1;
      dbg_answer_delay = $urandom_range(dbg_delay_min, dbg_delay_max);
    end
  end

  always @(negedge clk_i) begin
    dbg_build_valid <= 1'b0;
    dbg_max_valid <= 1'b0;
    dbg_build_data <= {$urandom, $urandom, $urandom};
    dbg_max_data <= {$urandom, $urandom, $urandom};
    if (dbg_answer_pending && rst_ni) begin
      if (dbg_answer_delay > 0) begin
        dbg_answer_delay--;
      end else begin
        dbg_expected_data = {$urandom, $urandom, $urandom};
        if (dbg_last_req.table_sel <= DbgPageBox) begin
          dbg_build_valid <= 1'b1;
          dbg_build_data <= dbg_expected_data;
        end else begin
          dbg_max_valid <= 1'b1;
          dbg_max_data <= dbg_expected_data;
        end
        dbg_answer_pending = 1'b0;
      end
    end
  end

  // output monitors
  int abort_pulses = 0;
  int resume_pulses = 0;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (abort) abort_pulses++;
      if (resume) resume_pulses++;
      if (!write_open) begin
        expect_eq("checkpoint valid", checkpoint_valid, m_checkpoint[31]);
        expect_eq("checkpoint", checkpoint, m_checkpoint[17:0]);
      end
      if (rd_rsp_ready !== 1'b1) fail("read data not accepted");
    end
  end

  // no port takes a transfer while in reset or stopped
  always @(posedge clk_i) begin
    if (!rst_ni || qstopped) begin
      if (s_awready || s_wready || s_arready) begin
        fail("register slave ready in reset or while stopped");
      end
    end
    if (!rst_ni && (rd_req_valid || job_valid || s_bvalid || s_rvalid || dbg_req_valid)) begin
      fail("output valid during reset");
    end
  end

  // helpers
  task automatic do_reset();
    @(negedge clk_i);
    rst_ni = 1'b0;
    s_awvalid = 1'b0;
    s_wvalid = 1'b0;
    s_arvalid = 1'b0;
    s_bready = 1'b0;
    s_rready = 1'b0;
    model_reset();
    repeat (4) @(negedge clk_i);
    rst_ni = 1'b1;
  endtask

  task automatic setup_rings(input logic [39:0] dbase, input int dsize, input logic [39:0] cbase,
                             input int csize);
    axil_write(RegDringBaseLo, dbase[31:0]);
    axil_write(RegDringBaseHi, {24'b0, dbase[39:32]});
    axil_write(RegDringSize, dsize);
    axil_write(RegCringBaseLo, cbase[31:0]);
    axil_write(RegCringBaseHi, {24'b0, cbase[39:32]});
    axil_write(RegCringSize, csize);
  endtask

  function automatic logic [39:0] random_base(int align_bits);
    logic [39:0] base;
    base = {8'($urandom), $urandom};
    base = base & ~((40'd1 << align_bits) - 1);
    return base;
  endfunction

  // host side of the descriptor ring
  logic [31:0] h_prod = 0;

  task automatic post_desc(input desc_words_t words);
    write_desc(dring_base() + 40'(64 * h_prod), words);
    h_prod = ring_inc(h_prod, m_dring_size);
    axil_write(RegDringProd, h_prod);
  endtask

  function automatic int dring_free();
    int used;
    used = (int'(h_prod) - int'(m_dring_cons) + int'(m_dring_size)) % int'(m_dring_size);
    return int'(m_dring_size) - 1 - used;
  endfunction

  task automatic wait_for(input string what, ref int counter, input int target,
                          input int limit = 5000);
    int cycles;
    cycles = 0;
    while (counter < target) begin
      @(negedge clk_i);
      cycles++;
      if (cycles > limit) begin
        fail($sformatf("timed out waiting for %s (%0d of %0d)", what, counter, target));
        return;
      end
    end
  endtask

  task automatic consume_all();
    axil_write(RegCringCons, m_cring_prod);
  endtask

  task automatic wait_quiet();
    int cycles;
    cycles = 0;
    while (bld_full || smp_full || seq_taken || fetch_inflight || fetch_open || job_valid
           || rd_queue.size() > 0) begin
      @(negedge clk_i);
      if (++cycles > 5000) begin
        fail("block did not go quiet");
        return;
      end
    end
    idle(4);
  endtask

  task automatic wait_dbg_done(output logic [31:0] status);
    int polls;
    polls = 0;
    do begin
      axil_read(RegDbgStatus, status);
      polls++;
    end while (status[0] && polls < 200);
    if (status[0]) fail("debug read never finished");
  endtask

  `include "tb_hfps_regs_tests.svh"

  initial begin
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "reset_values";
    end
    model_reset();
    m_aborts = 0;
    m_resumes = 0;
    m_fetches = 0;
    m_jobs = 0;
    m_cpls = 0;
    do_reset();
    run_test(test_name);
    idle(20);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
/* verilator coverage_on */
