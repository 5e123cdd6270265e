  // job ledger of the two-slot tests

  localparam int SLOT_PHASE_IDLE = 0;
  localparam int SLOT_PHASE_CLEAR = 1;
  localparam int SLOT_PHASE_BUILD = 2;
  localparam int SLOT_PHASE_SAMPLE = 3;
  localparam int SLOT_PHASE_GROUP = 4;
  localparam int SLOT_PHASE_FINISH = 5;
  localparam int SLOT_PHASE_DRAIN = 6;
  localparam int SLOT_PHASE_WAIT = 7;

  // write responses are held this long after a record, so that the registers of one record can
  // be read before the next record's response
  localparam int SLOT_HOLD_CYCLES = 3000;

  // expected status: a code, or the model's
  localparam int SLOT_MODEL = -1;
  localparam int SLOT_NONE = -2;

  typedef struct {
    job_t job;
    int serial;
    string label;
    int expected;
    int alternative;
    int client;
    bit failed_early;
    bit restarted;
    bit abandoned;
    bit fetched;
    longint unsigned fetch_cycle;
    longint unsigned first_request[8];
    longint unsigned last_request[8];
    longint unsigned requests[8];
    longint unsigned read_bytes[8];
    longint unsigned write_bytes[8];
    bit err_valid;
    int err_client;
    int err_resp;
    longint unsigned err_addr;
    longint unsigned err_cycle;
    bit record_seen;
    int record_resp;
    longint unsigned record_addr;
    longint unsigned record_cycle;
    bit snapped;
    logic [31:0] buserr[3];
    int unsigned perf[16];
  } slot_entry_t;

  typedef struct {
    int entry;
    int client;
    bit record;
    longint unsigned addr;
  } slot_burst_t;

  slot_entry_t slot_ledger[$];
  int slot_first_open = 0;
  int slot_records = 0;

  slot_burst_t slot_reads[int][$];
  slot_burst_t slot_writes[int][$];
  slot_burst_t slot_write_order[$];
  int unsigned slot_data_bursts[$];
  int unsigned slot_data_bytes = 0;

  // ingest burst addresses of one job, for the restart after a halted queue
  int slot_watched = -1;
  longint unsigned slot_watched_ingest[$];
  longint unsigned slot_watched_reach = 0;

  // register snapshots at each record
  int slot_snap_queue[$];
  bit slot_snap_busy = 0;
  bit slot_held = 0;
  int slot_saved_delay_min = 1;
  int slot_saved_delay_max = 1;

  // BUSERR_* as the ledger expects them after the last record
  logic [31:0] slot_buserr_expected[3] = '{0, 0, 0};

  // cover flags
  bit slot_paused = 0;
  bit slot_seen_build_fault = 0;
  bit slot_seen_sample_fault = 0;
  bit slot_seen_both_faults = 0;
  bit slot_cover_build_fault = 0;
  bit slot_cover_sample_fault = 0;
  bit slot_cover_both_faults = 0;
  bit slot_cover_abort_pair = 0;
  bit slot_cover_debug_error = 0;
  logic [11:0] slot_axil_addr;
  logic [31:0] slot_axil_data;
  logic [3:0] slot_axil_strobe;
  bit slot_axil_addr_seen = 0;
  bit slot_axil_data_seen = 0;
  logic [11:0] slot_axil_read_addr;
  bit slot_host_paused = 0;

  function automatic longint unsigned slot_input_bytes(job_t job);
    return longint'(job.n) * ((job.format == FMT_FP32) ? 16 : 8);
  endfunction

  function automatic bit slot_inside(longint unsigned addr, longint unsigned base,
                                     longint unsigned size);
    return addr >= base && addr < base + size;
  endfunction

  // the clients of a job touch only its own regions
  function automatic bit slot_region_of(job_t job, int client, longint unsigned addr);
    bit pages = slot_inside(addr, job.page_coord_addr, 128 * longint'(PAGES)) ||
                slot_inside(addr, job.page_dist_addr, 64 * longint'(PAGES));
    int k = (job.mode == MODE_FPS) ? 0 : job.k;
    case (client)
      CL_INGEST: return slot_inside(addr, job.input_addr & ~longint'(31), slot_input_bytes(job) + 32);
      CL_BUILD, CL_FILL, CL_WRITEBACK: return pages;
      CL_OUT:
      return slot_inside(addr, job.sample_addr, 4 * longint'(job.m)) ||
             slot_inside(addr, job.coord_addr, 8 * longint'(job.m)) ||
             slot_inside(addr, job.group_addr, 4 * longint'(job.m) * k);
      CL_READBACK: return slot_inside(addr, job.coord_addr, 8 * longint'(job.m));
      default: return 0;
    endcase
  endfunction

  function automatic bit slot_open(int index);
    return slot_ledger[index].fetched && !slot_ledger[index].record_seen &&
           !slot_ledger[index].abandoned;
  endfunction

  function automatic int slot_oldest_open();
    for (int i = slot_first_open; i < slot_ledger.size(); i++) if (slot_open(i)) return i;
    return -1;
  endfunction

  function automatic int slot_open_count();
    int count = 0;
    for (int i = slot_first_open; i < slot_ledger.size(); i++) if (slot_open(i)) count++;
    return count;
  endfunction

  function automatic int slot_owner(int client, longint unsigned addr);
    if (client == CL_DESC) return -1;
    for (int i = slot_first_open; i < slot_ledger.size(); i++)
      if (slot_open(i) && slot_region_of(slot_ledger[i].job, client, addr)) return i;
    return -1;
  endfunction

  function automatic void slot_request(int index, int client);
    if (index < 0) return;
    if (slot_ledger[index].first_request[client] == 0) slot_ledger[index].first_request[client] = cycle;
    slot_ledger[index].last_request[client] = cycle;
    slot_ledger[index].requests[client]++;
  endfunction

  // the first error response of a job, and the cover points of faults that meet
  function automatic void slot_error(int index, int client, int resp, longint unsigned addr);
    if (index < 0 || slot_ledger[index].err_valid) return;
    slot_ledger[index].err_valid = 1;
    slot_ledger[index].err_client = client;
    slot_ledger[index].err_resp = resp;
    slot_ledger[index].err_addr = addr;
    slot_ledger[index].err_cycle = cycle;
    for (int i = slot_first_open; i < slot_ledger.size(); i++) begin
      if (i == index || !slot_open(i)) continue;
      if (client inside {CL_INGEST, CL_BUILD} && i < index) slot_seen_build_fault = 1;
      if (client inside {CL_FILL, CL_WRITEBACK, CL_OUT, CL_READBACK} && i > index)
        slot_seen_sample_fault = 1;
      if (slot_ledger[i].err_valid) slot_seen_both_faults = 1;
    end
  endfunction

  function automatic void slot_record_done(int index, int resp, longint unsigned addr);
    slot_records++;
    if (index < 0) return;
    slot_ledger[index].record_seen = 1;
    slot_ledger[index].record_resp = resp;
    slot_ledger[index].record_addr = addr;
    slot_ledger[index].record_cycle = cycle;
    if (resp != RESP_OKAY) slot_error(index, CL_OUT, resp, addr);
    while (slot_first_open < slot_ledger.size() &&
           (slot_ledger[slot_first_open].record_seen || slot_ledger[slot_first_open].abandoned))
      slot_first_open++;
    slot_snap_queue.push_back(index);
    if (!slot_held) begin
      slot_saved_delay_min = u_dram.b_delay_min;
      slot_saved_delay_max = u_dram.b_delay_max;
      slot_held = 1;
    end
    u_dram.b_delay_min = SLOT_HOLD_CYCLES;
    u_dram.b_delay_max = SLOT_HOLD_CYCLES;
  endfunction

  function automatic void slot_take_writes();
    while (slot_write_order.size() > 0 && slot_data_bursts.size() > 0) begin
      slot_burst_t burst = slot_write_order.pop_front();
      int unsigned bytes = slot_data_bursts.pop_front();
      if (burst.entry >= 0) slot_ledger[burst.entry].write_bytes[burst.client] += bytes;
    end
  endfunction

  // port monitor; reads are taken before writes, as the block chooses its first error
  always @(posedge clk) begin
    bit abort_pair, debug_error;
    slot_seen_build_fault = 0;
    slot_seen_sample_fault = 0;
    slot_seen_both_faults = 0;
    abort_pair = 0;
    debug_error = 0;
    if (!rst_n) begin
      slot_reads.delete();
      slot_writes.delete();
      slot_write_order.delete();
      slot_data_bursts.delete();
      slot_data_bytes = 0;
      slot_axil_addr_seen = 0;
      slot_axil_data_seen = 0;
      slot_host_paused = 0;
    end else begin
      if (m_axi_arvalid === 1'b1 && m_axi_arready === 1'b1) begin
        slot_burst_t burst;
        burst.client = int'(m_axi_arid >> (ID_BITS - 3));
        burst.addr = longint'(m_axi_araddr);
        burst.record = 0;
        burst.entry = slot_owner(burst.client, burst.addr);
        if (burst.client == CL_DESC &&
            slot_inside(burst.addr, dring_base, 64 * longint'(dring_size))) begin
          for (int i = slot_first_open; i < slot_ledger.size(); i++) begin
            if (!slot_ledger[i].fetched && !slot_ledger[i].abandoned) begin
              slot_ledger[i].fetched = 1;
              slot_ledger[i].fetch_cycle = cycle;
              break;
            end
          end
        end
        slot_request(burst.entry, burst.client);
        if (burst.entry >= 0 && burst.entry == slot_watched && burst.client == CL_INGEST) begin
          slot_watched_ingest.push_back(burst.addr);
          if (burst.addr + 32 * longint'(m_axi_arlen) > slot_watched_reach)
            slot_watched_reach = burst.addr + 32 * longint'(m_axi_arlen);
        end
        slot_reads[int'(m_axi_arid)].push_back(burst);
      end
      if (m_axi_rvalid === 1'b1 && m_axi_rready === 1'b1 && slot_reads.exists(int'(m_axi_rid)) &&
          slot_reads[int'(m_axi_rid)].size() > 0) begin
        slot_burst_t burst;
        burst = slot_reads[int'(m_axi_rid)][0];
        if (burst.entry >= 0) slot_ledger[burst.entry].read_bytes[burst.client] += 32;
        if (m_axi_rresp[1]) slot_error(burst.entry, burst.client, int'(m_axi_rresp), burst.addr);
        if (m_axi_rlast === 1'b1) void'(slot_reads[int'(m_axi_rid)].pop_front());
      end
      if (m_axi_awvalid === 1'b1 && m_axi_awready === 1'b1) begin
        slot_burst_t burst;
        burst.client = int'(m_axi_awid >> (ID_BITS - 3));
        burst.addr = longint'(m_axi_awaddr);
        burst.record = burst.client == CL_OUT && record_addr(burst.addr);
        burst.entry = burst.record ? slot_oldest_open() : slot_owner(burst.client, burst.addr);
        if (!burst.record) slot_request(burst.entry, burst.client);
        slot_writes[int'(m_axi_awid)].push_back(burst);
        slot_write_order.push_back(burst);
      end
      if (m_axi_wvalid === 1'b1 && m_axi_wready === 1'b1) begin
        slot_data_bytes += $countones(m_axi_wstrb);
        if (m_axi_wlast === 1'b1) begin
          slot_data_bursts.push_back(slot_data_bytes);
          slot_data_bytes = 0;
        end
      end
      slot_take_writes();
      if (m_axi_bvalid === 1'b1 && m_axi_bready === 1'b1 && slot_writes.exists(int'(m_axi_bid)) &&
          slot_writes[int'(m_axi_bid)].size() > 0) begin
        slot_burst_t burst;
        burst = slot_writes[int'(m_axi_bid)].pop_front();
        if (burst.record) slot_record_done(burst.entry, int'(m_axi_bresp), burst.addr);
        else if (m_axi_bresp[1]) slot_error(burst.entry, burst.client, int'(m_axi_bresp), burst.addr);
      end

      // aborts written with two jobs in flight, and debug read errors seen in a pause
      if (s_axil_awvalid === 1'b1 && s_axil_awready === 1'b1) begin
        slot_axil_addr = {s_axil_awaddr[11:2], 2'b00};
        slot_axil_addr_seen = 1;
      end
      if (s_axil_wvalid === 1'b1 && s_axil_wready === 1'b1) begin
        slot_axil_data = s_axil_wdata;
        slot_axil_strobe = s_axil_wstrb;
        slot_axil_data_seen = 1;
      end
      if (slot_axil_addr_seen && slot_axil_data_seen) begin
        slot_axil_addr_seen = 0;
        slot_axil_data_seen = 0;
        if (slot_axil_addr == REG_ABORT && slot_axil_strobe[0] && slot_axil_data[0] &&
            slot_open_count() >= 2)
          abort_pair = 1;
        if (slot_axil_addr inside {REG_ABORT, REG_RESUME} && slot_axil_strobe[0] &&
            slot_axil_data[0])
          slot_host_paused = 0;
      end
      if (s_axil_arvalid === 1'b1 && s_axil_arready === 1'b1)
        slot_axil_read_addr = {s_axil_araddr[11:2], 2'b00};
      if (s_axil_rvalid === 1'b1 && s_axil_rready === 1'b1) begin
        if (slot_axil_read_addr == REG_STATUS) slot_host_paused = s_axil_rdata[ST_PAUSED];
        if (slot_axil_read_addr == REG_DBG_STATUS && s_axil_rdata[3] && slot_host_paused &&
            slot_open_count() >= 2)
          debug_error = 1;
      end
    end
    slot_cover_build_fault <= slot_seen_build_fault;
    slot_cover_sample_fault <= slot_seen_sample_fault;
    slot_cover_both_faults <= slot_seen_both_faults;
    slot_cover_abort_pair <= abort_pair;
    slot_cover_debug_error <= debug_error;
  end

  cp_slot_build_fault: cover property (@(posedge clk) slot_cover_build_fault);
  cp_slot_sample_fault: cover property (@(posedge clk) slot_cover_sample_fault);
  cp_slot_both_faults: cover property (@(posedge clk) slot_cover_both_faults);
  cp_slot_abort_pair: cover property (@(posedge clk) slot_cover_abort_pair);
  cp_slot_debug_error: cover property (@(posedge clk) slot_cover_debug_error);

  // reads BUSERR_* and PERF after each record, while the next record's response is held back
  task automatic slot_snapshots();
    forever begin
      int index;
      int records;
      logic [31:0] value;
      while (slot_snap_queue.size() == 0) @(posedge clk);
      slot_snap_busy = 1;
      index = slot_snap_queue[0];
      records = slot_records;
      reg_read(REG_BUSERR_INFO, value);
      slot_ledger[index].buserr[0] = value;
      reg_read(REG_BUSERR_ADDR_LO, value);
      slot_ledger[index].buserr[1] = value;
      reg_read(REG_BUSERR_ADDR_HI, value);
      slot_ledger[index].buserr[2] = value;
      for (int i = 0; i < 16; i++) begin
        reg_read(REG_PERF + 12'(4 * i), value);
        slot_ledger[index].perf[i] = value;
      end
      check(slot_records == records,
            $sformatf("%s: a later record's response came before its registers were read",
                      slot_ledger[index].label));
      slot_ledger[index].snapped = 1;
      void'(slot_snap_queue.pop_front());
      if (slot_snap_queue.size() == 0) begin
        u_dram.b_delay_min = slot_saved_delay_min;
        u_dram.b_delay_max = slot_saved_delay_max;
        slot_held = 0;
        slot_snap_busy = 0;
      end
    end
  endtask

  // traffic settings changed by a test while a record is held are kept for after the hold
  task automatic slot_traffic(int delay_min, int delay_max);
    if (slot_held) begin
      slot_saved_delay_min = delay_min;
      slot_saved_delay_max = delay_max;
    end else begin
      u_dram.b_delay_min = delay_min;
      u_dram.b_delay_max = delay_max;
    end
  endtask

  task automatic slot_wait_snapshots();
    while (slot_snap_busy || slot_snap_queue.size() > 0) @(posedge clk);
  endtask

  // jobs

  int slot_next_base = 0;

  task automatic slot_job(output job_t job, input int n, input int m, input int mode = MODE_FPS,
                          input int k = 16, input int format = -1, input int kind = SCENE_STREET);
    int splits[3] = '{773, 881, 665};
    job = default_job(slot_next_base % 200);
    slot_next_base++;
    load_scene(job, kind, n, $urandom, (format < 0) ? $urandom_range(1) : format);
    apply_split(job, splits[$urandom_range(2)]);
    pick_start(job);
    job.m = (m > int'(ref_admitted_count())) ? int'(ref_admitted_count()) : m;
    job.mode = mode;
    job.k = k;
    job.tag = $urandom;
    if (mode == MODE_BALL) choose_radius(job);
  endtask

  // more than 8,192 cubes at 7/7/3 after a gap of points in the first cube
  task automatic slot_overflow_job(output job_t job);
    job = default_job(slot_next_base % 200);
    slot_next_base++;
    job.input_addr = job_base((slot_next_base - 1) % 200);
    job.format = FMT_INT16;
    job.n = 8192 + 256 + 1024;
    job.m = 10;
    job.start = 0;
    job.ox = 0;
    job.oy = 0;
    job.oz = 0;
    job.tag = $urandom;
    overflow_scene(job, 256);
  endtask

  // a descriptor into the ring and its entry into the ledger; the doorbell is separate
  task automatic slot_post(input job_t job, input string label, output int index,
                           input int expected = SLOT_MODEL, input int client = -1,
                           input int alternative = SLOT_NONE, input bit failed_early = 0);
    slot_entry_t entry;
    job_t copy = job;
    entry.job = job;
    entry.serial = job_serial;
    entry.label = label;
    entry.expected = expected;
    entry.alternative = alternative;
    entry.client = client;
    entry.failed_early = failed_early;
    entry.record_resp = -1;
    slot_ledger.push_back(entry);
    index = slot_ledger.size() - 1;
    post_desc(copy);
    $display("%s: tag %h n=%0d m=%0d split=%0d/%0d/%0d format=%0d mode=%0d k=%0d input %h", label,
             job.tag, job.n, job.m, job.sx, job.sy, job.sz, job.format, job.mode, job.k,
             job.input_addr);
  endtask

  // the next ring slot's fetch returns an error response
  task automatic slot_arm_fetch_error(int resp);
    longint unsigned slot_addr = dring_base + 64 * longint'(dring_prod);
    u_dram.add_error(slot_addr, slot_addr + 63, 0, 1, 0, CL_DESC, resp, 1);
  endtask

  // jobs in flight are lost in a reset
  task automatic slot_abandon();
    for (int i = slot_first_open; i < slot_ledger.size(); i++)
      if (!slot_ledger[i].record_seen) slot_ledger[i].abandoned = 1;
    slot_first_open = slot_ledger.size();
    slot_buserr_expected = '{0, 0, 0};
    slot_held = 0;
    slot_snap_queue.delete();
    slot_snap_busy = 0;
  endtask

  // STATUS fields
  task automatic slot_status(output logic [31:0] value);
    reg_read(REG_STATUS, value);
  endtask

  function automatic int slot_build_phase(logic [31:0] value);
    return int'(value[14:12]);
  endfunction

  function automatic int slot_oldest_phase(logic [31:0] value);
    return int'(value[6:4]);
  endfunction

  // checks after a record

  function automatic longint unsigned slot_sum(longint unsigned bytes[8], int first, int last);
    longint unsigned total = 0;
    for (int i = first; i <= last; i++) total += bytes[i];
    return total;
  endfunction

  task automatic slot_check_registers(int index, int status, int unsigned record_cycles,
                                      bit record_known);
    slot_entry_t entry = slot_ledger[index];
    string label = $sformatf("%s (tag %h)", entry.label, entry.job.tag);
    logic [31:0] expected[3];
    int unsigned perf[16] = entry.perf;
    longint unsigned reads = entry.read_bytes[CL_INGEST] + entry.read_bytes[CL_FILL] +
                             entry.read_bytes[CL_READBACK];
    longint unsigned writes = entry.write_bytes[CL_BUILD] + entry.write_bytes[CL_WRITEBACK] +
                              entry.write_bytes[CL_OUT];
    longint unsigned counted_reads = longint'(perf[PERF_RD_BUILD]) + perf[PERF_RD_SAMPLE] +
                                     perf[PERF_RD_GROUP];
    longint unsigned counted_writes = longint'(perf[PERF_WR_BUILD]) + perf[PERF_WR_SAMPLE] +
                                      perf[PERF_WR_GROUP] + perf[PERF_WR_DONE];
    bit exact = status == STS_OK || status == STS_OK_DROPS;
    bit before_sampling = entry.failed_early || status inside {STS_DESC, STS_CUBE_OVF,
        STS_PAGE_OVF, STS_NOT_ENOUGH} ||
        (status == STS_BUS && entry.err_valid && entry.err_client inside {CL_INGEST, CL_BUILD});

    // bus error registers
    if (entry.failed_early) expected = slot_buserr_expected;
    else if (entry.err_valid)
      expected = '{{26'd0, 2'(entry.err_resp), 3'(entry.err_client), 1'b1}, entry.err_addr[31:0],
                   {24'd0, entry.err_addr[39:32]}};
    else expected = '{0, 0, 0};
    slot_buserr_expected = expected;
    check(entry.buserr[0] == expected[0] && entry.buserr[1] == expected[1] &&
          entry.buserr[2] == expected[2],
          $sformatf("%s: BUSERR_* %h %h %h after its record, expected %h %h %h", label,
                    entry.buserr[0], entry.buserr[1], entry.buserr[2], expected[0], expected[1],
                    expected[2]));

    // counters of this job
    check(longint'(perf[PERF_CYC_JOB]) == longint'(perf[PERF_CYC_BUILD]) + perf[PERF_CYC_SAMPLE] +
          perf[PERF_CYC_GROUP] + perf[PERF_CYC_DONE],
          $sformatf("%s: job cycles %0d differ from the phase cycles %0d + %0d + %0d + %0d", label,
                    perf[PERF_CYC_JOB], perf[PERF_CYC_BUILD], perf[PERF_CYC_SAMPLE],
                    perf[PERF_CYC_GROUP], perf[PERF_CYC_DONE]));
    check(longint'(perf[PERF_CYC_JOB]) <= entry.record_cycle - entry.fetch_cycle,
          $sformatf("%s: job cycles %0d, but only %0d cycles from its fetch to its record", label,
                    perf[PERF_CYC_JOB], entry.record_cycle - entry.fetch_cycle));
    if (record_known && !entry.restarted)
      check(perf[PERF_CYC_JOB] >= record_cycles,
            $sformatf("%s: job cycles %0d below the record's %0d", label, perf[PERF_CYC_JOB],
                      record_cycles));
    check(perf[PERF_WR_DONE] >= 32, $sformatf("%s: %0d bytes written in the finish phase", label,
                                              perf[PERF_WR_DONE]));
    check(perf[PERF_ITERATIONS] <= entry.job.m - 1,
          $sformatf("%s: %0d iterations counted for M %0d", label, perf[PERF_ITERATIONS],
                    entry.job.m));
    if (entry.restarted) begin
      check(counted_writes <= writes,
            $sformatf("%s: written byte counters sum to %0d, the port saw %0d for the job", label,
                      counted_writes, writes));
    end else begin
      check(counted_writes == writes,
            $sformatf("%s: written byte counters sum to %0d, the port saw %0d for the job", label,
                      counted_writes, writes));
    end
    check(counted_reads <= reads, $sformatf("%s: read byte counters sum to %0d, the port saw %0d",
                                            label, counted_reads, reads));
    if (exact) begin
      check(perf[PERF_ITERATIONS] == entry.job.m - 1,
            $sformatf("%s: iteration counter %0d, expected %0d", label, perf[PERF_ITERATIONS],
                      entry.job.m - 1));
      if (!entry.restarted) begin
        check(counted_reads == reads,
              $sformatf("%s: read byte counters sum to %0d, the port saw %0d", label, counted_reads,
                        reads));
        check(perf[PERF_RD_BUILD] == entry.read_bytes[CL_INGEST],
              $sformatf("%s: build read counter %0d, %0d input bytes read", label,
                        perf[PERF_RD_BUILD], entry.read_bytes[CL_INGEST]));
        check(perf[PERF_WR_BUILD] == entry.write_bytes[CL_BUILD],
              $sformatf("%s: build write counter %0d, %0d build bytes written", label,
                        perf[PERF_WR_BUILD], entry.write_bytes[CL_BUILD]));
      end
      if (entry.job.mode == MODE_FPS)
        check(perf[PERF_CYC_GROUP] == 0 && perf[PERF_RD_GROUP] == 0 && perf[PERF_WR_GROUP] == 0,
              $sformatf("%s: grouping counters %0d/%0d/%0d after an FPS job", label,
                        perf[PERF_CYC_GROUP], perf[PERF_RD_GROUP], perf[PERF_WR_GROUP]));
    end
    if (before_sampling) begin
      foreach (perf[i])
        if (i inside {PERF_CYC_SAMPLE, PERF_CYC_GROUP, PERF_RD_SAMPLE, PERF_RD_GROUP,
                      PERF_WR_SAMPLE, PERF_WR_GROUP, PERF_EVALS, PERF_HITS, PERF_MISSES,
                      PERF_ITERATIONS})
          check(perf[i] == 0, $sformatf("%s: PERF[%0d] is %0d for a job that never sampled",
                                        label, i, perf[i]));
    end
    if (entry.failed_early) begin
      check(perf[PERF_RD_BUILD] == 0 && perf[PERF_WR_BUILD] == 0,
            $sformatf("%s: build byte counters %0d/%0d for a job that failed its fetch or check",
                      label, perf[PERF_RD_BUILD], perf[PERF_WR_BUILD]));
      check(perf[PERF_WR_DONE] == 32 && writes == 32,
            $sformatf("%s: %0d bytes counted and %0d seen written for a job that failed its fetch or check",
                      label, perf[PERF_WR_DONE], writes));
    end
  endtask

  // the record of ledger entry index, read by wait_record from slot_addr
  task automatic slot_check(int index, cpl_t cpl, longint unsigned slot_addr);
    slot_entry_t entry;
    string label;
    int model, expected, client;
    longint unsigned start = cycle;
    while (!slot_ledger[index].snapped && cycle - start < 20000) @(posedge clk);
    entry = slot_ledger[index];
    label = $sformatf("%s (tag %h)", entry.label, entry.job.tag);
    check(entry.snapped, $sformatf("%s: no record response seen for the job", label));
    if (!entry.snapped) return;
    check(entry.record_addr == slot_addr && entry.record_resp == RESP_OKAY,
          $sformatf("%s: its record went to %h with response %0d, the host read slot %h", label,
                    entry.record_addr, entry.record_resp, slot_addr));
    model = expected_status(entry.job, entry.serial);
    expected = (entry.expected == SLOT_MODEL) ? model : entry.expected;
    if (cpl.status != expected && entry.alternative != SLOT_NONE)
      expected = (entry.alternative == SLOT_MODEL) ? model : entry.alternative;
    client = (expected == STS_BUS) ? entry.client : -1;
    $display("%s: record status %0d (%s), client %0d, word 7 %h, %0d cycles, response at %0d",
             label, cpl.status, status_name(cpl.status), cpl.client, cpl.err_addr, cpl.cycles,
             entry.record_cycle);

    // word 7 names the failing burst of a job fault
    if (cpl.status == STS_BUS && cpl.client != CL_DESC) begin
      check(entry.err_valid && entry.err_client == cpl.client,
            $sformatf("%s: bus error of client %0d, the port saw %s", label, cpl.client,
                      entry.err_valid ? $sformatf("client %0d fail first", entry.err_client) :
                      "no error"));
      check(cpl.err_addr == entry.err_addr[31:0],
            $sformatf("%s: record word 7 is %h, the failing burst starts at %h", label,
                      cpl.err_addr, entry.err_addr));
    end else begin
      check(cpl.err_addr == 0, $sformatf("%s: record word 7 is %h with status %0d", label,
                                         cpl.err_addr, cpl.status));
    end
    // check_job compares word 7 with the memory model's first error, which must be this job's
    u_dram.first_error_valid = entry.err_valid;
    u_dram.first_error_addr = entry.err_addr;
    u_dram.first_error_client = entry.err_client;
    u_dram.first_error_resp = entry.err_resp;
    check_job(entry.job, entry.serial, cpl, expected, client);
    slot_check_registers(index, cpl.status, cpl.cycles, 1);
  endtask

  // the next record in ring order belongs to ledger entry index
  task automatic slot_next_record(int index, input longint unsigned limit = 0);
    cpl_t cpl;
    longint unsigned slot_addr = cring_base + 32 * longint'(cring_cons);
    wait_record(cpl, limit);
    if (cpl.status < 0) return;
    slot_check(index, cpl, slot_addr);
  endtask

  // a record write that failed, with the queue halted
  task automatic slot_check_failed_record(int index, int resp);
    slot_entry_t entry;
    string label;
    int model;
    logic [31:0] value;
    longint unsigned start = cycle;
    while (!slot_ledger[index].snapped && cycle - start < 20000) @(posedge clk);
    entry = slot_ledger[index];
    label = $sformatf("%s (tag %h)", entry.label, entry.job.tag);
    check(entry.snapped && entry.record_resp == resp,
          $sformatf("%s: record response %0d, expected %0d", label, entry.record_resp, resp));
    if (!entry.snapped) return;
    model = expected_status(entry.job, entry.serial);
    reg_expect(REG_CPL_ERR_TAG, entry.job.tag, {label, ": CPL_ERR_TAG"});
    reg_read(REG_CPL_ERR_STATUS, value);
    check(value[7:0] == model && value[10:8] == 0 && value[31:11] == 0,
          $sformatf("%s: CPL_ERR_STATUS %h, expected status %0d", label, value, model));
    check(dram_read32(entry.record_addr) == POISON,
          $sformatf("%s: the failed record reached memory", label));
    if (model == STS_OK || model == STS_OK_DROPS) begin
      check_samples(entry.job, label);
      if (entry.job.mode != MODE_FPS) check_groups(entry.job, label);
    end
    slot_check_registers(index, model, 0, 0);
  endtask

  // registers after a reset, VERSION and BUILD_TAG of this release included
  task automatic slot_expect_reset_state(string label);
    logic [11:0] zero_regs[] = '{REG_DRING_BASE_LO, REG_DRING_BASE_HI, REG_DRING_SIZE,
                                 REG_DRING_PROD, REG_DRING_CONS, REG_CRING_BASE_LO,
                                 REG_CRING_BASE_HI, REG_CRING_SIZE, REG_CRING_PROD,
                                 REG_CRING_CONS, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_STATUS,
                                 REG_CHECKPOINT, REG_CPL_ERR_TAG, REG_CPL_ERR_STATUS,
                                 REG_BUSERR_INFO, REG_BUSERR_ADDR_LO, REG_BUSERR_ADDR_HI,
                                 REG_JOB_TAG, REG_ITERATION, REG_BUILD_TAG, REG_DBG_CTRL,
                                 REG_DBG_ADDR, REG_DBG_STATUS, REG_DBG_DATA0, REG_DBG_DATA1,
                                 REG_DBG_DATA2};
    reg_expect(REG_ID, ID_VALUE, {label, ": ID"});
    reg_expect(REG_VERSION, VERSION_VALUE, {label, ": VERSION"});
    foreach (zero_regs[i]) reg_expect(zero_regs[i], 0, $sformatf("%s: register %h", label, zero_regs[i]));
    for (int i = 0; i < 16; i++)
      reg_expect(REG_PERF + 12'(4 * i), 0, $sformatf("%s: PERF[%0d]", label, i));
  endtask

  // the register host serves whoever asks first in a cycle, so a poller that asks again at once
  // would starve the snapshots; pollers wait for them, and with the interrupt masked
  // wait_record polls only every 256 cycles
  task automatic slot_yield();
    while (slot_snap_queue.size() > 0) @(posedge clk);
  endtask

  task automatic slot_rings();
    program_rings(8, 8);
    reg_write(REG_IRQ_ENABLE, 0);
  endtask

  task automatic slot_begin();
    u_host.max_delay = 0;
    u_dram.full_speed();
    u_dram.latency = 100;
    slot_rings();
    reg_write(REG_CHECKPOINT, 0);
    fork
      slot_snapshots();
    join_none
  endtask

  // comma-separated case names, every case when none is given
  function automatic bit slot_case_on(string name);
    string list = plus_string("cases", "");
    string item = "";
    if (list == "") return 1;
    for (int i = 0; i <= list.len(); i++) begin
      if (i == list.len() || list[i] == ",") begin
        if (item == name) return 1;
        item = "";
      end else begin
        item = {item, string'(list[i])};
      end
    end
    return 0;
  endfunction
