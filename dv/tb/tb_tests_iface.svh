  // host interface rules a driver depends on

  // watchers on, for the tests of this file
  bit iface_watch = 0;
  bit map_watch = 0;
  job_t map_job;
  int map_errors = 0;

  // register accesses from their first handshake to their response
  bit iface_write_open = 0;
  bit iface_read_open = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      iface_write_open = 0;
      iface_read_open = 0;
    end else begin
      if ((s_axil_awvalid === 1'b1 && s_axil_awready === 1'b1) ||
          (s_axil_wvalid === 1'b1 && s_axil_wready === 1'b1))
        iface_write_open = 1;
      if (s_axil_bvalid === 1'b1 && s_axil_bready === 1'b1) iface_write_open = 0;
      if (s_axil_arvalid === 1'b1 && s_axil_arready === 1'b1) iface_read_open = 1;
      if (s_axil_rvalid === 1'b1 && s_axil_rready === 1'b1) iface_read_open = 0;
    end
  end

  // QACTIVE terms that the ports show
  always @(negedge clk) begin
    if (iface_watch && rst_n) begin
      if ((s_axil_awvalid === 1'b1 || s_axil_wvalid === 1'b1 || s_axil_arvalid === 1'b1) &&
          qactive !== 1'b1)
        fail("QACTIVE low with a register access presented");
      if ((iface_write_open || iface_read_open) && qactive !== 1'b1)
        fail("QACTIVE low with a register access in progress");
      if ((u_dram.reads_open() != 0 || u_dram.writes_outstanding() != 0) && qactive !== 1'b1)
        fail($sformatf("QACTIVE low with %0d reads and %0d writes outstanding", u_dram.reads_open(),
                       u_dram.writes_outstanding()));
      if (u_dram.cpl_writes - cpl_writes_at_reset < jobs_rung && qactive !== 1'b1)
        fail("QACTIVE low with a doorbelled job that has no record yet");
    end
  end

  // client 0 reads and client 5 writes in flight, in order per ID
  typedef struct {
    logic [ID_BITS-1:0] id;
    bit marked;
  } tracked_t;

  tracked_t desc_reads[$];
  tracked_t out_writes[$];
  longint unsigned fetch_done_cycle = 0;
  longint unsigned debug_done_cycle = 0;
  longint unsigned debug_bursts = 0;
  longint unsigned out_b_cycle = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      desc_reads.delete();
      out_writes.delete();
    end else begin
      if (m_axi_arvalid === 1'b1 && m_axi_arready === 1'b1 &&
          int'(m_axi_arid >> (ID_BITS - 3)) == CL_DESC) begin
        tracked_t entry;
        entry.id = m_axi_arid;
        entry.marked = longint'(m_axi_araddr) >= dring_base &&
                       longint'(m_axi_araddr) < dring_base + 64 * longint'(dring_size);
        if (!entry.marked) debug_bursts++;
        desc_reads.push_back(entry);
      end
      if (m_axi_rvalid === 1'b1 && m_axi_rready === 1'b1 && m_axi_rlast === 1'b1 &&
          int'(m_axi_rid >> (ID_BITS - 3)) == CL_DESC) begin
        foreach (desc_reads[i]) begin
          if (desc_reads[i].id == m_axi_rid) begin
            if (desc_reads[i].marked) fetch_done_cycle = cycle;
            else debug_done_cycle = cycle;
            desc_reads.delete(i);
            break;
          end
        end
      end
      if (m_axi_awvalid === 1'b1 && m_axi_awready === 1'b1 &&
          int'(m_axi_awid >> (ID_BITS - 3)) == CL_OUT) begin
        tracked_t entry;
        entry.id = m_axi_awid;
        entry.marked = record_addr(longint'(m_axi_awaddr));
        out_writes.push_back(entry);
      end
      if (m_axi_bvalid === 1'b1 && m_axi_bready === 1'b1 &&
          int'(m_axi_bid >> (ID_BITS - 3)) == CL_OUT) begin
        foreach (out_writes[i]) begin
          if (out_writes[i].id == m_axi_bid) begin
            if (!out_writes[i].marked) out_b_cycle = cycle;
            out_writes.delete(i);
            break;
          end
        end
      end
    end
  end

  // job requests presented after a stop, up to the next completion record
  localparam int STOP_MARGIN = 16;
  longint unsigned stop_cycle = 0;
  int late_requests = 0;
  longint unsigned late_first = 0;
  bit late_ar_waiting = 0;
  bit late_aw_waiting = 0;
  bit stop_open = 0;

  always @(negedge clk) begin
    if (!rst_n) begin
      late_ar_waiting = 0;
      late_aw_waiting = 0;
    end else begin
      if (stop_open && m_axi_awvalid === 1'b1 && !late_aw_waiting &&
          int'(m_axi_awid >> (ID_BITS - 3)) == CL_OUT && record_addr(longint'(m_axi_awaddr)))
        stop_open = 0;
      if (stop_open && cycle > stop_cycle + STOP_MARGIN) begin
        if ((m_axi_arvalid === 1'b1 && !late_ar_waiting && int'(m_axi_arid >> (ID_BITS - 3)) != CL_DESC) ||
            (m_axi_awvalid === 1'b1 && !late_aw_waiting)) begin
          if (late_requests == 0) late_first = cycle;
          late_requests++;
        end
      end
      late_ar_waiting = m_axi_arvalid === 1'b1 && m_axi_arready !== 1'b1;
      late_aw_waiting = m_axi_awvalid === 1'b1 && m_axi_awready !== 1'b1;
    end
  end

  task automatic stop_begin(longint unsigned at);
    stop_cycle = at;
    late_requests = 0;
    stop_open = 1;
  endtask

  task automatic stop_check(string label);
    stop_open = 0;
    check(late_requests == 0, $sformatf("%s: %0d job requests presented from %0d cycles after the abort, first at %0d",
                                        label, late_requests, STOP_MARGIN, late_first));
  endtask

  // addresses each client may touch while the job in map_job runs

  function automatic bit inside_area(longint unsigned low, longint unsigned high, longint unsigned base,
                                longint unsigned size);
    return low >= base && high <= base + size;
  endfunction

  function automatic longint unsigned beat_floor(longint unsigned addr);
    return addr & ~longint'(31);
  endfunction

  function automatic longint unsigned beat_span(longint unsigned base, longint unsigned size);
    return ((base + size + 31) & ~longint'(31)) - beat_floor(base);
  endfunction

  function automatic string map_read_fault(int client, longint unsigned low, longint unsigned high);
    job_t job = map_job;
    longint unsigned record = (job.format == FMT_FP32) ? 16 : 8;
    bit input_area = inside_area(low, high, beat_floor(job.input_addr),
                            beat_span(job.input_addr, record * longint'(job.n)));
    bit page_area = inside_area(low, high, job.page_coord_addr, 128 * 16384) ||
                    inside_area(low, high, job.page_dist_addr, 64 * 16384);
    bit coord_area = inside_area(low, high, beat_floor(job.coord_addr), beat_span(job.coord_addr,
                                                                             8 * longint'(job.m)));
    case (client)
      CL_DESC:
        if (!inside_area(low, high, dring_base, 64 * longint'(dring_size)) &&
            !inside_area(low, high, job.page_dist_addr, 64 * 16384))
          return "outside the descriptor ring and the page distance region";
      CL_INGEST:
        if (!input_area) return "outside the input array";
      CL_FILL:
        if (!page_area) return "outside the page regions";
      CL_READBACK:
        if (!coord_area) return "outside the sample coordinates";
      CL_OUT:
        if (!coord_area) return "outside the sample coordinates";
      default: return "by a client that only writes";
    endcase
    return "";
  endfunction

  function automatic string map_write_fault(int client, longint unsigned low, longint unsigned high);
    job_t job = map_job;
    int k = (job.mode == MODE_FPS) ? 0 : job.k;
    case (client)
      CL_BUILD, CL_WRITEBACK:
        if (!inside_area(low, high, job.page_coord_addr, 128 * 16384) &&
            !inside_area(low, high, job.page_dist_addr, 64 * 16384))
          return "outside the page regions";
      CL_OUT:
        if (!inside_area(low, high, beat_floor(job.sample_addr), beat_span(job.sample_addr, 4 * longint'(job.m))) &&
            !inside_area(low, high, beat_floor(job.coord_addr), beat_span(job.coord_addr, 8 * longint'(job.m))) &&
            !(k > 0 && inside_area(low, high, beat_floor(job.group_addr),
                              beat_span(job.group_addr, 4 * longint'(job.m) * k))) &&
            !(record_addr(low) && high == low + 32))
          return "outside the output arrays and the completion slot";
      default: return "by a client that only reads";
    endcase
    return "";
  endfunction

  always @(posedge clk) begin
    if (map_watch && rst_n) begin
      longint unsigned low, high;
      int client;
      string fault;
      if (m_axi_arvalid === 1'b1 && m_axi_arready === 1'b1) begin
        low = longint'(m_axi_araddr);
        high = low + 32 * (longint'(m_axi_arlen) + 1);
        client = int'(m_axi_arid >> (ID_BITS - 3));
        fault = map_read_fault(client, low, high);
        if (fault != "") begin
          map_errors++;
          if (map_errors <= 8) fail($sformatf("client %0d read %h to %h %s", client, low, high, fault));
        end
      end
      if (m_axi_awvalid === 1'b1 && m_axi_awready === 1'b1) begin
        low = longint'(m_axi_awaddr);
        high = low + 32 * (longint'(m_axi_awlen) + 1);
        client = int'(m_axi_awid >> (ID_BITS - 3));
        fault = map_write_fault(client, low, high);
        if (fault != "") begin
          map_errors++;
          if (map_errors <= 8) fail($sformatf("client %0d wrote %h to %h %s", client, low, high, fault));
        end
      end
    end
  end

  // shared steps

  task automatic iface_begin();
    u_host.max_delay = 0;
    u_dram.full_speed();
    u_dram.latency = 100;
    program_rings(8, 8);
    reg_write(REG_CHECKPOINT, 0);
    iface_watch = 1;
  endtask

  // record counts are all zero before the whole input is read, and the model's after
  task automatic check_counts(job_t job, cpl_t cpl, bit zero, string label);
    bit none = cpl.admitted == 0 && cpl.crop == 0 && cpl.nan == 0;
    bit exact;
    void'(tb_ref_ingest_dram(job.input_addr, job.n, job.format, job.scale, job.ox, job.oy, job.oz));
    exact = cpl.admitted == ref_admitted_count() && cpl.crop == ref_crop_drops() &&
            cpl.nan == ref_nan_drops();
    if (zero)
      check(none, $sformatf("%s: record counts %0d/%0d/%0d, expected zero", label, cpl.admitted,
                            cpl.crop, cpl.nan));
    else
      check(none || exact, $sformatf("%s: record counts %0d/%0d/%0d, neither zero nor the model's %0d/%0d/%0d",
                                     label, cpl.admitted, cpl.crop, cpl.nan, ref_admitted_count(),
                                     ref_crop_drops(), ref_nan_drops()));
  endtask

  task automatic wait_debug_idle(output logic [31:0] status);
    int guard = 0;
    do begin
      reg_read(REG_DBG_STATUS, status);
      guard++;
    end while (status[0] && guard < 20000);
    check(!status[0], "debug read still busy");
    check($countones(status[3:0]) <= 1, $sformatf("DBG_STATUS %h has more than one of bits 3:0 set",
                                                  status));
  endtask

  task automatic wait_halted();
    logic [31:0] value;
    do begin
      wait_cycles(32);
      reg_read(REG_STATUS, value);
    end while (!value[ST_HALTED] && cycle - doorbell_cycle < 1_000_000);
    check(value[ST_HALTED], "the queue did not halt after the failed record");
  endtask

  task automatic wait_iteration(int unsigned target, output logic [31:0] value);
    int guard = 0;
    do begin
      reg_read(REG_ITERATION, value);
      guard++;
    end while (value < target && guard < 200000);
  endtask

  function automatic bit listed_offset(int offset);
    if (offset >= 'h100 && offset <= 'h13C) return 1;
    case (offset)
      'h000, 'h004, 'h010, 'h014, 'h018, 'h01C, 'h020, 'h030, 'h034, 'h038, 'h03C, 'h040, 'h050,
      'h054, 'h058, 'h060, 'h064, 'h068, 'h070, 'h074, 'h080, 'h084, 'h088, 'h090, 'h094, 'h098,
      'h0A0, 'h0A4, 'h0A8, 'h0B0, 'h0B4, 'h0B8: return 1;
      default: return 0;
    endcase
  endfunction

  // register map and slave rules
  task automatic test_iface_regs();
    logic [11:0] rw_offset[] = '{REG_DRING_BASE_LO, REG_DRING_BASE_HI, REG_DRING_SIZE,
                                 REG_CRING_BASE_LO, REG_CRING_BASE_HI, REG_CRING_SIZE,
                                 REG_CHECKPOINT, REG_DBG_ADDR};
    logic [31:0] rw_value[] = '{32'h1234_5640, 32'h0000_005A, 32'h0000_0010, 32'h8765_4320,
                                32'h0000_00A5, 32'h0000_0020, 32'h8000_0123, 32'h000A_BCDE};
    logic [31:0] value, data, read_data;
    logic [1:0] bresp, rresp;
    int bad = 0, unlisted = 0;
    bit taken;
    job_t job;
    cpl_t cpl;
    int serial;
    int page, slot;
    logic [31:0] pattern;
    longint unsigned reads;
    iface_watch = 1;
    u_host.max_delay = 0;

    // unlisted offsets over the whole window
    foreach (rw_offset[i]) reg_write(rw_offset[i], rw_value[i]);
    for (int offset = 0; offset < 4096; offset += 4) begin
      if (listed_offset(offset)) continue;
      unlisted++;
      reg_write(12'(offset), 32'hFFFF_FFFF);
      reg_read(12'(offset), value);
      if (value != 0) begin
        bad++;
        if (bad <= 8) fail($sformatf("unlisted offset %h reads %h after a write of ones", offset, value));
      end
    end
    check(bad == 0, $sformatf("%0d of %0d unlisted offsets read nonzero", bad, unlisted));
    foreach (rw_offset[i])
      reg_expect(rw_offset[i], rw_value[i], $sformatf("register %h after the unlisted writes", rw_offset[i]));
    reg_expect(REG_STATUS, 0, "STATUS after the unlisted writes");
    reg_expect(REG_IRQ_STATUS, 0, "IRQ_STATUS after the unlisted writes");
    reg_expect(REG_IRQ_ENABLE, 0, "IRQ_ENABLE after the unlisted writes");
    reg_expect(REG_DBG_STATUS, 0, "DBG_STATUS after the unlisted writes");
    reg_expect(REG_DRING_PROD, 0, "DRING_PROD after the unlisted writes");
    reg_expect(REG_CRING_CONS, 0, "CRING_CONS after the unlisted writes");

    // address bits 1:0 ignored
    reg_write(REG_DRING_BASE_LO | 12'h1, 32'h0BAD_F00D);
    reg_expect(REG_DRING_BASE_LO | 12'h2, 32'h0BAD_F000, "DRING_BASE_LO written at +1, read at +2");
    reg_expect(REG_DRING_BASE_LO, 32'h0BAD_F000, "DRING_BASE_LO written at +1");
    reg_expect(REG_ID | 12'h3, ID_VALUE, "ID read at +3");
    u_host.write32(REG_CHECKPOINT | 12'h3, 32'h0000_0000, 4'b1000);
    reg_expect(REG_CHECKPOINT | 12'h1, 32'h0000_0123, "CHECKPOINT after a top-byte write at +3");
    u_host.write32(REG_DBG_ADDR | 12'h2, 32'h0000_0000, 4'b0000);
    reg_expect(REG_DBG_ADDR, 32'h000A_BCDE, "DBG_ADDR after a write with no strobe");

    // the producer and consumer indices keep bits 15:0
    program_rings(8, 8);
    reads = fetch_count;
    reg_write(REG_DRING_PROD, 32'hFFFF_0000 | dring_prod);
    reg_expect(REG_DRING_PROD, dring_prod, "DRING_PROD with bits 31:16 written as ones");
    reg_write(REG_CRING_CONS, 32'hABCD_0000 | cring_cons);
    reg_expect(REG_CRING_CONS, cring_cons, "CRING_CONS with bits 31:16 written");
    wait_cycles(300);
    check(fetch_count == reads, "descriptor fetched after an index write with only bits 31:16 set");

    // a read and a write presented together
    reg_write(REG_CHECKPOINT, 32'h0000_0011);
    u_host.lock();
    u_host.writes_open++;
    u_host.reads_open++;
    @(posedge clk);
    u_host.awvalid <= 1'b1;
    u_host.awaddr <= REG_CHECKPOINT;
    u_host.wvalid <= 1'b1;
    u_host.wdata <= 32'h8000_0022;
    u_host.wstrb <= 4'hf;
    u_host.arvalid <= 1'b1;
    u_host.araddr <= REG_CHECKPOINT;
    u_host.bready <= 1'b1;
    u_host.rready <= 1'b1;
    fork
      begin
        do @(posedge clk); while (!s_axil_awready);
        u_host.awvalid <= 1'b0;
      end
      begin
        do @(posedge clk); while (!s_axil_wready);
        u_host.wvalid <= 1'b0;
      end
      begin
        do @(posedge clk); while (!s_axil_arready);
        u_host.arvalid <= 1'b0;
      end
      begin
        do @(posedge clk); while (!s_axil_bvalid);
        u_host.bready <= 1'b0;
        bresp = s_axil_bresp;
      end
      begin
        do @(posedge clk); while (!s_axil_rvalid);
        u_host.rready <= 1'b0;
        read_data = s_axil_rdata;
        rresp = s_axil_rresp;
      end
    join
    u_host.writes_open--;
    u_host.reads_open--;
    u_host.unlock();
    check(bresp == 0 && rresp == 0, $sformatf("responses %0d and %0d to a read and write together",
                                              bresp, rresp));
    check(read_data == 32'h0000_0011 || read_data == 32'h8000_0022,
          $sformatf("read beside a write of CHECKPOINT returns %h, neither old nor new", read_data));
    reg_expect(REG_CHECKPOINT, 32'h8000_0022, "CHECKPOINT after the write beside a read");

    // a second write waits for the first response
    u_host.lock();
    u_host.writes_open += 2;
    @(posedge clk);
    u_host.wvalid <= 1'b1;
    u_host.wdata <= 32'h0000_1111;
    u_host.wstrb <= 4'hf;
    fork
      begin
        repeat (10) @(posedge clk);
        u_host.awvalid <= 1'b1;
        u_host.awaddr <= REG_DBG_ADDR;
        do @(posedge clk); while (!s_axil_awready);
        u_host.awvalid <= 1'b0;
      end
      begin
        do @(posedge clk); while (!s_axil_wready);
        u_host.wvalid <= 1'b0;
      end
    join
    do @(posedge clk); while (!s_axil_bvalid);
    u_host.awvalid <= 1'b1;
    u_host.awaddr <= REG_DBG_ADDR;
    u_host.wvalid <= 1'b1;
    u_host.wdata <= 32'h0000_2222;
    taken = 0;
    repeat (40) begin
      @(posedge clk);
      if (s_axil_awready === 1'b1 || s_axil_wready === 1'b1) taken = 1;
    end
    check(!taken, "a second write taken while the first response was held");
    check(s_axil_bvalid === 1'b1 && s_axil_bresp == 0, "the first write response was not held");
    u_host.bready <= 1'b1;
    @(posedge clk);
    u_host.bready <= 1'b0;
    u_host.writes_open--;
    fork
      begin
        while (s_axil_awready !== 1'b1) @(posedge clk);
        u_host.awvalid <= 1'b0;
      end
      begin
        while (s_axil_wready !== 1'b1) @(posedge clk);
        u_host.wvalid <= 1'b0;
      end
    join
    u_host.bready <= 1'b1;
    do @(posedge clk); while (!s_axil_bvalid);
    u_host.bready <= 1'b0;
    u_host.writes_open--;
    u_host.unlock();
    reg_expect(REG_DBG_ADDR, 32'h0000_2222, "DBG_ADDR after two writes in a row");

    // a second read waits for the first data
    u_host.lock();
    u_host.reads_open += 2;
    @(posedge clk);
    u_host.arvalid <= 1'b1;
    u_host.araddr <= REG_ID;
    do @(posedge clk); while (!s_axil_arready);
    u_host.arvalid <= 1'b0;
    do @(posedge clk); while (!s_axil_rvalid);
    u_host.arvalid <= 1'b1;
    u_host.araddr <= REG_VERSION;
    taken = 0;
    repeat (40) begin
      @(posedge clk);
      if (s_axil_arready === 1'b1) taken = 1;
    end
    check(!taken, "a second read taken while the first data was held");
    data = s_axil_rdata;
    u_host.rready <= 1'b1;
    @(posedge clk);
    u_host.rready <= 1'b0;
    u_host.reads_open--;
    check(data == ID_VALUE, $sformatf("first of two reads returns %h", data));
    while (s_axil_arready !== 1'b1) @(posedge clk);
    u_host.arvalid <= 1'b0;
    u_host.rready <= 1'b1;
    do @(posedge clk); while (!s_axil_rvalid);
    u_host.rready <= 1'b0;
    data = s_axil_rdata;
    u_host.reads_open--;
    u_host.unlock();
    check(data == VERSION_VALUE, $sformatf("second of two reads returns %h", data));

    // the interrupt follows an enable write one cycle later
    iface_begin();
    reg_write(REG_IRQ_ENABLE, 0);
    make_group_job(job, 0, SCENE_STREET, 800, 30, 773, MODE_FPS, 16);
    serial = job_serial;
    submit(job);
    do begin
      wait_cycles(64);
      reg_read(REG_CRING_PROD, value);
    end while (value == cring_cons && cycle - doorbell_cycle < 1_000_000);
    check(irq === 1'b0, "interrupt high with every enable low");
    reg_write(REG_IRQ_ENABLE, 32'h1);
    #1;
    check(irq === 1'b1, "interrupt not high in the cycle after the enable write's response");
    reg_write(REG_IRQ_ENABLE, 32'h0);
    #1;
    check(irq === 1'b0, "interrupt not low in the cycle after the enable write's response");
    reg_write(REG_IRQ_ENABLE, 32'hf);
    wait_record(cpl);
    check_job(job, serial, cpl);

    // debug read starts whatever the strobes, and the select takes the strobed bytes
    page = $urandom_range(200);
    slot = $urandom_range(15);
    pattern = $urandom;
    dram_write32(job.page_dist_addr + 64 * longint'(page) + 4 * slot, pattern);
    reg_write(REG_DBG_ADDR, 16 * page + slot);
    reads = debug_bursts;
    reg_write(REG_DBG_CTRL, DBG_DIST);
    wait_debug_idle(value);
    check(value[1] && debug_bursts == reads + 1, $sformatf("page distance read: DBG_STATUS %h, %0d bus reads",
                                                          value, debug_bursts - reads));
    reg_expect(REG_DBG_DATA0, pattern, "DBG_DATA0 of the page distance read");
    u_host.write32(REG_DBG_CTRL, 32'h0000_000C, 4'b0000);
    wait_debug_idle(value);
    reg_expect(REG_DBG_CTRL, DBG_DIST, "DBG_CTRL after a write with no strobe");
    check(value[1] && debug_bursts == reads + 2,
          $sformatf("write of DBG_CTRL with no strobe: DBG_STATUS %h, %0d bus reads", value,
                    debug_bursts - reads));
    reg_expect(REG_DBG_DATA0, pattern, "DBG_DATA0 of the read started with no strobe");
    u_host.write32(REG_DBG_CTRL, 32'h0000_0C0C, 4'b0010);
    wait_debug_idle(value);
    reg_expect(REG_DBG_CTRL, DBG_DIST, "DBG_CTRL after a write with byte 0 unstrobed");
    check(value[1] && debug_bursts == reads + 3,
          $sformatf("write of DBG_CTRL with byte 0 unstrobed: DBG_STATUS %h, %0d bus reads", value,
                    debug_bursts - reads));
    u_host.write32(REG_DBG_CTRL, 32'h0000_000C, 4'b0001);
    wait_debug_idle(value);
    reg_expect(REG_DBG_CTRL, 12, "DBG_CTRL after a write of byte 0");
    check(value[1] && debug_bursts == reads + 3,
          $sformatf("select 12: DBG_STATUS %h, %0d bus reads", value, debug_bursts - reads));
    reg_expect(REG_DBG_DATA0, 0, "DBG_DATA0 after select 12");
  endtask

  // job registers, counters and bus error registers around completed and failed jobs
  task automatic test_iface_job_regs();
    job_t job, second, bad, failed;
    cpl_t cpl;
    int serial, serial_second;
    int unsigned perf[16], again[16];
    logic [31:0] value, info, addr_lo, addr_hi;
    logic [31:0] saved_info, saved_lo, saved_hi;
    longint unsigned job_read_bytes, record_writes, fetches;
    longint unsigned slot_addr;
    iface_begin();

    // counters of a completed job, final when the interrupt rises
    make_group_job(job, 0, SCENE_STREET, 1200, 60, 773, MODE_FPS, 16);
    u_dram.clear_counters();
    serial = job_serial;
    submit(job);
    while (irq !== 1'b1) @(posedge clk);
    read_perf(perf);
    wait_record(cpl);
    check_job(job, serial, cpl);
    wait_cycles(500);
    read_perf(again);
    foreach (perf[i])
      check(perf[i] == again[i], $sformatf("PERF[%0d] %0d at the interrupt, %0d later", i, perf[i],
                                           again[i]));
    job_read_bytes = 0;
    for (int i = 1; i < 8; i++) job_read_bytes += 32 * u_dram.read_beats[i];
    $display("counters: %p", perf);
    $display("port: %0d job read bytes, %0d ingest beats, %0d strobed bytes written", job_read_bytes,
             u_dram.read_beats[CL_INGEST], u_dram.write_strobe_bytes);
    check(perf[PERF_ITERATIONS] == job.m - 1, $sformatf("iteration counter %0d", perf[PERF_ITERATIONS]));
    check(longint'(perf[PERF_CYC_JOB]) == longint'(perf[0]) + perf[1] + perf[2] + perf[3],
          $sformatf("job cycles %0d differ from the phase cycles %0d + %0d + %0d + %0d",
                    perf[PERF_CYC_JOB], perf[0], perf[1], perf[2], perf[3]));
    check(perf[PERF_CYC_JOB] >= cpl.cycles, $sformatf("job cycles %0d below the record's %0d",
                                                      perf[PERF_CYC_JOB], cpl.cycles));
    check(perf[PERF_CYC_GROUP] == 0 && perf[PERF_RD_GROUP] == 0 && perf[PERF_WR_GROUP] == 0,
          "grouping counters nonzero after an FPS job");
    check(longint'(perf[PERF_WR_BUILD]) + perf[PERF_WR_SAMPLE] + perf[PERF_WR_GROUP] +
          perf[PERF_WR_DONE] == u_dram.write_strobe_bytes,
          $sformatf("written byte counters sum to %0d, the port saw %0d strobed bytes",
                    longint'(perf[PERF_WR_BUILD]) + perf[PERF_WR_SAMPLE] + perf[PERF_WR_GROUP] +
                    perf[PERF_WR_DONE], u_dram.write_strobe_bytes));
    check(longint'(perf[PERF_RD_BUILD]) + perf[PERF_RD_SAMPLE] + perf[PERF_RD_GROUP] <= job_read_bytes,
          "read byte counters above the job's reads at the port");
    check(longint'(perf[PERF_RD_BUILD]) >= 32 * u_dram.read_beats[CL_INGEST],
          $sformatf("build read counter %0d below the %0d input bytes read", perf[PERF_RD_BUILD],
                    32 * u_dram.read_beats[CL_INGEST]));
    check(longint'(perf[PERF_WR_SAMPLE]) + perf[PERF_WR_DONE] >= 12 * longint'(job.m) + 32,
          "sampling and finish write counters below the outputs and the record");

    // a pause counts in the record, and the checkpoint stays for the next job
    make_group_job(job, 1, SCENE_STREET, 1000, 40, 881, MODE_FPS, 16);
    make_group_job(second, 2, SCENE_STREET, 900, 30, 665, MODE_KNN, 8);
    reg_write(REG_CHECKPOINT, 32'h8000_0000 | 10);
    serial = job_serial;
    post_desc(job);
    serial_second = job_serial;
    post_desc(second);
    ring_doorbell();
    wait_paused(10, timeout_cycles);
    reg_expect(REG_ITERATION, 10, "ITERATION at the pause");
    wait_cycles(20000);
    reg_write(REG_RESUME, 1);
    wait_record(cpl);
    check_job(job, serial, cpl);
    check(cpl.cycles > 20000, $sformatf("record cycle count %0d misses the 20,000 paused cycles",
                                        cpl.cycles));
    reg_expect(REG_CHECKPOINT, 32'h8000_0000 | 10, "CHECKPOINT after a job");
    wait_paused(10, timeout_cycles);
    reg_expect(REG_JOB_TAG, second.tag, "JOB_TAG of the second job at its pause");
    reg_expect(REG_ITERATION, 10, "ITERATION at the second job's pause");
    reg_write(REG_CHECKPOINT, 0);
    reg_write(REG_RESUME, 1);
    wait_record(cpl);
    check_job(second, serial_second, cpl);

    // a bus error, then jobs that fail their check or fetch leave it captured
    make_group_job(bad, 3, SCENE_STREET, 1200, 40, 773, MODE_FPS, 16);
    u_dram.add_error(bad.input_addr + 16 * 200, bad.input_addr + 16 * longint'(bad.n), 0, 1, 0,
                     CL_INGEST, RESP_DECERR, 1);
    u_dram.first_error_valid = 0;
    run_job(bad, STS_BUS, CL_INGEST);
    u_dram.clear_errors();
    reg_read(REG_BUSERR_INFO, saved_info);
    reg_read(REG_BUSERR_ADDR_LO, saved_lo);
    reg_read(REG_BUSERR_ADDR_HI, saved_hi);
    check(saved_info[0] && saved_info[3:1] == CL_INGEST, $sformatf("BUSERR_INFO %h", saved_info));
    for (int round = 0; round < 2; round++) begin
      string label = round ? "fetch error" : "descriptor error";
      make_group_job(failed, 4 + round, SCENE_STREET, 800, 30, 773, MODE_FPS, 16);
      if (round == 0) failed.mode = 3;
      else
        u_dram.add_error(dring_base + 64 * longint'(dring_prod),
                         dring_base + 64 * longint'(dring_prod) + 63, 0, 1, 0, CL_DESC, RESP_SLVERR, 1);
      serial = job_serial;
      submit(failed);
      wait_record(cpl);
      u_dram.clear_errors();
      check_job(failed, serial, cpl, round ? STS_BUS : STS_DESC, CL_DESC);
      check_counts(failed, cpl, 1, label);
      read_perf(perf);
      reg_expect(REG_JOB_TAG, round ? 0 : failed.tag, {label, ": JOB_TAG"});
      reg_expect(REG_ITERATION, 0, {label, ": ITERATION"});
      for (int i = 0; i < 16; i++)
        if (!(i inside {PERF_CYC_DONE, PERF_CYC_JOB, PERF_WR_DONE}))
          check(perf[i] == 0, $sformatf("%s: PERF[%0d] is %0d", label, i, perf[i]));
      check(perf[PERF_CYC_JOB] == perf[PERF_CYC_DONE] && perf[PERF_CYC_JOB] >= cpl.cycles,
            $sformatf("%s: job cycles %0d, finish cycles %0d, record %0d", label, perf[PERF_CYC_JOB],
                      perf[PERF_CYC_DONE], cpl.cycles));
      check(perf[PERF_WR_DONE] == 32, $sformatf("%s: %0d bytes written in the finish phase", label,
                                                perf[PERF_WR_DONE]));
      reg_expect(REG_BUSERR_INFO, saved_info, {label, ": BUSERR_INFO"});
      reg_expect(REG_BUSERR_ADDR_LO, saved_lo, {label, ": BUSERR_ADDR_LO"});
      reg_expect(REG_BUSERR_ADDR_HI, saved_hi, {label, ": BUSERR_ADDR_HI"});
    end

    // the fetch error flag is W1C and the interrupt follows a cycle later
    reg_read(REG_IRQ_STATUS, value);
    check(value == 32'h8, $sformatf("IRQ_STATUS %h after the fetch error, expected 8", value));
    reg_write(REG_IRQ_STATUS, 32'h8);
    #1;
    check(irq === 1'b0, "interrupt not low in the cycle after the fetch error flag was cleared");

    // a failed debug read leaves the captured error
    u_dram.add_error(0, 64 * 16384, 0, 1, 0, CL_DESC, RESP_SLVERR, 1);
    reg_write(REG_DBG_ADDR, 33);
    reg_write(REG_DBG_CTRL, DBG_DIST);
    wait_debug_idle(value);
    u_dram.clear_errors();
    check(value == 32'h8, $sformatf("DBG_STATUS %h after a failed debug read", value));
    reg_expect(REG_BUSERR_INFO, saved_info, "BUSERR_INFO after a failed debug read");

    // a failed record write is captured, not retried, and holds the queue
    make_group_job(job, 6, SCENE_STREET, 900, 30, 881, MODE_FPS, 16);
    make_group_job(second, 7, SCENE_STREET, 800, 30, 773, MODE_BALL, 16);
    slot_addr = cring_base + 32 * longint'(cring_cons);
    dram_fill(slot_addr, 32, POISON);
    u_dram.add_error(slot_addr, slot_addr + 31, 0, 0, 1, CL_OUT, RESP_SLVERR, 1);
    serial = job_serial;
    post_desc(job);
    serial_second = job_serial;
    post_desc(second);
    ring_doorbell();
    wait_halted();
    record_writes = record_aw_count;
    fetches = fetch_count;
    reg_read(REG_BUSERR_INFO, info);
    reg_read(REG_BUSERR_ADDR_LO, addr_lo);
    reg_read(REG_BUSERR_ADDR_HI, addr_hi);
    check(info[0] && info[3:1] == CL_OUT && info[5:4] == RESP_SLVERR,
          $sformatf("BUSERR_INFO %h after the failed record write", info));
    check({addr_hi[7:0], addr_lo} == slot_addr[39:0],
          $sformatf("BUSERR_ADDR %h, the record slot is %h", {addr_hi[7:0], addr_lo}, slot_addr));
    reg_expect(REG_CPL_ERR_TAG, job.tag, "CPL_ERR_TAG");
    check_samples(job, "job of the failed record");
    wait_cycles(3000);
    check(record_aw_count == record_writes, "the failed record was written again");
    check(fetch_count == fetches, "descriptor fetched while the queue is halted");
    check(dram_read32(slot_addr) == POISON, "the failed record reached memory");
    reg_write(REG_IRQ_STATUS, 32'h2);
    wait_record(cpl);
    check(cpl.tag == second.tag, $sformatf("record tag %h, expected the next job's", cpl.tag));
    check_job(second, serial_second, cpl);

    // a job that fails its check keeps the captured error even when its record write fails
    make_group_job(bad, 8, SCENE_STREET, 1000, 30, 665, MODE_FPS, 16);
    u_dram.add_error(bad.input_addr + 16 * 100, bad.input_addr + 16 * longint'(bad.n), 0, 1, 0,
                     CL_INGEST, RESP_SLVERR, 1);
    u_dram.first_error_valid = 0;
    run_job(bad, STS_BUS, CL_INGEST);
    u_dram.clear_errors();
    reg_read(REG_BUSERR_INFO, saved_info);
    reg_read(REG_BUSERR_ADDR_LO, saved_lo);
    make_group_job(failed, 9, SCENE_STREET, 800, 30, 773, MODE_FPS, 16);
    failed.m = 0;
    slot_addr = cring_base + 32 * longint'(cring_cons);
    u_dram.add_error(slot_addr, slot_addr + 31, 0, 0, 1, CL_OUT, RESP_DECERR, 1);
    submit(failed);
    wait_halted();
    u_dram.clear_errors();
    reg_expect(REG_CPL_ERR_TAG, failed.tag, "CPL_ERR_TAG of the descriptor error");
    reg_expect(REG_CPL_ERR_STATUS, STS_DESC, "CPL_ERR_STATUS of the descriptor error");
    reg_expect(REG_BUSERR_INFO, saved_info, "BUSERR_INFO after a failed record of a descriptor error");
    reg_expect(REG_BUSERR_ADDR_LO, saved_lo, "BUSERR_ADDR_LO after a failed record of a descriptor error");
    reg_write(REG_IRQ_STATUS, 32'h2);
    expect_settled("failed record of a descriptor error");
    next_exact(10, "after the failed records");
  endtask

  // ignored descriptor bits, K in FPS, alignment and aborts of jobs that fail early
  task automatic test_iface_desc_fields();
    job_t job;
    cpl_t cpl;
    int serial;
    logic [31:0] value;
    longint unsigned slot_addr;
    logic [31:0] set_bits[16] = '{32'h00F0_00F8, 32'hFFFC_0000, 32'hFFFC_0000, 32'hFFFE_0000,
                                  32'hFFFF_FF80, 0, 0, 32'hFFFF_0000, 0, 0, 0, 0, 0, 0, 0,
                                  32'hFFFF_FFFF};
    iface_begin();

    for (int mode = 0; mode < 3; mode++) begin
      make_group_job(job, mode, SCENE_STREET, 1000, 50, 773, mode, 16);
      slot_addr = dring_base + 64 * longint'(dring_prod);
      serial = job_serial;
      post_desc(job);
      for (int word = 0; word < 16; word++)
        dram_write32(slot_addr + 4 * word, dram_read32(slot_addr + 4 * word) | set_bits[word] |
                     ((mode == MODE_FPS && word == 4) ? 32'h7F : 0));
      $display("mode %0d with every ignored descriptor bit set", mode);
      ring_doorbell();
      wait_record(cpl);
      check_job(job, serial, cpl);
    end

    for (int round = 0; round < 2; round++) begin
      make_group_job(job, 3 + round, SCENE_STREET, 900, 40, 881, MODE_FPS, 16);
      job.k = round ? 127 : 0;
      $display("FPS job with K %0d", job.k);
      run_job(job);
    end

    make_group_job(job, 5, SCENE_STREET, 900, 40, 665, MODE_FPS, 16);
    job.page_coord_addr = job.page_coord_addr + 256;
    begin
      longint unsigned reads_before[8], writes_before[8];
      for (int i = 0; i < 8; i++) begin
        reads_before[i] = u_dram.read_beats[i];
        writes_before[i] = u_dram.write_beats[i];
      end
      serial = job_serial;
      submit(job);
      wait_record(cpl);
      check_job(job, serial, cpl, STS_DESC);
      check_counts(job, cpl, 1, "misaligned page coordinate region");
      for (int i = 0; i < 8; i++)
        check(u_dram.read_beats[i] - reads_before[i] == ((i == CL_DESC) ? 2 : 0) &&
              u_dram.write_beats[i] - writes_before[i] == ((i == CL_OUT) ? 1 : 0),
              $sformatf("misaligned page coordinate region: client %0d read %0d and wrote %0d beats",
                        i, u_dram.read_beats[i] - reads_before[i],
                        u_dram.write_beats[i] - writes_before[i]));
    end

    // aborts swept over jobs that fail their check or their fetch
    for (int round = 0; round < 2; round++) begin
      for (int delay = 0; delay <= 200; delay += 8) begin
        make_group_job(job, 6 + round, SCENE_STREET, 600, 20, 773, MODE_FPS, 16);
        if (round == 0) job.n = 0;
        else
          u_dram.add_error(dring_base + 64 * longint'(dring_prod),
                           dring_base + 64 * longint'(dring_prod) + 63, 0, 1, 0, CL_DESC, RESP_DECERR, 1);
        serial = job_serial;
        submit(job);
        wait_cycles(delay);
        reg_write(REG_ABORT, 1);
        wait_record(cpl);
        u_dram.clear_errors();
        check_job(job, serial, cpl, round ? STS_BUS : STS_DESC, CL_DESC);
        check_counts(job, cpl, 1, "failed job under abort");
        expect_no_record(300);
      end
      reg_write(REG_IRQ_STATUS, 32'h8);
    end

    // enabled checkpoint at zero never pauses
    reg_write(REG_CHECKPOINT, 32'h8000_0000);
    make_group_job(job, 8, SCENE_STREET, 900, 30, 773, MODE_FPS, 16);
    run_job(job);
    reg_read(REG_IRQ_STATUS, value);
    check(!value[IRQ_PAUSED], "a checkpoint at iteration zero paused the job");
    reg_write(REG_CHECKPOINT, 0);
  endtask

  // abort against the fetch, the cut-off, and a bus error in its drain
  task automatic test_iface_abort_timing();
    job_t job;
    cpl_t cpl;
    int serial;
    longint unsigned abort_start, abort_done, reference, record_at;
    logic [31:0] info, addr_lo, addr_hi;
    int outcomes[string];
    logic [31:0] status;
    bit started;
    iface_begin();

    // against the descriptor fetch
    for (int delay = 0; delay <= 150; delay += 6) begin
      make_group_job(job, delay % 4, SCENE_STREET, 700, 30, 773, MODE_FPS, 16);
      serial = job_serial;
      fetch_done_cycle = 0;
      submit(job);
      wait_cycles(delay);

      // the start may lag the fetch by several cycles, so STATUS tells whether the job runs
      reg_read(REG_STATUS, status);
      started = status[ST_ACTIVE];
      abort_start = cycle;
      reg_write(REG_ABORT, 1);
      abort_done = cycle;
      stop_begin(abort_done);
      wait_record(cpl);
      if (cpl.status == STS_ABORTED) stop_check($sformatf("abort %0d cycles after the doorbell", delay));
      stop_open = 0;
      $display("abort %0d cycles after the doorbell: written %0d to %0d, fetch done at %0d%s, status %0d",
               delay, abort_start, abort_done, fetch_done_cycle, started ? ", job running" : "",
               cpl.status);
      tally(outcomes, $sformatf("fetch %s", status_name(cpl.status)));
      if (abort_done + 1 < fetch_done_cycle) check_job(job, serial, cpl);
      else if (started) check_job(job, serial, cpl, STS_ABORTED);
      else if (cpl.status == STS_ABORTED) check_job(job, serial, cpl, STS_ABORTED);
      else check_job(job, serial, cpl);
      expect_settled($sformatf("abort %0d cycles after the doorbell", delay));
    end

    // against the cut-off
    make_group_job(job, 4, SCENE_STREET, 500, 33, 881, MODE_FPS, 16);
    u_dram.prefer_write = 0;
    serial = job_serial;
    submit(job);
    wait_record(cpl);
    check_job(job, serial, cpl);
    reference = record_aw_cycle - doorbell_cycle;
    $display("reference: last output response %0d, record address %0d cycles after the doorbell",
             out_b_cycle - doorbell_cycle, reference);
    for (int offset = -70; offset <= 6; offset += 2) begin
      job.tag = $urandom;
      u_dram.prefer_write = 0;
      serial = job_serial;
      out_b_cycle = 0;
      submit(job);
      wait_cycles(int'(reference) + offset - 4);
      abort_start = cycle;
      reg_write(REG_ABORT, 1);
      abort_done = cycle;
      stop_begin(abort_done);
      wait_record(cpl);
      if (cpl.status == STS_ABORTED) stop_check($sformatf("abort at offset %0d", offset));
      stop_open = 0;
      record_at = record_aw_cycle;
      $display("offset %0d: abort %0d to %0d, last output response %0d, record address %0d, status %0d",
               offset, abort_start, abort_done, out_b_cycle, record_at, cpl.status);
      tally(outcomes, $sformatf("end %s", status_name(cpl.status)));
      if (cpl.status == STS_ABORTED) begin
        check(abort_start <= record_at + 1,
              $sformatf("offset %0d: aborted by a write that began after the record's address", offset));
        check_job(job, serial, cpl, STS_ABORTED);
      end else begin
        check(abort_done + 2 >= out_b_cycle,
              $sformatf("offset %0d: abort answered at %0d, before the last output response at %0d, did not abort",
                        offset, abort_done, out_b_cycle));
        check_job(job, serial, cpl);
      end
      expect_settled($sformatf("abort at offset %0d", offset));
    end

    // a bus error that comes in the drain after the abort
    u_dram.latency = 400;
    make_group_job(job, 5, SCENE_STREET, 1500, 40, 773, MODE_FPS, 16);
    u_dram.first_error_valid = 0;
    u_dram.add_error(job.input_addr, job.input_addr + 16 * longint'(job.n), 0, 1, 0, CL_INGEST,
                     RESP_SLVERR, 1);
    begin
      longint unsigned ingest = u_dram.read_bursts[CL_INGEST];
      serial = job_serial;
      submit(job);
      while (u_dram.read_bursts[CL_INGEST] == ingest) @(posedge clk);
    end
    abort_start = cycle;
    reg_write(REG_ABORT, 1);
    stop_begin(cycle);
    wait_record(cpl);
    stop_check("abort during the input reads");
    u_dram.clear_errors();
    u_dram.latency = 100;
    $display("abort at %0d, first error response %s", abort_start,
             u_dram.first_error_valid ? "seen" : "not seen");
    check(u_dram.first_error_valid && u_dram.first_error_client == CL_INGEST,
          "no error response reached the input reads");
    check_job(job, serial, cpl, STS_ABORTED);
    check_counts(job, cpl, 1, "abort during the input reads");
    reg_read(REG_BUSERR_INFO, info);
    reg_read(REG_BUSERR_ADDR_LO, addr_lo);
    reg_read(REG_BUSERR_ADDR_HI, addr_hi);
    check(info[0] && info[3:1] == CL_INGEST && info[5:4] == RESP_SLVERR,
          $sformatf("BUSERR_INFO %h after a bus error in the drain of an abort", info));
    check({addr_hi[7:0], addr_lo} == u_dram.first_error_addr[39:0],
          $sformatf("BUSERR_ADDR %h, the failing burst starts at %h", {addr_hi[7:0], addr_lo},
                    u_dram.first_error_addr));
    expect_settled("bus error in the drain of an abort");
    foreach (outcomes[name]) $display("outcome %s: %0d runs", name, outcomes[name]);
    next_exact(6, "after the abort timing cases");
  endtask

  // debug reads against fetches, pauses, commands and quiescence
  task automatic test_iface_debug_races();
    job_t job, second, third;
    cpl_t cpl;
    int serial, serial_second, serial_third;
    logic [31:0] value, pattern, other, saved_data;
    longint unsigned reads, fetches;
    int page, slot;
    bit accepted;
    iface_begin();
    make_group_job(job, 0, SCENE_STREET, 1000, 40, 773, MODE_FPS, 16);
    run_job(job);

    // a doorbell while a debug read is busy waits for it
    page = $urandom_range(200);
    slot = $urandom_range(15);
    pattern = $urandom;
    dram_write32(job.page_dist_addr + 64 * longint'(page) + 4 * slot, pattern);
    u_dram.latency = 400;
    make_group_job(second, 1, SCENE_STREET, 900, 30, 881, MODE_FPS, 16);
    serial = job_serial;
    post_desc(second);
    reg_write(REG_DBG_ADDR, 16 * page + slot);
    reg_write(REG_DBG_CTRL, DBG_DIST);
    fetch_done_cycle = 0;
    fetches = fetch_count;
    ring_doorbell();
    wait_debug_idle(value);
    check(value[1], $sformatf("DBG_STATUS %h after a read that a doorbell followed", value));
    reg_expect(REG_DBG_DATA0, pattern, "DBG_DATA0 of a read that a doorbell followed");
    wait_record(cpl);
    check_job(second, serial, cpl);
    check(fetch_count == fetches + 1 && fetch_cycles[fetch_cycles.size() - 1] > debug_done_cycle,
          $sformatf("fetch at %0d, the debug read completed at %0d", fetch_cycles[fetch_cycles.size() - 1],
                    debug_done_cycle));

    // a debug read during a fetch is refused and changes nothing
    reg_read(REG_DBG_DATA0, saved_data);
    make_group_job(second, 2, SCENE_STREET, 900, 30, 665, MODE_FPS, 16);
    serial = job_serial;
    fetches = fetch_count;
    reads = debug_bursts;
    submit(second);
    while (fetch_count == fetches) @(posedge clk);
    reg_write(REG_DBG_ADDR, 16 * page + slot);
    reg_write(REG_DBG_CTRL, DBG_DIST);
    reg_read(REG_DBG_STATUS, value);
    reg_read(REG_STATUS, other);
    $display("read during the fetch: DBG_STATUS %h, STATUS %h, fetch done at %0d, now %0d", value,
             other, fetch_done_cycle, cycle);
    check(value == 32'h4, $sformatf("DBG_STATUS %h for a read during the fetch, expected refused", value));
    check(debug_bursts == reads, "a refused debug read reached the bus");
    reg_expect(REG_DBG_DATA0, saved_data, "DBG_DATA0 after a refused read");
    wait_record(cpl);
    check_job(second, serial, cpl);
    u_dram.latency = 100;

    // DBG_ADDR written while a read is busy
    other = $urandom;
    dram_write32(second.page_dist_addr + 64 * 7 + 4 * 2, pattern);
    dram_write32(second.page_dist_addr + 64 * 9 + 4 * 5, other);
    u_dram.latency = 400;
    reg_write(REG_DBG_ADDR, 16 * 7 + 2);
    reg_write(REG_DBG_CTRL, DBG_DIST);
    reg_write(REG_DBG_ADDR, 16 * 9 + 5);
    wait_debug_idle(value);
    check(value[1], $sformatf("DBG_STATUS %h", value));
    reg_expect(REG_DBG_DATA0, pattern, "DBG_DATA0 of a read whose address was rewritten while busy");
    reg_expect(REG_DBG_ADDR, 16 * 9 + 5, "DBG_ADDR written while busy");
    reg_write(REG_DBG_CTRL, DBG_DIST);
    wait_debug_idle(value);
    reg_expect(REG_DBG_DATA0, other, "DBG_DATA0 of the next read");
    u_dram.latency = 100;

    // RESUME and ABORT while a read is busy in a pause
    for (int round = 0; round < 2; round++) begin
      make_group_job(job, 3 + round, SCENE_STREET, 1200, 60, round ? 881 : 773, MODE_FPS, 16);
      reg_write(REG_CHECKPOINT, 32'h8000_0000 | 20);
      serial = job_serial;
      submit(job);
      wait_paused(20, timeout_cycles);
      u_dram.latency = 400;
      reg_write(REG_DBG_ADDR, 16 * 3 + 1);
      reg_write(REG_DBG_CTRL, DBG_DIST);
      reg_read(REG_DBG_STATUS, value);
      check(value[0], $sformatf("DBG_STATUS %h, the paused read is not busy", value));
      reg_write(REG_CHECKPOINT, 0);
      reg_write(round ? REG_ABORT : REG_RESUME, 1);
      reg_read(REG_STATUS, value);
      $display("%s while a read is busy: STATUS %h", round ? "ABORT" : "RESUME", value);
      check(!value[ST_PAUSED], $sformatf("STATUS %h after %s with a read busy", value,
                                         round ? "ABORT" : "RESUME"));
      wait_debug_idle(value);
      wait_record(cpl);
      u_dram.latency = 100;
      check_job(job, serial, cpl, round ? STS_ABORTED : -1);
      expect_settled(round ? "abort with a read busy" : "resume with a read busy");
    end

    // debug reads served while a quiescence request is held after its deny and the next job builds
    make_group_job(job, 5, SCENE_STREET, 1200, 60, 665, MODE_FPS, 16);
    make_group_job(second, 6, SCENE_STREET, 800, 30, 773, MODE_FPS, 16);
    make_group_job(third, 9, SCENE_STREET, 800, 30, 881, MODE_FPS, 16);
    reg_write(REG_CHECKPOINT, 32'h8000_0000 | 15);
    serial = job_serial;
    post_desc(job);
    serial_second = job_serial;
    post_desc(second);
    ring_doorbell();
    wait_paused(15, timeout_cycles);
    @(posedge clk);
    u_qch.qreqn <= 1'b0;
    begin
      int guard = 0;
      while (qdeny !== 1'b1 && qacceptn !== 1'b0 && guard < 1000) begin
        @(posedge clk);
        guard++;
      end
    end
    check(qdeny === 1'b1, "request not denied while paused");
    reg_read(REG_BUILD_TAG, value);
    $display("paused with the request held, BUILD_TAG %h, next job %h", value, second.tag);
    pattern = $urandom;
    dram_write32(job.page_dist_addr + 64 * 11 + 4 * 6, pattern);
    reg_write(REG_DBG_ADDR, 16 * 11 + 6);
    reg_write(REG_DBG_CTRL, DBG_DIST);
    wait_debug_idle(value);
    check(value[1], $sformatf("DBG_STATUS %h for a read with the request held", value));
    reg_expect(REG_DBG_DATA0, pattern, "DBG_DATA0 with the request held");
    serial_third = job_serial;
    post_desc(third);
    fetches = fetch_count;
    ring_doorbell();
    reg_write(REG_CHECKPOINT, 0);
    reg_write(REG_RESUME, 1);
    wait_record(cpl);
    check_job(job, serial, cpl);
    wait_record(cpl);
    check_job(second, serial_second, cpl);
    wait_cycles(1000);
    check(fetch_count == fetches, "descriptor fetched with the request held");
    @(posedge clk);
    u_qch.qreqn <= 1'b1;
    wait_record(cpl);
    check_job(third, serial_third, cpl);

    // the page distance read goes to the region of a job that failed its check
    make_group_job(job, 7, SCENE_STREET, 800, 30, 881, MODE_FPS, 16);
    job.mode = 3;
    serial = job_serial;
    submit(job);
    wait_record(cpl);
    check_job(job, serial, cpl, STS_DESC);
    pattern = $urandom;
    dram_write32(job.page_dist_addr + 64 * 5 + 4 * 9, pattern);
    reg_write(REG_DBG_ADDR, 16 * 5 + 9);
    reg_write(REG_DBG_CTRL, DBG_DIST);
    wait_debug_idle(value);
    check(value[1], $sformatf("DBG_STATUS %h", value));
    reg_expect(REG_DBG_DATA0, pattern, "page distance read after a descriptor error");
    next_exact(8, "after the debug cases");
  endtask

  // CHECKPOINT written while the job runs
  task automatic test_iface_checkpoint_live();
    job_t job;
    cpl_t cpl;
    int serial;
    logic [31:0] value, iteration;
    int target;
    bit paused;
    iface_begin();

    // ahead of the job: pauses there
    make_group_job(job, 0, SCENE_STREET, 2000, 200, 773, MODE_FPS, 16);
    serial = job_serial;
    submit(job);
    wait_job_running(job.tag);
    wait_iteration(5, iteration);
    target = iteration + 40;
    reg_write(REG_CHECKPOINT, 32'h8000_0000 | target);
    reg_read(REG_ITERATION, iteration);
    $display("checkpoint %0d written at iteration %0d", target, iteration);
    check(iteration < target - 1, "the job ran too far for the test");
    wait_paused(target, timeout_cycles);
    reg_expect(REG_ITERATION, target, "ITERATION at a checkpoint written while running");

    // the current iteration written while paused: no second pause
    reg_write(REG_CHECKPOINT, 32'h8000_0000 | target);
    reg_write(REG_RESUME, 1);
    paused = 0;
    do begin
      wait_cycles(100);
      reg_read(REG_STATUS, value);
      if (value[ST_PAUSED]) begin
        paused = 1;
        reg_write(REG_RESUME, 1);
      end
    end while (value[ST_ACTIVE]);
    check(!paused, "paused again at a checkpoint already passed");
    wait_record(cpl);
    check_job(job, serial, cpl);

    // behind the job: no pause
    reg_write(REG_CHECKPOINT, 0);
    make_group_job(job, 1, SCENE_STREET, 2000, 200, 881, MODE_FPS, 16);
    serial = job_serial;
    submit(job);
    wait_job_running(job.tag);
    wait_iteration(60, iteration);
    reg_read(REG_ITERATION, iteration);
    target = iteration - 10;
    reg_write(REG_CHECKPOINT, 32'h8000_0000 | target);
    $display("checkpoint %0d written at iteration %0d", target, iteration);
    paused = 0;
    do begin
      wait_cycles(100);
      reg_read(REG_STATUS, value);
      if (value[ST_PAUSED]) begin
        paused = 1;
        reg_write(REG_RESUME, 1);
      end
    end while (value[ST_ACTIVE]);
    check(!paused, "paused at a checkpoint written behind the job");
    wait_record(cpl);
    check_job(job, serial, cpl);
    reg_write(REG_CHECKPOINT, 0);
  endtask

  // the input array may change once STATUS shows sampling, and the phases run in order
  task automatic test_iface_input_release();
    logic [31:0] value;
    iface_begin();
    for (int round = 0; round < 3; round++) begin
      job_t job;
      cpl_t cpl;
      int serial;
      int unsigned scene_seed = $urandom;
      int phases[$];
      int last_phase = 0;
      bit released = 0;
      logic [31:0] running_tag;
      longint unsigned ingest_at_release = 0;
      job = default_job(round);
      load_scene(job, SCENE_STREET, 1500, scene_seed, round % 2);
      apply_split(job, (round == 1) ? 881 : 773);
      pick_start(job);
      job.m = 80;
      job.mode = round;
      job.k = 16;
      if (job.mode == MODE_BALL) choose_radius(job);
      job.tag = $urandom;
      serial = job_serial;
      submit(job);
      forever begin
        reg_read(REG_STATUS, value);
        if (value[6:4] != last_phase) begin
          phases.push_back(value[6:4]);
          if (value[6:4] != 0)
            check(value[6:4] > last_phase && value[6:4] <= 5,
                  $sformatf("phase %0d after phase %0d", value[6:4], last_phase));
          last_phase = value[6:4];
        end
        if (!released && value[6:4] >= 3) reg_read(REG_JOB_TAG, running_tag);
        if (!released && value[6:4] >= 3 && running_tag == job.tag) begin
          released = 1;
          ingest_at_release = u_dram.read_bursts[CL_INGEST];
          dram_fill(job.input_addr, longint'(tb_scene_record_bytes()) * job.n, 32'h7FC0_0000);
        end
        if (phases.size() > 1 && value[6:4] == 0) break;
        if (cycle - doorbell_cycle > 2_000_000) break;
        wait_cycles(8);
      end
      $display("round %0d: phases %p", round, phases);
      check(released, "the job never showed a phase of 3 or more");
      check(u_dram.read_bursts[CL_INGEST] == ingest_at_release, "input read after the sampling phase began");
      wait_record(cpl);
      void'(tb_scene_make(SCENE_STREET, job.n, longint'(scene_seed), job.format));
      tb_scene_load(job.input_addr);
      check_job(job, serial, cpl);
    end
  endtask

  // every burst of a client inside the areas of its job
  task automatic test_iface_client_map();
    job_t job;
    cpl_t cpl;
    int serial;
    logic [95:0] data;
    iface_begin();
    for (int round = 0; round < 3; round++) begin
      make_group_job(job, round, SCENE_STREET, 1500, 90, (round == 2) ? 665 : 773, round, 24);
      map_job = job;
      map_watch = 1;
      reg_write(REG_CHECKPOINT, 32'h8000_0000 | 30);
      serial = job_serial;
      submit(job);
      wait_paused(30, timeout_cycles);
      dbg_expect(DBG_DIST, 16 * 2 + 3, data);
      reg_write(REG_CHECKPOINT, 0);
      reg_write(REG_RESUME, 1);
      wait_record(cpl);
      check_job(job, serial, cpl);
      dbg_expect(DBG_DIST, 16 * 4 + 1, data);
      map_watch = 0;
    end
    check(map_errors == 0, $sformatf("%0d bursts outside their client's areas", map_errors));
  endtask

  // an error response on one beat of a burst
  task automatic test_iface_beat_errors();
    job_t job;
    cpl_t cpl;
    int serial;
    logic [31:0] value, info, addr_lo, addr_hi;
    int clients[4] = '{CL_DESC, CL_DESC, CL_INGEST, CL_FILL};
    int beats[4] = '{1, 0, 3, 1};
    iface_begin();
    make_group_job(job, 0, SCENE_STREET, 800, 30, 773, MODE_FPS, 16);
    run_job(job);
    for (int round = 0; round < 4; round++) begin
      int client = clients[round];
      int resp = (round % 2) ? RESP_DECERR : RESP_SLVERR;
      logic [31:0] cons;
      string label = $sformatf("error on beat %0d of a client %0d burst", beats[round], client);
      make_group_job(job, 1 + round, SCENE_STREET, 1500, 60, 881, MODE_FPS, 16);
      reg_read(REG_BUSERR_INFO, info);
      u_dram.first_error_valid = 0;
      if (client != CL_FILL) u_dram.add_beat_error(client, beats[round], resp);
      serial = job_serial;
      submit(job);
      if (client == CL_FILL) begin
        wait_job_running(job.tag);
        wait_iteration(3, value);
        u_dram.add_beat_error(client, beats[round], resp);
      end
      wait_record(cpl);
      u_dram.clear_errors();
      check(u_dram.first_error_valid && u_dram.first_error_client == client,
            $sformatf("%s: the error response was not handed out", label));
      check_job(job, serial, cpl, STS_BUS, client);
      if (client == CL_DESC) begin
        check_counts(job, cpl, 1, label);
        reg_read(REG_IRQ_STATUS, value);
        check(value[IRQ_DESC_ERR], $sformatf("%s: IRQ_STATUS %h", label, value));
        reg_write(REG_IRQ_STATUS, 32'h8);
        reg_expect(REG_DRING_CONS, dring_prod, {label, ": DRING_CONS"});
        reg_expect(REG_BUSERR_INFO, info, {label, ": BUSERR_INFO"});
        reg_expect(REG_JOB_TAG, 0, {label, ": JOB_TAG"});
      end else begin
        reg_read(REG_BUSERR_INFO, info);
        reg_read(REG_BUSERR_ADDR_LO, addr_lo);
        reg_read(REG_BUSERR_ADDR_HI, addr_hi);
        check(info[0] && info[3:1] == client && info[5:4] == resp,
              $sformatf("%s: BUSERR_INFO %h", label, info));
        check({addr_hi[7:0], addr_lo} == u_dram.first_error_addr[39:0],
              $sformatf("%s: BUSERR_ADDR %h, the burst starts at %h", label, {addr_hi[7:0], addr_lo},
                        u_dram.first_error_addr));
      end
      expect_settled(label);
    end
    next_exact(6, "after the beat errors");
  endtask

  task automatic run_iface_test(string name, output bit found);
    found = 1;
    case (name)
      "iface_regs": test_iface_regs();
      "iface_job_regs": test_iface_job_regs();
      "iface_desc_fields": test_iface_desc_fields();
      "iface_abort_timing": test_iface_abort_timing();
      "iface_debug_races": test_iface_debug_races();
      "iface_checkpoint_live": test_iface_checkpoint_live();
      "iface_input_release": test_iface_input_release();
      "iface_client_map": test_iface_client_map();
      "iface_beat_errors": test_iface_beat_errors();
      default: found = 0;
    endcase
  endtask
