  // a failed record write swept over the take of the next job, which is aborted in the halt

  // offsets of the failing response from the last beat of the next job's fetch; every cycle within
  // TAKE_SPARE of the take is run
  localparam int TAKE_SPARE = 4;
  localparam int TAKE_STEP = 32;
  localparam int TAKE_PHASE_DRAIN = 6;

  // word 6 ends at the commit, which comes before the record's address is presented. The record
  // then passes the output stage and the memory port, for which 8 cycles are allowed, and the
  // count may begin up to 2 cycles after the take
  localparam int TAKE_COUNT_SLACK = 10;

  // the slowed fetch returns its data this many cycles after the first job's record address, and
  // the early position releases the record's response this many cycles before the data are due
  localparam int TAKE_LEAD = 200;
  localparam int TAKE_EARLY = 8;
  localparam longint unsigned TAKE_RESPONSE_LIMIT = 200_000;

  // what the held record response is released from
  localparam int TAKE_FREE = 0;
  localparam int TAKE_FROM_REQUEST = 1;
  localparam int TAKE_FROM_FETCH = 2;

  typedef struct {
    int id;
    longint unsigned addr;
    longint unsigned aw_cycle;
    longint unsigned b_cycle;
    int resp;
    logic [255:0] beat;
    bit answered;
  } take_record_t;

  typedef struct {
    int extra;
    int anchor;
    bit complete;
    bit placed;
    longint offset;
    bit taken;
    int phase;
    int resume_phase;
    int status;
    int unsigned cycles;
    int unsigned admitted;
    int requests;
    longint unsigned fetch_request;
    longint unsigned fetch_end;
    longint unsigned first_aw;
    longint unsigned released;
    longint unsigned record_aw;
    longint unsigned resume_accept;
    longint unsigned resume_done;
  } take_result_t;

  // port events, counted in cycles of take_clock
  longint unsigned take_clock = 0;
  longint unsigned take_fetch_addr = 0;
  bit take_fetch_open = 0;
  int take_fetch_id = 0;
  longint unsigned take_fetch_request = 0;
  longint unsigned take_fetch_due = 0;
  longint unsigned take_fetch_end = 0;
  int take_anchor = TAKE_FREE;
  longint take_lead = 0;
  bit take_holding = 0;
  longint unsigned take_release = 0;
  longint unsigned take_fail_cycle = 0;
  int take_fail_count = 0;
  int take_build_requests = 0;
  take_record_t take_records[$];
  int take_record_open = -1;
  int take_write_records[$];
  int take_write_beats[$];
  logic [255:0] take_write_data[$];
  int take_record_base = 0;
  int take_beat_index = 0;
  logic [11:0] take_reg_addr;
  logic [31:0] take_reg_data;
  logic [3:0] take_reg_strobe;
  bit take_reg_addr_seen = 0;
  bit take_reg_data_seen = 0;
  bit take_resume_open = 0;
  longint unsigned take_resume_accept = 0;
  longint unsigned take_resume_done = 0;

  always @(posedge clk) begin
    int record;
    logic [255:0] data;
    take_clock++;
    if (rst_n) begin
      if (m_axi_arvalid === 1'b1 && m_axi_arready === 1'b1) begin
        if (int'(m_axi_arid >> (ID_BITS - 3)) == CL_DESC && longint'(m_axi_araddr) == take_fetch_addr) begin
          take_fetch_open = 1;
          take_fetch_id = int'(m_axi_arid);
          take_fetch_request = take_clock;
        end
        if (int'(m_axi_arid >> (ID_BITS - 3)) == CL_INGEST && take_fetch_end != 0) take_build_requests++;
      end
      if (m_axi_rvalid === 1'b1 && m_axi_rready === 1'b1 && m_axi_rlast === 1'b1 && take_fetch_open &&
          int'(m_axi_rid) == take_fetch_id) begin
        take_fetch_open = 0;
        take_fetch_end = take_clock;
      end

      // record beats follow the order of the write addresses
      if (m_axi_awvalid === 1'b1 && m_axi_awready === 1'b1) begin
        record = -1;
        if (int'(m_axi_awid >> (ID_BITS - 3)) == CL_OUT && record_addr(longint'(m_axi_awaddr))) begin
          take_record_t entry;
          entry = '{default: 0};
          entry.id = int'(m_axi_awid);
          entry.addr = longint'(m_axi_awaddr);
          entry.aw_cycle = take_clock;
          take_records.push_back(entry);
          record = take_records.size() - 1;
          take_record_open = record;
        end
        if (int'(m_axi_awid >> (ID_BITS - 3)) == CL_BUILD && take_fetch_end != 0) take_build_requests++;
        take_write_records.push_back(record);
        take_write_beats.push_back(int'(m_axi_awlen) + 1);
      end
      if (m_axi_wvalid === 1'b1 && m_axi_wready === 1'b1) take_write_data.push_back(m_axi_wdata);
      while (take_write_records.size() > 0 && take_write_data.size() > 0) begin
        data = take_write_data.pop_front();
        if (take_write_records[0] >= 0 && take_beat_index == 0) take_records[take_write_records[0]].beat = data;
        take_beat_index++;
        if (take_beat_index == take_write_beats[0]) begin
          void'(take_write_records.pop_front());
          void'(take_write_beats.pop_front());
          take_beat_index = 0;
        end
      end

      // no other output write is open while a record waits for its response
      if (m_axi_bvalid === 1'b1 && m_axi_bready === 1'b1 && int'(m_axi_bid >> (ID_BITS - 3)) == CL_OUT &&
          take_record_open >= 0 && int'(m_axi_bid) == take_records[take_record_open].id) begin
        take_records[take_record_open].b_cycle = take_clock;
        take_records[take_record_open].resp = int'(m_axi_bresp);
        take_records[take_record_open].answered = 1;
        if (m_axi_bresp != 2'b00) begin
          take_fail_cycle = take_clock;
          take_fail_count++;
        end
        take_record_open = -1;
      end

      // the host's write that clears the record error flag
      if (s_axil_awvalid === 1'b1 && s_axil_awready === 1'b1) begin
        take_reg_addr = {s_axil_awaddr[11:2], 2'b00};
        take_reg_addr_seen = 1;
      end
      if (s_axil_wvalid === 1'b1 && s_axil_wready === 1'b1) begin
        take_reg_data = s_axil_wdata;
        take_reg_strobe = s_axil_wstrb;
        take_reg_data_seen = 1;
      end
      if (take_reg_addr_seen && take_reg_data_seen) begin
        take_reg_addr_seen = 0;
        take_reg_data_seen = 0;
        if (take_reg_addr == REG_IRQ_STATUS && take_reg_strobe[0] && take_reg_data[IRQ_CPL_ERR]) begin
          take_resume_accept = take_clock;
          take_resume_open = 1;
        end
      end
      if (s_axil_bvalid === 1'b1 && s_axil_bready === 1'b1 && take_resume_open) begin
        take_resume_done = take_clock;
        take_resume_open = 0;
      end
    end
  end

  // the hold is released between edges, so the memory model presents the response at the next edge
  // and the handshake comes at the one after. The fetch's last beat is known half a cycle ahead,
  // from its valid and ready, which lets a response be placed one cycle after it
  always @(negedge clk) begin
    longint unsigned anchor;
    if (rst_n && take_holding) begin
      if (take_fetch_open && take_fetch_due == 0 && m_axi_rvalid === 1'b1 && m_axi_rready === 1'b1 &&
          m_axi_rlast === 1'b1 && int'(m_axi_rid) == take_fetch_id)
        take_fetch_due = take_clock + 1;
      anchor = (take_anchor == TAKE_FROM_FETCH) ? take_fetch_due : take_fetch_request;
      if (anchor != 0 && longint'(take_clock) >= longint'(anchor) + take_lead) begin
        u_dram.b_hold = 0;
        take_holding = 0;
        take_release = take_clock;
      end
    end
  end

  function automatic void take_clear_events(longint unsigned fetch_addr);
    take_fetch_addr = fetch_addr;
    take_fetch_open = 0;
    take_fetch_request = 0;
    take_fetch_due = 0;
    take_fetch_end = 0;
    take_fail_cycle = 0;
    take_fail_count = 0;
    take_build_requests = 0;
    take_record_base = take_records.size();
    take_resume_accept = 0;
    take_resume_done = 0;
  endfunction

  function automatic void take_hold(longint unsigned addr, int anchor, longint lead);
    take_anchor = anchor;
    take_lead = lead;
    take_release = 0;
    take_holding = anchor != TAKE_FREE;
    u_dram.b_hold_addr = addr;
    u_dram.b_hold = take_holding;
  endfunction

  function automatic int take_record_count();
    return take_records.size() - take_record_base;
  endfunction

  function automatic take_record_t take_record(int index);
    take_record_t entry = '{default: 0};
    if (index < take_record_count()) entry = take_records[take_record_base + index];
    return entry;
  endfunction

  task automatic take_job(output job_t job, input int slot, input int n, input int m);
    job = default_job(slot);
    load_scene(job, SCENE_STREET, n, $urandom, FMT_FP32);
    pick_start(job);
    job.m = (m < int'(ref_admitted_count())) ? m : int'(ref_admitted_count());
  endtask

  // the failed record, its registers and its job's outputs, read during the halt
  task automatic take_check_failed(job_t job, int serial, longint unsigned slot_addr, string label);
    take_record_t entry = take_record(0);
    logic [31:0] value;
    int status = expected_status(job, serial);
    check(take_record_count() >= 1 && entry.answered && entry.resp == RESP_SLVERR,
          $sformatf("%s: the first record of the position was not answered with SLVERR", label));
    check(entry.addr == slot_addr, $sformatf("%s: first record written to %h, the slot is %h", label,
                                             entry.addr, slot_addr));
    check(entry.beat[31:0] == job.tag && entry.beat[39:32] == status && entry.beat[63:40] == 0,
          $sformatf("%s: failed record words 0 and 1 are %h %h, expected tag %h and status %0d", label,
                    entry.beat[31:0], entry.beat[63:32], job.tag, status));
    check(entry.beat[95:64] == ref_admitted_count() && entry.beat[127:96] == ref_crop_drops() &&
          entry.beat[159:128] == ref_nan_drops() && entry.beat[191:160] == job.m,
          $sformatf("%s: failed record counts %0d/%0d/%0d and %0d samples, model %0d/%0d/%0d and %0d",
                    label, entry.beat[95:64], entry.beat[127:96], entry.beat[159:128], entry.beat[191:160],
                    ref_admitted_count(), ref_crop_drops(), ref_nan_drops(), job.m));
    check(entry.beat[223:192] != 0 && entry.beat[255:224] == 0,
          $sformatf("%s: failed record word 6 is %0d and word 7 %h", label, entry.beat[223:192],
                    entry.beat[255:224]));
    check(dram_read32(slot_addr) == POISON, $sformatf("%s: the failed record reached memory", label));
    reg_expect(REG_CPL_ERR_TAG, job.tag, {label, ": CPL_ERR_TAG"});
    reg_expect(REG_CPL_ERR_STATUS, status, {label, ": CPL_ERR_STATUS"});
    reg_expect(REG_BUSERR_INFO, {26'd0, 2'(RESP_SLVERR), 3'(CL_OUT), 1'b1}, {label, ": BUSERR_INFO"});
    reg_expect(REG_BUSERR_ADDR_LO, slot_addr[31:0], {label, ": BUSERR_ADDR_LO"});
    reg_expect(REG_BUSERR_ADDR_HI, {24'd0, slot_addr[39:32]}, {label, ": BUSERR_ADDR_HI"});
    reg_expect(REG_CRING_PROD, cring_cons, {label, ": CRING_PROD after the failed record"});
    reg_read(REG_IRQ_STATUS, value);
    check(value[IRQ_CPL_ERR], $sformatf("%s: IRQ_STATUS %h lacks the record error bit", label, value));
    check_samples(job, {label, ": job of the failed record"});
  endtask

  // one position: the first job's record write fails, its response held until lead cycles after
  // the anchor unless that is TAKE_FREE, and the second job's fetch is slowed by extra cycles. The
  // second job is aborted in the halt and a third job follows
  task automatic take_position(job_t first, job_t second, job_t third, int extra, int anchor, longint lead,
                               output take_result_t result);
    int serials[3];
    longint unsigned slot_addr = cring_base + 32 * longint'(cring_cons);
    longint unsigned fetch_addr = dring_base + 64 * longint'((dring_prod + 1) % dring_size);
    logic [31:0] value;
    cpl_t cpl;
    longint unsigned waited = 0;
    int guard = 0;
    string label;
    result = '{default: 0};
    result.extra = extra;
    result.anchor = anchor;
    first.tag = 32'hA000_0000 + job_serial;
    second.tag = 32'hB000_0000 + job_serial;
    third.tag = 32'hC000_0000 + job_serial;
    u_dram.clear_errors();
    dram_fill(slot_addr, 32, POISON);
    u_dram.add_error(slot_addr, slot_addr + 31, 0, 0, 1, CL_OUT, RESP_SLVERR, 1);
    u_dram.set_slow_range(0, fetch_addr, 64, extra);
    take_clear_events(fetch_addr);
    take_hold(slot_addr, anchor, lead);
    serials[0] = job_serial;
    post_desc(first);
    serials[1] = job_serial;
    post_desc(second);
    ring_doorbell();

    // the host stays off the register bus until the failing response and the fetch have passed,
    // because its accesses could move the block's timing around the take
    while ((take_fail_count == 0 || take_fetch_end == 0) && waited < TAKE_RESPONSE_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (take_holding) begin
      u_dram.b_hold = 0;
      take_holding = 0;
    end
    result.offset = longint'(take_fail_cycle) - longint'(take_fetch_end);
    result.fetch_request = take_fetch_request;
    result.fetch_end = take_fetch_end;
    result.first_aw = take_record(0).aw_cycle;
    result.released = take_release;
    label = $sformatf("failing response %0d cycles after the fetch", result.offset);
    check(take_fetch_end != 0 && take_fail_count == 1,
          $sformatf("%s: fetch end %0d and %0d failing responses seen in %0d cycles", label, take_fetch_end,
                    take_fail_count, waited));
    if (take_fail_count == 0) return;
    result.placed = anchor != TAKE_FREE && take_release != 0 && take_fail_cycle == take_release + 2 &&
                    result.first_aw != 0 && result.first_aw < take_release;
    if (anchor != TAKE_FREE)
      check(result.placed, $sformatf("%s: the record's address came at %0d, its held response was released at %0d and taken at %0d, two cycles after the release expected",
                                     label, result.first_aw, take_release, take_fail_cycle));

    // abort as soon as the halt shows, then resume while the stopped job drains
    do begin
      reg_read(REG_STATUS, value);
      guard++;
    end while (!value[ST_HALTED] && guard < 1000);
    check(value[ST_HALTED], $sformatf("%s: the queue never halted", label));
    result.taken = value[ST_BUILD_BUSY];
    result.phase = int'(value[14:12]);
    reg_write(REG_ABORT, 1);
    check(!value[ST_SAMPLE_BUSY] && !value[ST_REGION_WAIT],
          $sformatf("%s: STATUS %h at the halt", label, value));
    reg_expect(REG_BUILD_TAG, result.taken ? second.tag : first.tag, {label, ": BUILD_TAG in the halt"});
    take_check_failed(first, serials[0], slot_addr, label);
    reg_read(REG_STATUS, value);
    result.resume_phase = int'(value[14:12]);
    reg_write(REG_IRQ_STATUS, 32'h2);

    // the next record takes the failed record's slot
    wait_record(cpl, 200_000);
    if (cpl.status < 0) return;
    result.status = cpl.status;
    result.cycles = cpl.cycles;
    result.admitted = cpl.admitted;
    result.requests = take_build_requests;
    result.record_aw = take_record(1).aw_cycle;
    result.resume_accept = take_resume_accept;
    result.resume_done = take_resume_done;
    check(take_record_count() == 2 && take_record(1).addr == slot_addr && take_record(1).resp == RESP_OKAY,
          $sformatf("%s: %0d records seen, the second at %h", label, take_record_count(),
                    take_record(1).addr));
    check(cpl.tag == second.tag, $sformatf("%s: record in the failed slot has tag %h, expected %h", label,
                                           cpl.tag, second.tag));
    check_job(second, serials[1], cpl, result.taken ? STS_ABORTED : -1);
    $display("%s (fetch slowed by %0d, %s, failed record's address at %0d from the fetch): %s at the halt, build phase %0d and %0d at the resume, status %0d, word 6 %0d, record address %0d cycles after the fetch and %0d after the resume",
             label, extra, anchor == TAKE_FREE ? "natural" : "held", longint'(result.first_aw) - longint'(result.fetch_end),
             result.taken ? "taken" : "not taken", result.phase, result.resume_phase, cpl.status, cpl.cycles,
             result.record_aw - result.fetch_end, result.record_aw - result.resume_done);

    // a clean job after the sequence
    u_dram.clear_slow_ranges();
    serials[2] = job_serial;
    submit(third);
    wait_record(cpl, 200_000);
    if (cpl.status < 0) return;
    check(take_record_count() == 3 &&
          take_record(2).addr == cring_base + 32 * longint'((cring_cons + cring_size - 1) % cring_size),
          $sformatf("%s: the job after the sequence wrote its record to %h", label, take_record(2).addr));
    check_job(third, serials[2], cpl);
    result.complete = 1;
  endtask

  // one run with the response held to the target offset from the fetch's last beat; a target is
  // run once, and one that misses stays unplaced
  task automatic take_place(job_t first, job_t second, job_t third, int extra, longint target,
                            inout take_result_t results[longint]);
    take_result_t result;
    if (results.exists(target)) return;
    take_position(first, second, third, extra, TAKE_FROM_FETCH, target - 2, result);
    result.placed = result.placed && result.complete && result.offset == target;
    check(result.placed, $sformatf("the failing response could not be placed %0d cycles after the fetch (it came %0d after)",
                                   target, result.offset));
    results[target] = result;
  endtask

  function automatic bit take_outcome(take_result_t results[longint], longint offset);
    return results.exists(offset) && results[offset].placed && results[offset].taken;
  endfunction

  // every position before the take runs normally, every one from it on is aborted
  task automatic take_judge(take_result_t result, longint take_offset);
    string label = $sformatf("failing response %0d cycles after the fetch", result.offset);
    longint unsigned since;
    check(result.taken == (result.offset >= take_offset),
          $sformatf("%s: the job %s taken at the halt, the take is at %0d", label,
                    result.taken ? "was" : "was not", take_offset));
    if (result.offset > take_offset && result.offset <= take_offset + TAKE_SPARE)
      check(result.phase == TAKE_PHASE_DRAIN && result.resume_phase == TAKE_PHASE_DRAIN,
            $sformatf("%s: build phase %0d at the abort and %0d at the resume, the stopped job should drain",
                      label, result.phase, result.resume_phase));
    if (result.offset == take_offset)
      check(result.admitted == 0 && result.requests == 0,
            $sformatf("%s: the job taken in the cycle of the failing response admitted %0d points and made %0d input reads and build writes",
                      label, result.admitted, result.requests));

    // word 6 counts from the take, before the halt or after the resume
    if (result.taken) begin
      since = result.record_aw - (result.fetch_end + take_offset);
      check(result.cycles <= since && result.cycles + TAKE_COUNT_SLACK >= since,
            $sformatf("%s: word 6 is %0d, the record's address came %0d cycles after the take",
                      label, result.cycles, since));
    end else begin
      since = result.record_aw - result.resume_done;
      check(result.cycles <= result.record_aw - result.resume_accept &&
            result.cycles + TAKE_COUNT_SLACK >= since,
            $sformatf("%s: word 6 is %0d, the record's address came %0d cycles after the resume",
                      label, result.cycles, since));
    end
  endtask

  task automatic test_cpl_error_take();
    job_t first, second, third;
    take_result_t probe, early;
    take_result_t results[longint];
    int extra;
    int changes = 0;
    longint not_taken, taken, take_offset;
    u_host.max_delay = 0;
    u_dram.full_speed();
    u_dram.latency = 20;
    u_dram.b_delay_min = 10;
    u_dram.b_delay_max = 10;
    program_rings(8, 8);
    reg_write(REG_CHECKPOINT, 0);
    take_job(first, 0, 40, 3);
    take_job(second, 1, 60, 4);
    take_job(third, 2, 100, 6);

    // at natural spacing the fetch ends long before the failing response, so the job is taken
    take_position(first, second, third, 0, TAKE_FREE, 0, probe);
    check(probe.complete && probe.taken && probe.offset > 2 * TAKE_SPARE + 2,
          $sformatf("at natural spacing the failing response comes %0d cycles after the fetch and the job is %s at the halt",
                    probe.offset, probe.taken ? "taken" : "not taken"));
    if (!probe.complete || !probe.taken) return;

    // from here on the fetch is slowed until the first job's record waits on its held response
    // before the descriptor data return, so the response can be placed on any cycle around them
    extra = int'(longint'(probe.first_aw) - longint'(probe.fetch_request)) - u_dram.latency + TAKE_LEAD;
    if (extra < 0) extra = 0;

    // a response before the fetch's last beat leaves the job outside the build slot
    take_position(first, second, third, extra, TAKE_FROM_REQUEST, u_dram.latency + extra - TAKE_EARLY, early);
    check(early.complete && early.placed && early.offset < 0,
          $sformatf("the failing response aimed before the fetch's last beat came %0d cycles after it", early.offset));

    // the take comes at least two cycles after the fetch ends, so one cycle after it the job is
    // outside the build slot; the specification sets no later limit, so the take is found by
    // doubling and then halving
    take_place(first, second, third, extra, 1, results);
    not_taken = 1;
    taken = probe.offset;
    for (longint target = TAKE_STEP; target < taken; target *= 2) begin
      take_place(first, second, third, extra, target, results);
      if (!results[target].placed) break;
      if (results[target].taken) taken = target;
      else not_taken = target;
    end
    while (taken - not_taken > 1) begin
      longint middle = (not_taken + taken) / 2;
      take_place(first, second, third, extra, middle, results);
      if (!results[middle].placed) break;
      if (results[middle].taken) taken = middle;
      else not_taken = middle;
    end
    for (longint target = taken - TAKE_SPARE; target <= taken + TAKE_SPARE; target++)
      take_place(first, second, third, extra, target, results);

    // the take is the first placed position whose job was in the build slot at the halt
    take_offset = probe.offset;
    foreach (results[offset])
      if (results[offset].placed && results[offset].taken && offset < take_offset) take_offset = offset;
    $display("the next job is taken %0d cycles after the last beat of its fetch", take_offset);
    check(take_offset >= 2, $sformatf("job taken %0d cycles after its fetch ended, at least 2 required",
                                      take_offset));
    for (longint offset = take_offset - TAKE_SPARE; offset <= take_offset + TAKE_SPARE; offset++) begin
      check(results.exists(offset) && results[offset].placed,
            $sformatf("no run placed the failing response %0d cycles after the fetch, in the window around the take",
                      offset));
      if (offset > take_offset - TAKE_SPARE && take_outcome(results, offset) != take_outcome(results, offset - 1))
        changes++;
    end
    check(changes == 1, $sformatf("the outcome changes %0d times across the window around the take", changes));

    take_judge(probe, take_offset);
    if (early.complete) take_judge(early, take_offset);
    foreach (results[offset])
      if (results[offset].placed) take_judge(results[offset], take_offset);
    u_dram.latency = 100;
    u_dram.b_delay_min = 1;
    u_dram.b_delay_max = 1;
    expect_idle_status();
  endtask
