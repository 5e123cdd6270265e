module tb_gate_overlap;
  import tb_pkg::*;

  localparam int ID_BITS = hfps_pkg::CFG.id_bits;
  localparam int ADDR_BITS = hfps_pkg::CFG.addr_bits;
  localparam int DATA_BITS = hfps_pkg::CFG.data_bits;
  localparam int CLIENT_SHIFT = ID_BITS - 3;
  localparam longint unsigned PAGE_COUNT = longint'(1) << hfps_pkg::CFG.page_bits;

  localparam int JOBS = 2;
  localparam int REGIONS = 6;
  localparam int RING_SLOTS = 4;
  localparam longint unsigned DRING_BASE = 40'h00_0010_0000;
  localparam longint unsigned CRING_BASE = 40'h00_0018_0000;
  localparam longint unsigned JOB_AREA = 40'h01_0000_0000;
  localparam int unsigned POISON = 32'hDEAD_BEEF;
  localparam longint unsigned TIMEOUT_CYCLES = 400_000;
  localparam int POLL_GAP = 48;

  // region order of the table in the interface specification
  localparam int R_INPUT = 0;
  localparam int R_PAGE_COORD = 1;
  localparam int R_PAGE_DIST = 2;
  localparam int R_SAMPLE = 3;
  localparam int R_COORD = 4;
  localparam int R_GROUP = 5;

  logic clk = 0;
  logic rst_n;

  always #5 clk = ~clk;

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
  logic qacceptn, qdeny, qactive;

  hfps_top u_dut (
    .clk_i(clk),
    .rst_ni(rst_n),
    .test_en_i(1'b0),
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
    .qreqn_i(1'b1),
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

  longint unsigned cycle = 0;
  int errors = 0;
  int checks = 0;
  bit released = 0;
  bit finished = 0;

  always @(posedge clk) cycle++;

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  function automatic void check(bit ok, string message);
    checks++;
    if (!ok) fail(message);
  endfunction

  task automatic finish();
    int total = errors + u_host.errors + u_dram.protocol_errors;
    finished = 1;
    $display("test gate_overlap: %0d checks, %0d errors, %0d cycles", checks, total, cycle);
    if (total == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  endtask

  always @(posedge clk) begin
    if (cycle > TIMEOUT_CYCLES && !finished) begin
      fail($sformatf("watchdog: still running after %0d cycles", cycle));
      finish();
    end
  end

  // jobs and their regions

  job_t jobs[JOBS];
  longint unsigned low[JOBS][REGIONS];
  longint unsigned high[JOBS][REGIONS];
  int unsigned past_end[JOBS][REGIONS];

  function automatic string region_name(int region);
    case (region)
      R_INPUT: return "input array";
      R_PAGE_COORD: return "page coordinates";
      R_PAGE_DIST: return "page distances";
      R_SAMPLE: return "sample list";
      R_COORD: return "sample coordinates";
      default: return "group table";
    endcase
  endfunction

  function automatic void set_regions(int j);
    job_t job = jobs[j];
    longint unsigned sizes[REGIONS];
    sizes[R_INPUT] = longint'(job.n) * (job.format == FMT_FP32 ? 16 : 8);
    sizes[R_PAGE_COORD] = 128 * PAGE_COUNT;
    sizes[R_PAGE_DIST] = 64 * PAGE_COUNT;
    sizes[R_SAMPLE] = 4 * longint'(job.m);
    sizes[R_COORD] = 8 * longint'(job.m);
    sizes[R_GROUP] = job.mode == MODE_FPS ? 0 : 4 * longint'(job.m) * job.k;
    low[j][R_INPUT] = job.input_addr;
    low[j][R_PAGE_COORD] = job.page_coord_addr;
    low[j][R_PAGE_DIST] = job.page_dist_addr;
    low[j][R_SAMPLE] = job.sample_addr;
    low[j][R_COORD] = job.coord_addr;
    low[j][R_GROUP] = job.group_addr;
    for (int r = 0; r < REGIONS; r++) high[j][r] = low[j][r] + sizes[r];
  endfunction

  function automatic bit overlaps(int a, int ra, int b, int rb);
    return low[a][ra] < high[b][rb] && low[b][rb] < high[a][ra];
  endfunction

  // the job and region that hold an address, -1 for neither
  function automatic void locate(longint unsigned addr, output int job, output int region);
    job = -1;
    region = -1;
    for (int j = 0; j < JOBS; j++)
      for (int r = 0; r < REGIONS; r++)
        if (addr >= low[j][r] && addr < high[j][r]) begin
          job = j;
          region = r;
        end
  endfunction

  // port events per job, as cycle numbers with zero for none

  longint unsigned fetch_ar[JOBS];
  longint unsigned first_input_ar[JOBS];
  longint unsigned last_input_ar[JOBS];
  longint unsigned first_build_aw[JOBS];
  longint unsigned last_build_b[JOBS];
  longint unsigned first_sample_access[JOBS];
  longint unsigned last_sample_list_aw[JOBS];
  longint unsigned last_output_b[JOBS];
  longint unsigned record_aw[JOBS];
  longint unsigned record_b[JOBS];
  int record_writes[JOBS];
  int stray_accesses = 0;

  typedef struct {
    longint unsigned addr;
    int client;
  } write_t;

  write_t writes_open[int][$];

  function automatic void note_first(ref longint unsigned slot);
    if (slot == 0) slot = cycle;
  endfunction

  function automatic void stray(string kind, int client, longint unsigned addr);
    stray_accesses++;
    fail($sformatf("%s of client %0d at %h lies in no region that client may use", kind, client,
                   addr));
  endfunction

  // a burst may run into the beat that holds the region's end, with strobes off past it
  function automatic bit fits(int j, int r, longint unsigned addr, int beats);
    return addr + 32 * beats <= (high[j][r] + 31) / 32 * 32;
  endfunction

  function automatic void on_read(int client, longint unsigned addr, int beats);
    int j, r;
    if (client == CL_DESC) begin
      longint unsigned slot = (addr - DRING_BASE) / 64;
      if (addr >= DRING_BASE && addr < DRING_BASE + 64 * RING_SLOTS && slot < JOBS) note_first(fetch_ar[slot]);
      else stray("read", client, addr);
      return;
    end
    locate(addr, j, r);
    if (j >= 0 && !fits(j, r, addr, beats)) begin
      stray("read burst end", client, addr + 32 * beats);
      return;
    end
    case (client)
      CL_INGEST: begin
        if (r != R_INPUT) begin
          stray("read", client, addr);
          return;
        end
        note_first(first_input_ar[j]);
        last_input_ar[j] = cycle;
      end
      CL_FILL: begin
        if (!(r inside {R_PAGE_COORD, R_PAGE_DIST})) begin
          stray("read", client, addr);
          return;
        end
        note_first(first_sample_access[j]);
      end
      CL_READBACK: begin
        if (r != R_COORD || jobs[j].mode == MODE_FPS) begin
          stray("read", client, addr);
          return;
        end
        note_first(first_sample_access[j]);
      end
      default: stray("read", client, addr);
    endcase
  endfunction

  function automatic void on_write(int client, longint unsigned addr, int beats);
    int j, r;
    if (client == CL_OUT && addr >= CRING_BASE && addr < CRING_BASE + 32 * RING_SLOTS) begin
      longint unsigned slot = (addr - CRING_BASE) / 32;
      if (slot < JOBS && addr % 32 == 0) begin
        note_first(record_aw[slot]);
        record_writes[slot]++;
      end else begin
        stray("write", client, addr);
      end
      return;
    end
    locate(addr, j, r);
    if (j >= 0 && !fits(j, r, addr, beats)) begin
      stray("write burst end", client, addr + 32 * beats);
      return;
    end
    case (client)
      CL_BUILD: begin
        if (!(r inside {R_PAGE_COORD, R_PAGE_DIST})) stray("write", client, addr);
        else note_first(first_build_aw[j]);
      end
      CL_WRITEBACK: begin
        if (r != R_PAGE_DIST) stray("write", client, addr);
        else note_first(first_sample_access[j]);
      end
      CL_OUT: begin
        if (!(r inside {R_SAMPLE, R_COORD, R_GROUP})) begin
          stray("write", client, addr);
          return;
        end
        note_first(first_sample_access[j]);
        if (r == R_SAMPLE) last_sample_list_aw[j] = cycle;
      end
      default: stray("write", client, addr);
    endcase
  endfunction

  function automatic void on_response(write_t write);
    int j, r;
    if (write.client == CL_OUT && write.addr >= CRING_BASE && write.addr < CRING_BASE + 32 * RING_SLOTS) begin
      longint unsigned slot = (write.addr - CRING_BASE) / 32;
      if (slot < JOBS) record_b[slot] = cycle;
      return;
    end
    locate(write.addr, j, r);
    if (j < 0) return;
    if (write.client == CL_BUILD) last_build_b[j] = cycle;
    if (write.client == CL_OUT) last_output_b[j] = cycle;
  endfunction

  always @(posedge clk) begin
    if (released) begin
      if (m_axi_arvalid === 1'b1 && m_axi_arready === 1'b1)
        on_read(int'(m_axi_arid >> CLIENT_SHIFT), longint'(m_axi_araddr), int'(m_axi_arlen) + 1);
      if (m_axi_awvalid === 1'b1 && m_axi_awready === 1'b1) begin
        write_t write;
        write.addr = longint'(m_axi_awaddr);
        write.client = int'(m_axi_awid >> CLIENT_SHIFT);
        writes_open[int'(m_axi_awid)].push_back(write);
        on_write(write.client, write.addr, int'(m_axi_awlen) + 1);
      end
      if (m_axi_bvalid === 1'b1 && m_axi_bready === 1'b1) begin
        if (!writes_open.exists(int'(m_axi_bid)) || writes_open[int'(m_axi_bid)].size() == 0) begin
          fail($sformatf("write response of ID %h with no write open", m_axi_bid));
        end else begin
          check(m_axi_bresp == 2'b00, $sformatf("write response %b", m_axi_bresp));
          on_response(writes_open[int'(m_axi_bid)].pop_front());
        end
      end
    end
  end

  // control outputs known from the third edge after the release
  int edges_after_reset = 0;
  bit unknown_seen = 0;

  always @(posedge clk) begin
    if (released) begin
      if (edges_after_reset >= 2 && !unknown_seen &&
          $isunknown({irq, qacceptn, qdeny, qactive, s_axil_awready, s_axil_wready,
                      s_axil_arready, s_axil_bvalid, s_axil_rvalid, m_axi_arvalid, m_axi_awvalid,
                      m_axi_wvalid, m_axi_rready, m_axi_bready})) begin
        unknown_seen = 1;
        fail("a control output of the block is unknown");
      end
      edges_after_reset++;
    end
  end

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
    check(value === expected, $sformatf("%s reads %h, expected %h", name, value, expected));
  endtask

  // setup

  task automatic make_job(int j, int mode, int format, int n, int m, int k, int sx, int sy, int sz,
                          int unsigned scene_seed);
    job_t job = jobs[j];
    check(tb_scene_make(SCENE_STREET, n, longint'(scene_seed), format) == 0,
          $sformatf("street scene of %0d points could not be made", n));
    tb_scene_load(job.input_addr);
    job.mode = mode;
    job.format = format;
    job.n = n;
    job.m = m;
    job.k = k;
    job.sx = sx;
    job.sy = sy;
    job.sz = sz;
    job.scale = tb_scene_scale();
    job.ox = tb_scene_origin(0);
    job.oy = tb_scene_origin(1);
    job.oz = tb_scene_origin(2);
    job.start = tb_scene_start_hint();
    job.radius2 = tb_scene_radius2_hint();
    jobs[j] = job;
    set_regions(j);
  endtask

  // The later job's input array starts where the earlier group table ends and its page
  // distance region ends where the earlier page coordinate region starts. Regions that only
  // meet do not overlap, so the region rule must let the later job build at once.
  task automatic place_jobs();
    jobs[0].tag = 32'h6A7E_0A01;
    jobs[0].input_addr = JOB_AREA;
    jobs[0].page_coord_addr = JOB_AREA + 40'h0040_0000;
    jobs[0].page_dist_addr = JOB_AREA + 40'h0080_0000;
    jobs[0].sample_addr = JOB_AREA + 40'h00C0_0000;
    jobs[0].coord_addr = JOB_AREA + 40'h00C1_0000;
    jobs[0].group_addr = JOB_AREA + 40'h00C2_0000;
    make_job(0, MODE_KNN, FMT_FP32, 300, 24, 8, 7, 7, 3, 11);

    jobs[1].tag = 32'h6A7E_0B02;
    jobs[1].input_addr = high[0][R_GROUP];
    jobs[1].page_coord_addr = JOB_AREA + 40'h0100_0000;
    jobs[1].page_dist_addr = jobs[0].page_coord_addr - 64 * PAGE_COUNT;
    jobs[1].sample_addr = JOB_AREA + 40'h00C3_0000;
    jobs[1].coord_addr = JOB_AREA + 40'h00C4_0000;
    jobs[1].group_addr = JOB_AREA + 40'h00C5_0000;
    make_job(1, MODE_FPS, FMT_INT16, 240, 20, 8, 8, 8, 1, 12);

    for (int rb = R_INPUT; rb <= R_PAGE_DIST; rb++)
      for (int ra = R_PAGE_COORD; ra < REGIONS; ra++)
        check(!overlaps(1, rb, 0, ra), $sformatf("setup: the later %s overlaps the earlier %s",
                                                 region_name(rb), region_name(ra)));
    check(high[1][R_PAGE_DIST] == low[0][R_PAGE_COORD] && low[1][R_INPUT] == high[0][R_GROUP],
          "setup: the meeting regions are not placed");

    // outputs start poisoned, and the word after each array is kept to show it untouched
    for (int j = 0; j < JOBS; j++) begin
      for (int r = R_SAMPLE; r < REGIONS; r++) begin
        if (high[j][r] == low[j][r]) continue;
        dram_fill(low[j][r], high[j][r] - low[j][r], POISON);
        past_end[j][r] = dram_read32(high[j][r]);
      end
    end
  endtask

  task automatic post_jobs();
    for (int j = 0; j < JOBS; j++)
      for (int word = 0; word < 16; word++)
        dram_write32(DRING_BASE + 64 * j + 4 * word, desc_word(jobs[j], word));
    reg_write(REG_DRING_BASE_LO, DRING_BASE[31:0]);
    reg_write(REG_DRING_BASE_HI, 32'(DRING_BASE[39:32]));
    reg_write(REG_DRING_SIZE, RING_SLOTS);
    reg_write(REG_CRING_BASE_LO, CRING_BASE[31:0]);
    reg_write(REG_CRING_BASE_HI, 32'(CRING_BASE[39:32]));
    reg_write(REG_CRING_SIZE, RING_SLOTS);
    reg_write(REG_IRQ_ENABLE, 32'h1);
    reg_write(REG_DRING_PROD, JOBS);
  endtask

  // While both slots hold a job, which is the earlier one sampling and the later one in its
  // build slot, the two tag registers must name them. STATUS is read before and after the
  // tags, because with two jobs only the slots cannot change between two such reads.
  bit seen_both = 0;
  bit seen_wait = 0;
  int polls = 0;

  task automatic wait_records();
    logic [31:0] status, status_after, job_tag, build_tag, prod;
    forever begin
      reg_read(REG_STATUS, status);
      polls++;
      if (status[ST_REGION_WAIT] && !seen_wait) begin
        seen_wait = 1;
        fail($sformatf("STATUS %h: the later job waits under the region rule", status));
      end
      if (status[ST_BUILD_BUSY] && status[ST_SAMPLE_BUSY]) begin
        reg_read(REG_JOB_TAG, job_tag);
        reg_read(REG_BUILD_TAG, build_tag);
        reg_read(REG_STATUS, status_after);
        if (status_after[ST_BUILD_BUSY] && status_after[ST_SAMPLE_BUSY]) begin
          seen_both = 1;
          check(job_tag == jobs[0].tag && build_tag == jobs[1].tag,
                $sformatf("with both slots busy JOB_TAG reads %h and BUILD_TAG %h", job_tag,
                          build_tag));
        end
      end
      reg_read(REG_CRING_PROD, prod);
      if (prod[15:0] == JOBS) break;
      repeat (POLL_GAP) @(posedge clk);
    end
  endtask

  // checks against the model

  function automatic cpl_t read_record(int slot);
    cpl_t cpl;
    longint unsigned addr = CRING_BASE + 32 * longint'(slot);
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

  task automatic check_job(int j);
    job_t job = jobs[j];
    cpl_t cpl = read_record(j);
    string label = $sformatf("job %0d (tag %h)", j, job.tag);
    int expected;
    int bad_samples = 0;
    int bad_coords = 0;
    int bad_groups = 0;
    longint unsigned shortest, longest;

    void'(tb_ref_ingest_dram(job.input_addr, job.n, job.format, job.scale, job.ox, job.oy, job.oz));
    expected = tb_ref_expected_status(DRING_BASE + 64 * j);
    check(expected == STS_OK || expected == STS_OK_DROPS,
          $sformatf("%s: the model expects status %0d for a job meant to complete", label, expected));

    // record words
    check(cpl.tag == job.tag, $sformatf("%s: record slot %0d has tag %h", label, j, cpl.tag));
    check(cpl.status == expected, $sformatf("%s: status %0d (%s), model %0d (%s)", label,
                                            cpl.status, status_name(cpl.status), expected,
                                            status_name(expected)));
    check(cpl.admitted == ref_admitted_count() && cpl.crop == ref_crop_drops() &&
          cpl.nan == ref_nan_drops(),
          $sformatf("%s: counts %0d/%0d/%0d, model %0d/%0d/%0d", label, cpl.admitted, cpl.crop,
                    cpl.nan, ref_admitted_count(), ref_crop_drops(), ref_nan_drops()));
    check(cpl.samples == job.m, $sformatf("%s: %0d samples written, expected %0d", label,
                                          cpl.samples, job.m));
    check(cpl.err_addr == 0, $sformatf("%s: word 7 is %h", label, cpl.err_addr));

    // The job starts after its descriptor read and before its first input read, and commits
    // after its last output response and before its record response.
    shortest = last_output_b[j] - first_input_ar[j];
    longest = record_b[j] - fetch_ar[j];
    check(cpl.cycles >= shortest && cpl.cycles <= longest,
          $sformatf("%s: record cycle count %0d outside %0d to %0d from the ports", label,
                    cpl.cycles, shortest, longest));

    // outputs
    if (ref_fps(job.start, job.m) != 0) begin
      fail($sformatf("%s: the model refuses start %0d and M %0d", label, job.start, job.m));
      return;
    end
    for (int s = 0; s < job.m; s++) begin
      int unsigned index = ref_sample(s);
      logic [15:0] x = 16'(int'(ref_coord(index, 0)) + job.ox);
      logic [15:0] y = 16'(int'(ref_coord(index, 1)) + job.oy);
      logic [15:0] z = 16'(int'(ref_coord(index, 2)) + job.oz);
      int unsigned got = dram_read32(job.sample_addr + 4 * longint'(s));
      logic [63:0] record = dram_read64(job.coord_addr + 8 * longint'(s));
      if (got != index) begin
        bad_samples++;
        fail($sformatf("%s: sample %0d is index %0d, model %0d", label, s, got, index));
      end
      if (record !== {16'd0, z, y, x}) begin
        bad_coords++;
        fail($sformatf("%s: sample coordinate %0d is %h, model %h", label, s, record,
                       {16'd0, z, y, x}));
      end
    end
    if (job.mode != MODE_FPS) begin
      if (job.mode == MODE_BALL) void'(ref_ball(job.radius2, job.k));
      else void'(ref_knn(job.k));
      for (int s = 0; s < job.m; s++) begin
        for (int slot = 0; slot < job.k; slot++) begin
          int unsigned got = dram_read32(job.group_addr + 4 * (longint'(s) * job.k + slot));
          if (got != ref_group(s, slot)) begin
            bad_groups++;
            if (bad_groups <= 8)
              fail($sformatf("%s: group row %0d slot %0d is %0d, model %0d", label, s, slot, got,
                             ref_group(s, slot)));
          end
        end
      end
    end
    check(bad_samples == 0 && bad_coords == 0 && bad_groups == 0,
          $sformatf("%s: %0d samples, %0d coordinates and %0d group entries differ from the model",
                    label, bad_samples, bad_coords, bad_groups));
    for (int r = R_SAMPLE; r < REGIONS; r++)
      if (high[j][r] > low[j][r])
        check(dram_read32(high[j][r]) == past_end[j][r],
              $sformatf("%s: the word after the %s changed", label, region_name(r)));
    $display("%s: status %0d, %0d admitted, %0d samples%s checked, %0d cycles", label, cpl.status,
             cpl.admitted, job.m, job.mode == MODE_FPS ? "" : $sformatf(" and %0d group entries",
             job.m * job.k), cpl.cycles);
  endtask

  // the overlap and the record order, from the memory port
  task automatic check_overlap();
    for (int j = 0; j < JOBS; j++) begin
      $display("job %0d: fetch %0d, input reads %0d to %0d, build writes from %0d, last build response %0d, first sampling access %0d, last sample list write %0d, last output response %0d, record %0d, response %0d",
               j, fetch_ar[j], first_input_ar[j], last_input_ar[j], first_build_aw[j],
               last_build_b[j], first_sample_access[j], last_sample_list_aw[j], last_output_b[j],
               record_aw[j], record_b[j]);
      check(record_writes[j] == 1, $sformatf("job %0d: %0d record writes", j, record_writes[j]));
      check(fetch_ar[j] != 0 && first_input_ar[j] != 0 && first_build_aw[j] != 0 &&
            last_build_b[j] != 0 && first_sample_access[j] != 0 && last_sample_list_aw[j] != 0 &&
            last_output_b[j] != 0 && record_b[j] != 0,
            $sformatf("job %0d: a step of the job was never seen on the memory port", j));
    end
    check(stray_accesses == 0, $sformatf("%0d accesses outside the jobs' regions", stray_accesses));
    check(record_aw[0] < record_aw[1] && record_b[0] < record_aw[1],
          "the later record was presented before the earlier one had its response");
    check(fetch_ar[1] > last_build_b[0],
          "the later descriptor was read before the earlier build had its last response");
    check(first_input_ar[1] < record_aw[0],
          $sformatf("no overlap: the later job's first input read at %0d, the earlier record at %0d",
                    first_input_ar[1], record_aw[0]));
    check(last_build_b[1] < last_sample_list_aw[0],
          $sformatf("the later build ended at %0d, after the earlier job's last sample list write at %0d",
                    last_build_b[1], last_sample_list_aw[0]));
    check(first_sample_access[1] > record_b[0],
          "the later job sampled before the earlier record had its response");
    check(seen_both, $sformatf("STATUS never showed both slots busy in %0d reads", polls));
    $display("overlap: later input reads began %0d cycles before the earlier record, its build ended %0d cycles before it",
             record_aw[0] - first_input_ar[1], longint'(record_aw[0]) - longint'(last_build_b[1]));
  endtask

  task automatic check_registers();
    reg_expect(REG_CRING_PROD, JOBS, "CRING_PROD");
    reg_expect(REG_DRING_CONS, JOBS, "DRING_CONS");
    reg_expect(REG_STATUS, 32'h0, "STATUS");
    reg_expect(REG_JOB_TAG, jobs[1].tag, "JOB_TAG");
    reg_expect(REG_BUILD_TAG, jobs[1].tag, "BUILD_TAG");
    reg_expect(REG_ITERATION, jobs[1].m - 1, "ITERATION");
    reg_expect(REG_BUSERR_INFO, 32'h0, "BUSERR_INFO");
    reg_expect(REG_IRQ_STATUS, 32'h1, "IRQ_STATUS");
    check(irq === 1'b1, "irq_o low with unread records");
    reg_write(REG_CRING_CONS, JOBS);
    reg_expect(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after the records are read");
    repeat (2) @(posedge clk);
    check(irq === 1'b0, "irq_o high with every record read");
  endtask

  initial begin
    dram_clear();
    #1 rst_n = 0;
    repeat (10) @(posedge clk);
    @(negedge clk);
    rst_n = 1;
    released = 1;
    repeat (4) @(posedge clk);

    place_jobs();
    post_jobs();
    wait_records();
    check_overlap();
    for (int j = 0; j < JOBS; j++) check_job(j);
    check_registers();
    finish();
  end

endmodule
