  // jobs in flight as the memory and register ports show them

  localparam int FLIGHT_REGIONS = 6;
  localparam int FLIGHT_PAIRS = 15;
  localparam int REGION_INPUT = 0;
  localparam int REGION_PAGE_COORD = 1;
  localparam int REGION_PAGE_DIST = 2;
  localparam int REGION_SAMPLE = 3;
  localparam int REGION_COORD = 4;
  localparam int REGION_GROUP = 5;
  localparam longint unsigned ADDRESS_TOP = 64'd1 << 40;
  localparam int CLIENT_READBACK = 6;
  localparam int FLIGHT_REPORTS = 3;

  typedef struct {
    int unsigned tag;
    bit fetch_ok;
    bit valid;
    bit past_top;
    int mode;
    longint unsigned low[FLIGHT_REGIONS];
    longint unsigned high[FLIGHT_REGIONS];
    longint unsigned fetch_cycle;
    int earlier;
    int pairs;
    bit held;
    longint unsigned first_request;
    longint unsigned first_input_read;
    longint unsigned first_overlap_read;
    longint unsigned first_readback;
    longint unsigned last_readback;
    longint unsigned shared_cycles;
    int stray_requests;
    longint unsigned record_aw;
    longint unsigned record_b;
    int record_resp;
    int unsigned record_tag;
    int record_status;
    bit record_done;
  } flight_job_t;

  typedef struct {
    logic [ID_BITS-1:0] id;
    int client;
    longint unsigned addr;
    int beats;
    bit fetch;
    logic [511:0] words;
    bit error;
  } flight_read_t;

  typedef struct {
    logic [ID_BITS-1:0] id;
    int client;
    longint unsigned addr;
    int len;
    bit record;
    int order;
  } flight_write_t;

  // every fetched job in fetch order, and the ones whose record has no response yet
  flight_job_t flight_log[$];
  int flight_open[$];

  flight_read_t flight_reads[$];
  flight_write_t flight_writes[$];
  flight_write_t flight_write_order[$];
  logic [255:0] flight_beats[$];
  logic [255:0] flight_record_beat[int];
  int flight_beat_index = 0;
  int flight_order = 0;
  int flight_reads_open[8];
  int flight_writes_open[8];
  int flight_records = 0;
  bit flight_record_open = 0;
  longint unsigned flight_next_slot = 0;
  int flight_orphans = 0;

  // ring registers as written by the host
  logic [31:0] flight_dring_lo = '0;
  logic [31:0] flight_dring_hi = '0;
  logic [31:0] flight_dring_size = '0;
  logic [31:0] flight_cring_lo = '0;
  logic [31:0] flight_cring_hi = '0;
  logic [31:0] flight_cring_size = '0;
  logic [11:0] flight_reg_addr;
  logic [31:0] flight_reg_data;
  logic [3:0] flight_reg_strobe;
  bit flight_reg_addr_seen = 0;
  bit flight_reg_data_seen = 0;

  // outputs copied at a job's record response, before a later job may write over them
  int unsigned flight_copy_tag[$];
  longint unsigned flight_copy_addr[$];
  longint unsigned flight_copy_bytes[$];
  bit flight_copy_done[$];
  int unsigned flight_copy_words[longint unsigned];

  // cover events, one cycle each
  bit flight_cover_overlap = 0;
  bit flight_cover_readback_build = 0;
  bit flight_cover_past_top = 0;
  bit flight_cover_no_region = 0;
  logic [FLIGHT_PAIRS-1:0] flight_cover_pair = '0;

  function automatic int flight_client(logic [ID_BITS-1:0] id);
    return int'(id[ID_BITS-1-:3]);
  endfunction

  function automatic logic [31:0] flight_merge(logic [31:0] old, logic [31:0] data,
                                               logic [3:0] strobe);
    for (int lane = 0; lane < 4; lane++) if (strobe[lane]) old[8*lane+:8] = data[8*lane+:8];
    return old;
  endfunction

  function automatic longint unsigned flight_dring_base();
    return {flight_dring_hi[7:0], flight_dring_lo[31:6], 6'b0};
  endfunction

  function automatic longint unsigned flight_cring_base();
    return {flight_cring_hi[7:0], flight_cring_lo[31:5], 5'b0};
  endfunction

  function automatic bit flight_in_dring(longint unsigned addr);
    longint unsigned slots = flight_dring_size[16:0];
    return slots >= 2 && addr >= flight_dring_base() && addr < flight_dring_base() + 64 * slots;
  endfunction

  function automatic bit flight_in_cring(longint unsigned addr);
    longint unsigned slots = flight_cring_size[16:0];
    return slots >= 2 && addr >= flight_cring_base() && addr < flight_cring_base() + 32 * slots;
  endfunction

  function automatic string flight_region_name(int region);
    case (region)
      REGION_INPUT: return "input array";
      REGION_PAGE_COORD: return "page coordinates";
      REGION_PAGE_DIST: return "page distances";
      REGION_SAMPLE: return "sample list";
      REGION_COORD: return "sample coordinates";
      REGION_GROUP: return "group table";
      default: return "unknown region";
    endcase
  endfunction

  // pair p compares region p / 5 of the new job with region p % 5 + 1 of the earlier one
  function automatic int flight_pair_index(int new_region, int old_region);
    return 5 * new_region + old_region - 1;
  endfunction

  function automatic string flight_pair_name(int pair);
    return $sformatf("%s against %s", flight_region_name(pair / 5),
                     flight_region_name(pair % 5 + 1));
  endfunction

  function automatic bit flight_overlap(longint unsigned low_a, longint unsigned high_a,
                                         longint unsigned low_b, longint unsigned high_b);
    return high_a > low_a && high_b > low_b && low_a < high_b && low_b < high_a;
  endfunction

  // descriptor fields and regions decoded from the fetched words
  function automatic flight_job_t flight_decode(logic [511:0] words, bit fetch_ok);
    flight_job_t job;
    logic [31:0] word[16];
    int split_x, split_y, split_z, n, m, k, start, ox, oy, oz;
    longint unsigned size[FLIGHT_REGIONS];
    for (int i = 0; i < 16; i++) word[i] = words[32*i+:32];
    job = '{default: 0};
    job.earlier = -1;
    job.fetch_ok = fetch_ok;
    job.tag = fetch_ok ? word[8] : 0;
    job.mode = int'(word[0][1:0]);
    split_x = int'(word[0][11:8]);
    split_y = int'(word[0][15:12]);
    split_z = int'(word[0][19:16]);
    n = int'(word[1][17:0]);
    m = int'(word[2][17:0]);
    start = int'(word[3][16:0]);
    k = int'(word[4][6:0]);
    ox = int'(signed'(word[6][15:0]));
    oy = int'(signed'(word[6][31:16]));
    oz = int'(signed'(word[7][15:0]));
    size[REGION_INPUT] = longint'(n) * (word[0][2] ? 8 : 16);
    size[REGION_PAGE_COORD] = 128 * longint'(hfps_pkg::MaxPages);
    size[REGION_PAGE_DIST] = 64 * longint'(hfps_pkg::MaxPages);
    size[REGION_SAMPLE] = 4 * longint'(m);
    size[REGION_COORD] = 8 * longint'(m);
    size[REGION_GROUP] = (job.mode == MODE_FPS) ? 0 : 4 * longint'(m) * k;
    for (int region = 0; region < FLIGHT_REGIONS; region++) begin
      job.low[region] = longint'(word[9 + region]) << 8;
      job.high[region] = job.low[region] + size[region];
      if (job.high[region] > ADDRESS_TOP) job.past_top = 1;
    end
    job.valid = fetch_ok && job.mode <= MODE_KNN && split_x inside {[1:8]} &&
                split_y inside {[1:8]} && split_z inside {[1:8]} &&
                split_x + split_y + split_z == 17 && n >= 1 && n <= 131072 &&
                m >= 1 && m <= n && start < n && (job.mode == MODE_FPS || (k >= 1 && k <= 64)) &&
                ox >= -32768 && ox <= 0 && oy >= -32768 && oy <= 0 && oz >= -32768 &&
                oz <= 30720 && word[10][3:0] == 0 && word[11][3:0] == 0 && !job.past_top;
    return job;
  endfunction

  // the fifteen pairs of a new job against the job in flight
  function automatic int flight_pairs(flight_job_t new_job, flight_job_t old_job);
    int pairs = 0;
    for (int new_region = REGION_INPUT; new_region <= REGION_PAGE_DIST; new_region++)
      for (int old_region = REGION_PAGE_COORD; old_region <= REGION_GROUP; old_region++)
        if (flight_overlap(new_job.low[new_region], new_job.high[new_region],
                            old_job.low[old_region], old_job.high[old_region]))
          pairs |= 1 << flight_pair_index(new_region, old_region);
    return pairs;
  endfunction

  function automatic string flight_pair_list(int pairs);
    string text = "";
    for (int pair = 0; pair < FLIGHT_PAIRS; pair++)
      if (pairs[pair]) text = {text, (text.len() > 0) ? ", " : "", flight_pair_name(pair)};
    return text;
  endfunction

  function automatic void flight_fetched(logic [511:0] words, bit fetch_ok);
    flight_job_t job = flight_decode(words, fetch_ok);
    job.fetch_cycle = cycle;
    if (flight_open.size() > 0) begin
      flight_job_t old_job = flight_log[flight_open[$]];
      job.earlier = flight_open[$];
      if (job.valid && old_job.fetch_ok) job.pairs = flight_pairs(job, old_job);
      job.held = job.pairs != 0 && old_job.valid;
    end
    flight_log.push_back(job);
    flight_open.push_back(flight_log.size() - 1);
  endfunction

  // requests of the build slot belong to the newest job, those of the sample slot to the oldest
  function automatic void flight_build_request(int client, longint unsigned addr, bit write);
    int index;
    if (flight_open.size() == 0) begin
      flight_orphans++;
      if (flight_orphans <= FLIGHT_REPORTS)
        fail($sformatf("client %0d %s at %h with no job in flight", client,
                       write ? "write" : "read", addr));
      return;
    end
    index = flight_open[$];
    if (flight_log[index].first_request == 0) flight_log[index].first_request = cycle;
    // the first few stray requests of a job are reported, the rest counted at its record
    if (!flight_log[index].valid) begin
      flight_log[index].stray_requests++;
      if (flight_log[index].stray_requests <= FLIGHT_REPORTS)
        fail($sformatf("job tag %h failed its %s but issued a client %0d %s at %h",
                       flight_log[index].tag,
                       flight_log[index].fetch_ok ? "descriptor check" : "fetch", client,
                       write ? "write" : "read", addr));
    end else if (flight_log[index].held && flight_open.size() > 1) begin
      flight_log[index].stray_requests++;
      if (flight_log[index].stray_requests <= FLIGHT_REPORTS)
        fail($sformatf("job tag %h issued a client %0d %s at %h before the record response of job tag %h, which holds it by the region rule (%s)",
                       flight_log[index].tag, client, write ? "write" : "read", addr,
                       flight_log[flight_open[0]].tag, flight_pair_list(flight_log[index].pairs)));
    end
    if (!write && client == CL_INGEST) begin
      if (flight_log[index].first_input_read == 0 && addr >= flight_log[index].low[REGION_INPUT] &&
          addr < flight_log[index].high[REGION_INPUT])
        flight_log[index].first_input_read = cycle;
      if (flight_open.size() > 1) begin
        if (flight_log[index].first_overlap_read == 0) flight_log[index].first_overlap_read = cycle;
        flight_cover_overlap = 1;
      end
    end
  endfunction

  function automatic void flight_record_answered(flight_write_t entry, int resp);
    logic [255:0] beat;
    int index;
    flight_records++;
    flight_record_open = 0;
    if (flight_open.size() == 0) begin
      fail($sformatf("completion record at %h with no job in flight", entry.addr));
      return;
    end
    index = flight_open.pop_front();
    beat = flight_record_beat.exists(entry.order) ? flight_record_beat[entry.order] : '0;
    flight_record_beat.delete(entry.order);
    flight_log[index].record_b = cycle;
    flight_log[index].record_resp = resp;
    flight_log[index].record_tag = beat[31:0];
    flight_log[index].record_status = int'(beat[39:32]);
    flight_log[index].record_done = 1;
    if (flight_log[index].stray_requests > FLIGHT_REPORTS)
      fail($sformatf("job tag %h issued %0d requests in all where it should have issued none",
                     flight_log[index].tag, flight_log[index].stray_requests));
    if (beat[31:0] != flight_log[index].tag)
      fail($sformatf("completion record %0d carries tag %h, the descriptor order gives %h",
                     flight_records, beat[31:0], flight_log[index].tag));
    if (!flight_log[index].fetch_ok) begin
      if (beat[39:32] != STS_BUS || beat[42:40] != CL_DESC)
        fail($sformatf("record of a failed fetch has status %0d client %0d", beat[39:32],
                       beat[42:40]));
    end else if (!flight_log[index].valid) begin
      if (beat[39:32] != STS_DESC)
        fail($sformatf("job tag %h has a descriptor out of range%s but status %0d",
                       flight_log[index].tag, flight_log[index].past_top ?
                       " (a region passes the top of the address space)" : "", beat[39:32]));
      else if (flight_log[index].past_top) flight_cover_past_top = 1;
    end else if (beat[39:32] == STS_DESC) begin
      fail($sformatf("job tag %h has a valid descriptor but the descriptor error status",
                     flight_log[index].tag));
    end

    // the job held by this one may start now
    if (flight_open.size() > 0 && flight_log[flight_open[0]].held &&
        flight_log[flight_open[0]].earlier == index)
      flight_cover_pair = flight_log[flight_open[0]].pairs[FLIGHT_PAIRS-1:0];
    if (flight_open.size() > 0 && flight_log[flight_open[0]].earlier == index &&
        flight_log[flight_open[0]].pairs != 0 && !flight_log[index].valid)
      flight_cover_no_region = 1;

    // output copies of this job
    foreach (flight_copy_tag[i]) begin
      if (flight_copy_done[i] || flight_copy_tag[i] != flight_log[index].tag) continue;
      for (longint unsigned offset = 0; offset < flight_copy_bytes[i]; offset += 4)
        flight_copy_words[flight_copy_addr[i] + offset] = dram_read32(flight_copy_addr[i] + offset);
      flight_copy_done[i] = 1;
    end
  endfunction

  // data beats follow the order of the write addresses
  function automatic void flight_match_beats();
    while (flight_write_order.size() > 0 && flight_beats.size() > 0) begin
      logic [255:0] beat = flight_beats.pop_front();
      if (flight_write_order[0].record && flight_beat_index == 0)
        flight_record_beat[flight_write_order[0].order] = beat;
      flight_beat_index++;
      if (flight_beat_index > flight_write_order[0].len) begin
        void'(flight_write_order.pop_front());
        flight_beat_index = 0;
      end
    end
  endfunction

  always @(posedge clk) begin
    flight_cover_overlap = 0;
    flight_cover_readback_build = 0;
    flight_cover_past_top = 0;
    flight_cover_no_region = 0;
    flight_cover_pair = '0;
    if (!rst_n) begin
      flight_open.delete();
      flight_reads.delete();
      flight_writes.delete();
      flight_write_order.delete();
      flight_beats.delete();
      flight_record_beat.delete();
      flight_beat_index = 0;
      flight_record_open = 0;
      flight_records = 0;
      flight_next_slot = 0;
      foreach (flight_reads_open[i]) flight_reads_open[i] = 0;
      foreach (flight_writes_open[i]) flight_writes_open[i] = 0;
      flight_dring_lo = '0;
      flight_dring_hi = '0;
      flight_dring_size = '0;
      flight_cring_lo = '0;
      flight_cring_hi = '0;
      flight_cring_size = '0;
      flight_reg_addr_seen = 0;
      flight_reg_data_seen = 0;
    end else begin
      // ring registers
      if (s_axil_awvalid === 1'b1 && s_axil_awready === 1'b1) begin
        flight_reg_addr = {s_axil_awaddr[11:2], 2'b00};
        flight_reg_addr_seen = 1;
      end
      if (s_axil_wvalid === 1'b1 && s_axil_wready === 1'b1) begin
        flight_reg_data = s_axil_wdata;
        flight_reg_strobe = s_axil_wstrb;
        flight_reg_data_seen = 1;
      end
      if (flight_reg_addr_seen && flight_reg_data_seen) begin
        flight_reg_addr_seen = 0;
        flight_reg_data_seen = 0;
        case (flight_reg_addr)
          REG_DRING_BASE_LO:
          flight_dring_lo = flight_merge(flight_dring_lo, flight_reg_data, flight_reg_strobe);
          REG_DRING_BASE_HI:
          flight_dring_hi = flight_merge(flight_dring_hi, flight_reg_data, flight_reg_strobe);
          REG_DRING_SIZE:
          flight_dring_size = flight_merge(flight_dring_size, flight_reg_data, flight_reg_strobe);
          REG_CRING_BASE_LO:
          flight_cring_lo = flight_merge(flight_cring_lo, flight_reg_data, flight_reg_strobe);
          REG_CRING_BASE_HI:
          flight_cring_hi = flight_merge(flight_cring_hi, flight_reg_data, flight_reg_strobe);
          REG_CRING_SIZE:
          flight_cring_size = flight_merge(flight_cring_size, flight_reg_data, flight_reg_strobe);
          default: ;
        endcase
      end

      // write responses, before the requests of the same cycle
      if (m_axi_bvalid === 1'b1 && m_axi_bready === 1'b1) begin
        automatic int found = -1;
        foreach (flight_writes[i]) if (flight_writes[i].id == m_axi_bid && found < 0) found = i;
        if (found >= 0) begin
          automatic flight_write_t entry = flight_writes[found];
          flight_writes.delete(found);
          flight_writes_open[entry.client]--;
          if (entry.record) flight_record_answered(entry, int'(m_axi_bresp));
        end
      end

      // read beats
      if (m_axi_rvalid === 1'b1 && m_axi_rready === 1'b1) begin
        automatic int found = -1;
        foreach (flight_reads[i]) if (flight_reads[i].id == m_axi_rid && found < 0) found = i;
        if (found >= 0) begin
          if (flight_reads[found].fetch && flight_reads[found].beats < 2)
            flight_reads[found].words[256*flight_reads[found].beats+:256] = m_axi_rdata;
          if (m_axi_rresp != 0) flight_reads[found].error = 1;
          if (flight_reads[found].client == CLIENT_READBACK && flight_open.size() > 0)
            flight_log[flight_open[0]].last_readback = cycle;
          flight_reads[found].beats++;
          if (m_axi_rlast === 1'b1) begin
            automatic flight_read_t entry = flight_reads[found];
            flight_reads.delete(found);
            flight_reads_open[entry.client]--;
            if (entry.fetch) flight_fetched(entry.words, !entry.error && entry.beats == 2);
          end
        end
      end

      // read requests
      if (m_axi_arvalid === 1'b1 && m_axi_arready === 1'b1) begin
        flight_read_t entry;
        entry = '{default: 0};
        entry.id = m_axi_arid;
        entry.client = flight_client(m_axi_arid);
        entry.addr = longint'(m_axi_araddr);
        entry.fetch = entry.client == CL_DESC && flight_in_dring(entry.addr);
        if (entry.fetch) begin
          automatic int fetching = 0;
          automatic longint unsigned slot = (entry.addr - flight_dring_base()) / 64;
          foreach (flight_reads[i]) if (flight_reads[i].fetch) fetching++;
          if (slot != flight_next_slot)
            fail($sformatf("descriptor fetched from ring slot %0d, the consumer index is %0d", slot,
                           flight_next_slot));
          flight_next_slot = (slot + 1) % flight_dring_size[16:0];
          if (m_axi_arlen != 8'd1)
            fail($sformatf("descriptor fetch at %h of %0d beats", entry.addr, m_axi_arlen + 1));
          if (flight_open.size() + fetching >= 2)
            fail($sformatf("descriptor fetch at %h with %0d jobs in flight", entry.addr,
                           flight_open.size() + fetching));
        end
        if (entry.client == CL_INGEST) flight_build_request(entry.client, entry.addr, 0);
        if (entry.client == CLIENT_READBACK && flight_open.size() > 0 &&
            flight_log[flight_open[0]].first_readback == 0)
          flight_log[flight_open[0]].first_readback = cycle;
        flight_reads.push_back(entry);
        flight_reads_open[entry.client]++;
      end

      // write requests and data
      if (m_axi_awvalid === 1'b1 && m_axi_awready === 1'b1) begin
        flight_write_t entry;
        entry.id = m_axi_awid;
        entry.client = flight_client(m_axi_awid);
        entry.addr = longint'(m_axi_awaddr);
        entry.len = int'(m_axi_awlen);
        entry.record = entry.client == CL_OUT && flight_in_cring(entry.addr);
        entry.order = flight_order++;
        if (entry.client == CL_BUILD) flight_build_request(entry.client, entry.addr, 1);
        if (entry.client == CL_OUT && flight_record_open)
          fail($sformatf("output write at %h while the completion record waits for its response",
                         entry.addr));
        if (entry.record) begin
          if (flight_writes_open[CL_OUT] != 0)
            fail($sformatf("completion record at %h presented with %0d output write bursts unanswered",
                           entry.addr, flight_writes_open[CL_OUT]));
          if (flight_open.size() > 0) flight_log[flight_open[0]].record_aw = cycle;
          flight_record_open = 1;
        end
        flight_writes.push_back(entry);
        flight_write_order.push_back(entry);
        flight_writes_open[entry.client]++;
      end
      if (m_axi_wvalid === 1'b1 && m_axi_wready === 1'b1) flight_beats.push_back(m_axi_wdata);
      flight_match_beats();

      // readback of the sample slot next to the input read of the build slot
      if (flight_reads_open[CLIENT_READBACK] > 0 && flight_reads_open[CL_INGEST] > 0 &&
          flight_open.size() > 1) begin
        flight_log[flight_open[$]].shared_cycles++;
        flight_cover_readback_build = 1;
      end
    end
  end

  cp_overlap_taken: cover property (@(posedge clk) flight_cover_overlap);
  cp_readback_with_build: cover property (@(posedge clk) flight_cover_readback_build);
  cp_region_past_top: cover property (@(posedge clk) flight_cover_past_top);
  cp_failed_job_holds_nothing: cover property (@(posedge clk) flight_cover_no_region);

  // a held job released, one point per region pair that held it
  cp_hold_input_page_coord: cover property (@(posedge clk) flight_cover_pair[0]);
  cp_hold_input_page_dist: cover property (@(posedge clk) flight_cover_pair[1]);
  cp_hold_input_sample: cover property (@(posedge clk) flight_cover_pair[2]);
  cp_hold_input_coord: cover property (@(posedge clk) flight_cover_pair[3]);
  cp_hold_input_group: cover property (@(posedge clk) flight_cover_pair[4]);
  cp_hold_page_coord_page_coord: cover property (@(posedge clk) flight_cover_pair[5]);
  cp_hold_page_coord_page_dist: cover property (@(posedge clk) flight_cover_pair[6]);
  cp_hold_page_coord_sample: cover property (@(posedge clk) flight_cover_pair[7]);
  cp_hold_page_coord_coord: cover property (@(posedge clk) flight_cover_pair[8]);
  cp_hold_page_coord_group: cover property (@(posedge clk) flight_cover_pair[9]);
  cp_hold_page_dist_page_coord: cover property (@(posedge clk) flight_cover_pair[10]);
  cp_hold_page_dist_page_dist: cover property (@(posedge clk) flight_cover_pair[11]);
  cp_hold_page_dist_sample: cover property (@(posedge clk) flight_cover_pair[12]);
  cp_hold_page_dist_coord: cover property (@(posedge clk) flight_cover_pair[13]);
  cp_hold_page_dist_group: cover property (@(posedge clk) flight_cover_pair[14]);

  // test side

  function automatic int flight_find(int unsigned tag);
    for (int i = flight_log.size() - 1; i >= 0; i--) if (flight_log[i].tag == tag) return i;
    return -1;
  endfunction

  function automatic void flight_copy(int unsigned tag, longint unsigned addr,
                                      longint unsigned bytes);
    flight_copy_tag.push_back(tag);
    flight_copy_addr.push_back(addr);
    flight_copy_bytes.push_back(bytes);
    flight_copy_done.push_back(0);
  endfunction

  // copies the outputs of a job at its record, so that they can be put back before the check
  function automatic void flight_copy_outputs(job_t job);
    int k = (job.mode == MODE_FPS) ? 0 : job.k;
    flight_copy(job.tag, job.sample_addr, 4 * longint'(job.m));
    flight_copy(job.tag, job.coord_addr, 8 * longint'(job.m));
    if (k > 0) flight_copy(job.tag, job.group_addr, 4 * longint'(job.m) * k);
  endfunction

  function automatic bit flight_restore(int unsigned tag);
    bit restored = 0;
    foreach (flight_copy_tag[i]) begin
      if (flight_copy_tag[i] != tag || !flight_copy_done[i]) continue;
      for (longint unsigned offset = 0; offset < flight_copy_bytes[i]; offset += 4)
        dram_write32(flight_copy_addr[i] + offset, flight_copy_words[flight_copy_addr[i] + offset]);
      restored = 1;
    end
    return restored;
  endfunction

  function automatic void flight_forget_copies();
    flight_copy_tag.delete();
    flight_copy_addr.delete();
    flight_copy_bytes.delete();
    flight_copy_done.delete();
    flight_copy_words.delete();
  endfunction
