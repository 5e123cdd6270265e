/* verilator coverage_off */
module tb_pcache_hazard;
  import hfps_pkg::*;

  localparam int unsigned Lines = CFG.cache_lines;
  localparam logic [AddrBits-1:0] CoordRegion = 40'h10_0000_0000;
  localparam logic [AddrBits-1:0] DistRegion = 40'h20_0000_0000;
  localparam int unsigned Pages = 1 << PageBits;

  typedef logic [Lanes-1:0][DistBits-1:0] record_t;

  logic clk = 0;
  logic rst_n = 1;
  int   cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  logic clear = 0;
  logic discard = 0;
  logic clear_busy;
  logic cmd_valid = 0;
  cache_cmd_t cmd;
  logic flush = 0;
  logic drop = 0;
  logic idle;
  logic req_valid = 0;
  logic req_ready;
  page_req_t req;
  logic dlv_valid;
  logic dlv_ready = 1;
  page_dlv_t dlv;
  logic ret_valid = 0;
  logic ret_ready;
  page_ret_t ret;
  logic rd_req_valid;
  logic rd_req_ready = 1;
  rd_req_t rd_req;
  logic rd_rsp_valid = 0;
  logic rd_rsp_ready;
  rd_rsp_t rd_rsp;
  logic wr_req_valid;
  logic wr_req_ready = 1;
  wr_req_t wr_req;
  logic wr_dat_valid;
  logic wr_dat_ready = 1;
  wr_dat_t wr_dat;
  logic wr_rsp_valid = 0;
  wr_rsp_t wr_rsp;
  logic hit;
  logic miss;
  logic busy;

  hfps_pcache #(
      .CFG       (CFG),
      .cmd_t     (cache_cmd_t),
      .page_req_t(page_req_t),
      .page_dlv_t(page_dlv_t),
      .page_ret_t(page_ret_t),
      .rd_req_t  (rd_req_t),
      .rd_rsp_t  (rd_rsp_t),
      .wr_req_t  (wr_req_t),
      .wr_dat_t  (wr_dat_t),
      .wr_rsp_t  (wr_rsp_t)
  ) u_dut (
      .clk_i         (clk_unit),
      .rst_ni        (rst_n),
      .clear_i       (clear),
      .discard_i     (discard),
      .clear_busy_o  (clear_busy),
      .cmd_valid_i   (cmd_valid),
      .cmd_i         (cmd),
      .flush_i       (flush),
      .drop_i        (drop),
      .idle_o        (idle),
      .req_valid_i   (req_valid),
      .req_ready_o   (req_ready),
      .req_i         (req),
      .dlv_valid_o   (dlv_valid),
      .dlv_ready_i   (dlv_ready),
      .dlv_o         (dlv),
      .ret_valid_i   (ret_valid),
      .ret_ready_o   (ret_ready),
      .ret_i         (ret),
      .rd_req_valid_o(rd_req_valid),
      .rd_req_ready_i(rd_req_ready),
      .rd_req_o      (rd_req),
      .rd_rsp_valid_i(rd_rsp_valid),
      .rd_rsp_ready_o(rd_rsp_ready),
      .rd_rsp_i      (rd_rsp),
      .wr_req_valid_o(wr_req_valid),
      .wr_req_ready_i(wr_req_ready),
      .wr_req_o      (wr_req),
      .wr_dat_valid_o(wr_dat_valid),
      .wr_dat_ready_i(wr_dat_ready),
      .wr_dat_o      (wr_dat),
      .wr_rsp_valid_i(wr_rsp_valid),
      .wr_rsp_i      (wr_rsp),
      .hit_o         (hit),
      .miss_o        (miss),
      .busy_o        (busy)
  );

  // The unit runs on a gated clock as in the block, enabled while busy_o is
  // high or a valid, clear, discard, flush or drop is at its inputs.
  bit   gated = 1;
  logic clock_enable;
  logic enable_latch = 1;
  logic clk_unit;

  assign clock_enable = !gated || !rst_n || busy === 1'b1 || clear || discard || cmd_valid || flush
      || drop || req_valid || ret_valid || rd_rsp_valid || wr_rsp_valid;

  // Taken at the falling edge like a gate's latch, once the enable has
  // settled. A latch on clk itself races the inputs in Verilator.
  always @(negedge clk) enable_latch <= clock_enable;

  assign clk_unit = clk & enable_latch;

  // reporting

  string case_name;
  int errors = 0;
  int checks = 0;

  function automatic void check(bit ok, string message);
    checks++;
    if (!ok) begin
      errors++;
      $error("[%0d] %s: %s", cycle, case_name, message);
    end
  endfunction

  // memory contents

  function automatic point_t point_of(int page, int slot);
    point_t p;
    logic [63:0] h = 64'(page) * 64'h9E37_79B9_7F4A_7C15 ^ 64'(slot) * 64'hC2B2_AE3D_27D4_EB4F;
    p.pos.x = XBits'(h >> 3);
    p.pos.y = YBits'(h >> 21);
    p.pos.z = ZBits'(h >> 40);
    p.index = IdxBits'(page * Lanes + slot);
    return p;
  endfunction

  function automatic record_t initial_record(int page);
    record_t r;
    for (int i = 0; i < Lanes; i++) r[i] = (i % 5 == 0) ? DistInit : 32'(page * 7919 + i * 104729);
    return r;
  endfunction

  record_t memory[int];

  function automatic record_t memory_record(int page);
    return memory.exists(page) ? memory[page] : initial_record(page);
  endfunction

  // every version of a page's record: the memory's at the start of the phase, then each ret with write
  record_t versions[int][$];
  int version_cycle[int][$];

  function automatic int latest(int page);
    if (!versions.exists(page)) begin
      versions[page].push_back(memory_record(page));
      version_cycle[page].push_back(-1);
    end
    return versions[page].size() - 1;
  endfunction

  // latest version accepted at or before a cycle
  function automatic int version_at(int page, int at);
    int v = 0;
    void'(latest(page));
    for (int i = 0; i < versions[page].size(); i++) if (version_cycle[page][i] <= at) v = i;
    return v;
  endfunction

  function automatic int version_of(int page, record_t r);
    int found = -1;
    void'(latest(page));
    for (int i = 0; i < versions[page].size(); i++) if (versions[page][i] === r) found = i;
    return found;
  endfunction

  // requests

  mode_e mode = ModeFps;

  typedef struct {
    int page;
    tag_t tag;
    mask_t mask;
    int accepted;
    int version;
    int looked;
    bit hit;
    bit delivered;
  } request_t;

  request_t requests[$];
  int unclassified = 0;
  int accepted_count = 0;
  int pulse_count = 0;
  int hit_count = 0;
  int miss_count = 0;
  int next_mask = 1;

  // hit_o and miss_o follow the lookups in request order
  always @(posedge clk) begin
    if (rst_n && !discard && (hit === 1'b1 || miss === 1'b1)) begin
      check(!(hit && miss), "hit and miss in one cycle");
      pulse_count++;
      if (hit) hit_count++;
      else miss_count++;
      if (unclassified < requests.size()) begin
        requests[unclassified].looked = cycle;
        requests[unclassified].hit = hit;
        unclassified++;
      end else begin
        check(0, "hit or miss with no request to look up");
      end
    end
  end

  int sends_started = 0;

  task automatic send(int page, tag_t tag = '0);
    mask_t mask = mask_t'(next_mask);
    int ticket = ++sends_started;
    next_mask = (next_mask == (1 << Lanes) - 1) ? 1 : next_mask + 1;
    req_valid <= 1;
    req.page  <= page_t'(page);
    req.tag   <= tag;
    req.mask  <= mask;

    // Ready is read at the falling edge, and valid falls there unless another
    // request has started, so no edge sees two writes of it. Verilator loses
    // a request otherwise.
    @(negedge clk);
    while (!req_ready) @(negedge clk);
    @(posedge clk);
    fork
      begin
        @(negedge clk);
        if (sends_started == ticket) req_valid <= 0;
      end
    join_none

    // booked here, not in a monitor, so the caller sees it at once
    if (!discard) begin
      request_t r;
      r.page = page;
      r.tag = tag;
      r.mask = mask;
      r.accepted = cycle;
      r.version = latest(page);
      r.looked = -1;
      r.hit = 0;
      r.delivered = 0;
      requests.push_back(r);
      accepted_count++;
    end
  endtask

  // lanes: take every delivery, check it and return it in order

  typedef struct {
    logic [LineBits-1:0] line;
    int page;
    int due;
    int delivered;
  } held_t;

  held_t lanes[$];
  int ret_delay = 4;
  int ret_jitter = 0;
  // rets still allowed, or -1 for no limit
  int ret_budget = -1;
  int write_pct = 100;
  int deliveries = 0;
  int rets = 0;

  function automatic void check_delivery(page_dlv_t d);
    int page = int'(d.page);
    int found = -1;
    int low;
    int high;
    int got;
    foreach (requests[i])
    if (found < 0 && !requests[i].delivered && requests[i].page == page && requests[i].tag == d.tag
        && requests[i].mask == d.mask)
      found = i;
    if (found < 0) begin
      check(0, $sformatf(
            "delivery of page %0d mask %h matches no request waiting for it", page, d.mask));
      return;
    end

    // hits leave in the order of their lookups
    if (requests[found].looked >= 0 && requests[found].hit)
      for (int i = 0; i < found; i++)
      check(requests[i].delivered || !(requests[i].looked >= 0 && requests[i].hit), $sformatf(
            "hit on page %0d delivered before the earlier hit on page %0d", page, requests[i].page
            ));
    requests[found].delivered = 1;

    for (int i = 0; i < Lanes; i++)
    check(d.slot[i] === point_of(page, i), $sformatf(
          "page %0d slot %0d holds %h, expected %h", page, i, d.slot[i], point_of(page, i)));

    // The line is read after the lookup's action cycle, one before the pulse,
    // so every ret of the page accepted up to then must be in the record.
    if (mode == ModeFps) begin
      low = requests[found].version;
      if (requests[found].looked >= 0) begin
        int at_action = version_at(page, requests[found].looked - 1);
        if (at_action > low) low = at_action;
      end
      high = latest(page);
      got  = version_of(page, d.dval);
      check(got >= low && got <= high, $sformatf(
            "page %0d delivered record version %0d, expected %0d to %0d (requested %0d, looked up %0d)",
            page,
            got,
            low,
            high,
            requests[found].accepted,
            requests[found].looked
            ));
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && dlv_valid && dlv_ready && enable_latch) begin
      held_t h;
      if (!discard) check_delivery(dlv);
      h.line = dlv.line;
      h.page = int'(dlv.page);
      h.due = cycle + (ret_jitter ? $urandom_range(ret_jitter) : 0) + ret_delay;
      h.delivered = cycle;
      lanes.push_back(h);
      deliveries++;
    end
  end

  // a ret waits for its due cycle and for the budget
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      ret_valid <= 0;
    end else begin
      if (ret_valid && ret_ready) begin
        if (ret.write && mode == ModeFps && !discard) begin
          void'(latest(lanes[0].page));
          versions[lanes[0].page].push_back(ret.dval);
          version_cycle[lanes[0].page].push_back(cycle);
        end
        void'(lanes.pop_front());
        rets++;
      end
      if (!(ret_valid && !ret_ready)) begin
        ret_valid <= 0;
        if (lanes.size() > 0 && ret_budget != 0 && lanes[0].due <= cycle) begin
          record_t r;
          for (int i = 0; i < Lanes; i++) r[i] = $urandom;
          ret_valid <= 1;
          ret.line  <= lanes[0].line;
          ret.write <= mode == ModeFps && $urandom_range(99) < write_pct;
          ret.dval  <= r;
          if (ret_budget > 0) ret_budget--;
        end
      end
    end
  end

  // memory reads, the coordinate record in 4 beats and the distance record in 2

  typedef struct {
    logic [LidBits-1:0] id;
    logic [DataBits-1:0] beat[$];
    int due;
    int page;
    int error_from;
    int sent;
  } burst_t;

  burst_t reads[$];
  int read_latency = 12;
  int read_jitter = 0;
  int dist_extra = 0;
  int coord_reads[int];
  int dist_reads[int];

  function automatic bit page_reading(int page);
    foreach (reads[i]) if (reads[i].page == page) return 1;
    return 0;
  endfunction

  // reads of error_page answer SLVERR from error_beat on
  int error_page = -1;
  bit error_dist = 0;
  int error_beat = 0;
  int error_beats = 0;

  // writes: address, data, and the response that commits them
  typedef struct {
    logic [LidBits-1:0] id;
    int page;
    int beats;
    record_t data;
    int due;
  } write_t;

  write_t writes[$];
  int write_latency = 8;
  int write_jitter = 0;
  bit write_hold = 0;

  function automatic bit write_open(int page);
    foreach (writes[i]) if (writes[i].page == page) return 1;
    return 0;
  endfunction

  always @(posedge clk) begin
    if (rst_n && rd_req_valid && rd_req_ready && enable_latch) begin
      burst_t b;
      logic [AddrBits-1:0] addr;
      int page;
      addr = rd_req.addr;
      b.beat.delete();
      b.id = rd_req.id;
      b.page = -1;
      b.error_from = 99;
      b.sent = 0;
      foreach (reads[i])
      check(reads[i].id != rd_req.id, $sformatf("read ID %0d reused", rd_req.id));
      if (addr >= CoordRegion && addr < CoordRegion + Pages * PageCoordBytes) begin
        page   = int'((addr - CoordRegion) / PageCoordBytes);
        b.page = page;
        check(addr % PageCoordBytes == 0 && rd_req.len == 3, $sformatf(
              "coordinate read at %h of %0d beats", addr, rd_req.len + 1));
        for (int beat = 0; beat < 4; beat++) begin
          logic [DataBits-1:0] data;
          data = '0;
          for (int i = 0; i < 4; i++) data[64*i+:64] = 64'(point_of(page, 4 * beat + i));
          b.beat.push_back(data);
        end
        b.due = cycle + read_latency + (read_jitter ? $urandom_range(read_jitter) : 0);
        if (page == error_page && !error_dist) b.error_from = error_beat;
        coord_reads[page] = coord_reads.exists(page) ? coord_reads[page] + 1 : 1;
      end else if (addr >= DistRegion && addr < DistRegion + Pages * PageDistBytes) begin
        record_t r;
        page   = int'((addr - DistRegion) / PageDistBytes);
        b.page = page;
        check(addr % PageDistBytes == 0 && rd_req.len == 1, $sformatf(
              "distance read at %h of %0d beats", addr, rd_req.len + 1));
        check(mode == ModeFps, "distance record read in a grouping phase");
        check(!write_open(page), $sformatf(
              "page %0d refilled while its write-back has no response", page));
        r = memory_record(page);
        b.beat.push_back(r[7:0]);
        b.beat.push_back(r[15:8]);
        b.due = cycle + read_latency + dist_extra + (read_jitter ? $urandom_range(read_jitter) : 0);
        if (page == error_page && error_dist) b.error_from = error_beat;
        dist_reads[page] = dist_reads.exists(page) ? dist_reads[page] + 1 : 1;
      end else begin
        check(0, $sformatf("read at %h outside the page regions", addr));
      end
      reads.push_back(b);
    end
  end

  // cycle in which the last beat of a page's fill was taken
  int fill_done [int];
  int beat_page;
  bit beat_last;

  // the oldest due burst sends, one beat a cycle, bursts of one ID in order
  always @(posedge clk) begin
    if (rst_n && rd_rsp_valid && rd_rsp_ready && enable_latch && beat_last)
      fill_done[beat_page] = cycle;
    if (!rst_n) begin
      rd_rsp_valid <= 0;
    end else if (!(rd_rsp_valid && !rd_rsp_ready)) begin
      int pick;
      pick = -1;
      rd_rsp_valid <= 0;
      foreach (reads[i]) begin
        bit older;
        older = 0;
        for (int j = 0; j < i; j++) if (reads[j].id == reads[i].id) older = 1;
        if (pick < 0 && !older && reads[i].due <= cycle) pick = i;
      end
      if (pick >= 0) begin
        rd_rsp_valid <= 1;
        rd_rsp.id <= reads[pick].id;
        rd_rsp.data <= reads[pick].beat.pop_front();
        rd_rsp.resp <= reads[pick].sent >= reads[pick].error_from ? RespSlvErr : RespOkay;
        if (reads[pick].sent >= reads[pick].error_from) error_beats++;
        reads[pick].sent++;
        rd_rsp.last <= reads[pick].beat.size() == 0;
        beat_page = reads[pick].page;
        beat_last = reads[pick].beat.size() == 0;
        if (reads[pick].beat.size() == 0) reads.delete(pick);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && wr_req_valid && wr_req_ready && enable_latch) begin
      write_t w;
      logic [AddrBits-1:0] addr;
      addr = wr_req.addr;
      w.id = wr_req.id;
      w.page = int'((addr - DistRegion) / PageDistBytes);
      w.beats = 0;
      w.due = -1;
      check(
          addr >= DistRegion && addr < DistRegion + Pages * PageDistBytes
            && addr % PageDistBytes == 0 && wr_req.len == 1,
          $sformatf("write-back at %h of %0d beats", addr, wr_req.len + 1));
      check(!write_open(w.page), $sformatf("two write-backs of page %0d on the bus", w.page));
      foreach (writes[i]) check(writes[i].id != wr_req.id, $sformatf("write ID %0d reused", w.id));
      writes.push_back(w);
    end
    if (rst_n && wr_dat_valid && wr_dat_ready && enable_latch) begin
      int open;
      open = -1;
      foreach (writes[i]) if (open < 0 && writes[i].beats < 2) open = i;
      if (open < 0) begin
        check(0, "write data with no address");
      end else begin
        check(wr_dat.strb === '1 && wr_dat.last === (writes[open].beats == 1), $sformatf(
              "write-back beat %0d of page %0d has strobes %h and last %b",
              writes[open].beats,
              writes[open].page,
              wr_dat.strb,
              wr_dat.last
              ));
        writes[open].data[8*writes[open].beats+:8] = wr_dat.data;
        writes[open].beats++;
        if (writes[open].beats == 2) begin
          writes[open].due = cycle + write_latency +
              (write_jitter ? $urandom_range(write_jitter) : 0);
          check(version_of(writes[open].page, writes[open].data) >= 0, $sformatf(
                "write-back of page %0d carries no record the page ever held", writes[open].page));
        end
      end
    end
  end

  // a response commits its write, in any order across IDs
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_rsp_valid <= 0;
    end else begin
      int pick;
      pick = -1;
      wr_rsp_valid <= 0;
      if (!write_hold)
        foreach (writes[i]) if (pick < 0 && writes[i].due >= 0 && writes[i].due <= cycle) pick = i;
      if (pick >= 0) begin
        wr_rsp_valid <= 1;
        wr_rsp.id <= writes[pick].id;
        wr_rsp.resp <= RespOkay;
        memory[writes[pick].page] = writes[pick].data;
        writes.delete(pick);
      end
    end
  end

  // every ready but the request FIFO's is throttled to ready_pct
  int ready_pct = 100;
  bit write_address_hold = 0;

  always @(posedge clk) begin
    if (ready_pct < 100) begin
      rd_req_ready <= $urandom_range(99) < ready_pct;
      wr_req_ready <= !write_address_hold && $urandom_range(99) < ready_pct;
      wr_dat_ready <= $urandom_range(99) < ready_pct;
      dlv_ready <= discard || $urandom_range(99) < ready_pct;
    end else begin
      rd_req_ready <= 1;
      wr_req_ready <= !write_address_hold;
      wr_dat_ready <= 1;
      dlv_ready <= 1;
    end
  end

  // an output that waits for its ready must keep the clock running
  always @(posedge clk) begin
    if (rst_n && !enable_latch)
      check(!(dlv_valid || rd_req_valid || wr_req_valid || wr_dat_valid), $sformatf(
            "valid held while the clock is stopped: dlv %b rd %b aw %b w %b",
            dlv_valid,
            rd_req_valid,
            wr_req_valid,
            wr_dat_valid
            ));
  end

  // no new memory request under discard, and idle only with nothing in flight

  // A request raised in the first cycle of discard was decided before it.
  logic rd_req_seen = 0;
  logic wr_req_seen = 0;
  logic discard_before = 0;

  always @(posedge clk) begin
    discard_before <= discard;
    if (rst_n) begin
      if (discard && discard_before && rd_req_valid && !rd_req_seen)
        check(0, $sformatf("read at %h started under discard", rd_req.addr));
      if (discard && discard_before && wr_req_valid && !wr_req_seen)
        check(0, $sformatf("write-back at %h started under discard", wr_req.addr));
      rd_req_seen <= rd_req_valid && !rd_req_ready;
      wr_req_seen <= wr_req_valid && !wr_req_ready;
    end
  end

  always @(posedge clk) begin
    if (rst_n && idle === 1'b1 && !discard) begin
      foreach (lanes[i])
      check(lanes[i].delivered > cycle - 3, $sformatf(
            "idle while line %0d (page %0d) is held since cycle %0d",
            lanes[i].line,
            lanes[i].page,
            lanes[i].delivered
            ));
      foreach (requests[i])
      check(requests[i].delivered || requests[i].accepted > cycle - 3, $sformatf(
            "idle while page %0d requested at %0d is not delivered",
            requests[i].page,
            requests[i].accepted
            ));
    end
  end

  // drain rule at the memory port

  // Under discard busy_o must be high while a request is presented or a read
  // beat, data beat or write response is owed, and low from DrainBound cycles
  // after the last of these. Owed responses are checked only in the case aimed
  // at them, so each drain case fails on its own rule.
  localparam int DrainBound = 4;
  bit drain_watch = 0;
  bit watch_responses = 0;
  int quiet_cycles = 0;
  bit busy_missing = 0;
  bit busy_stuck = 0;
  int discard_at = -1;
  int busy_low_at = -1;
  int last_owed = -1;
  int response_cycles = 0;
  int drain_writes = 0;
  bit address_seen = 0;
  bit read_waiting = 0;
  bit write_waiting = 0;

  function automatic string transfer_work();
    string work = "";
    if (reads.size() > 0 || rd_rsp_valid === 1'b1) work = "a read beat is owed";
    for (int i = writes.size() - 1; i >= 0; i--)
    if (writes[i].beats < 2) work = $sformatf("a data beat of page %0d is owed", writes[i].page);
    if (wr_req_valid === 1'b1) work = $sformatf("the write-back at %h is presented", wr_req.addr);
    if (rd_req_valid === 1'b1) work = $sformatf("the read at %h is presented", rd_req.addr);
    return work;
  endfunction

  function automatic string response_work();
    string work = "";
    if (wr_rsp_valid === 1'b1) work = "a write response is on the bus";
    if (writes.size() > 0)
      work = $sformatf("the write response of page %0d is owed", writes[0].page);
    return work;
  endfunction

  function automatic string owed_work();
    string work = transfer_work();
    return work != "" ? work : response_work();
  endfunction

  function automatic bit bus_idle();
    return owed_work() == "";
  endfunction

  // sampled at the falling edge, once the bus record of the cycle is settled
  always @(negedge clk) begin
    if (wr_req_valid === 1'b1) address_seen = 1;
    if (rst_n && drain_watch) begin
      if (read_waiting && rd_req_valid !== 1'b1) check(0, "read request withdrawn before it was taken");
      if (write_waiting && wr_req_valid !== 1'b1)
        check(0, "write-back address withdrawn before it was taken");
    end
    read_waiting  = rd_req_valid === 1'b1 && !rd_req_ready;
    write_waiting = wr_req_valid === 1'b1 && !wr_req_ready;
    if (rst_n && drain_watch && discard) begin
      string work;
      string checked;
      work = owed_work();
      checked = watch_responses ? work : transfer_work();
      if (discard_at < 0) discard_at = cycle;
      if (busy_low_at < 0 && busy === 1'b0) busy_low_at = cycle;
      if (wr_req_valid && wr_req_ready) drain_writes++;
      if (wr_rsp_valid || writes.size() > 0 && writes[0].beats == 2) response_cycles++;
      if (work != "") begin
        quiet_cycles = 0;
        last_owed = cycle;
        if (checked != "" && busy !== 1'b1 && !busy_missing)
          check(0, $sformatf("busy_o low under discard while %s", checked));
        busy_missing = checked != "" && busy !== 1'b1;
        busy_stuck = 0;
      end else begin
        quiet_cycles++;
        if (quiet_cycles >= DrainBound && busy !== 1'b0 && !busy_stuck)
          check(0, $sformatf(
                "busy_o still high %0d cycles after the last memory work of the drain", quiet_cycles
                ));
        busy_stuck = quiet_cycles >= DrainBound && busy !== 1'b0;
        busy_missing = 0;
      end
    end else begin
      quiet_cycles = 0;
      busy_missing = 0;
      busy_stuck = 0;
    end
  end

  // phases

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic pulse_flush();
    flush <= 1;
    @(posedge clk);
    flush <= 0;
  endtask

  task automatic pulse_drop();
    drop <= 1;
    @(posedge clk);
    drop <= 0;
  endtask

  // a phase command without a clear, as between sampling and grouping
  task automatic command(mode_e phase_mode);
    mode = phase_mode;
    cmd_valid <= 1;
    cmd.mode <= phase_mode;
    cmd.page_coord_addr <= CoordRegion;
    cmd.page_dist_addr <= DistRegion;
    @(posedge clk);
    cmd_valid <= 0;
  endtask

  task automatic start_phase(mode_e phase_mode);
    mode = phase_mode;
    clear <= 1;
    @(posedge clk);
    clear <= 0;
    cmd_valid <= 1;
    cmd.mode <= phase_mode;
    cmd.page_coord_addr <= CoordRegion;
    cmd.page_dist_addr <= DistRegion;
    @(posedge clk);
    cmd_valid <= 0;
    while (clear_busy === 1'b1) @(posedge clk);
    // the cache is empty, so memory is every page's only copy
    versions.delete();
    version_cycle.delete();
    requests.delete();
    unclassified = 0;
  endtask

  // every request delivered and returned, and the cache idle
  task automatic settle(string label, int limit = 20000);
    int start = cycle;
    while (cycle - start < limit && !(idle === 1'b1 && lanes.size() == 0 && !ret_valid
                                      && requests.size() == unclassified
                                      && writes.size() == 0))
      @(posedge clk);
    check(idle === 1'b1 && lanes.size() == 0, $sformatf(
          "%s: not idle after %0d cycles (%0d deliveries held, %0d writes open)",
          label,
          limit,
          lanes.size(),
          writes.size()
          ));
    foreach (requests[i])
      check(requests[i].delivered, $sformatf(
            "%s: page %0d requested at %0d never delivered",
            label,
            requests[i].page,
            requests[i].accepted
            ));
    check(pulse_count == accepted_count, $sformatf(
          "%s: %0d hit or miss pulses for %0d requests", label, pulse_count, accepted_count));
    requests.delete();
    unclassified = 0;
  endtask

  // after a flush memory holds the latest record of every page
  task automatic flush_and_compare(string label);
    pulse_flush();
    wait_cycles(2);
    settle({label, " flush"});
    foreach (versions[page])
      check(memory_record(page) === versions[page][versions[page].size()-1], $sformatf(
            "%s: memory holds version %0d of page %0d after the flush, latest %0d",
            label,
            version_of(
                page, memory_record(page)
            ),
            page,
            versions[page].size() - 1
            ));
  endtask

  function automatic int reads_of(int page);
    return coord_reads.exists(page) ? coord_reads[page] : 0;
  endfunction

  function automatic int dist_reads_of(int page);
    return dist_reads.exists(page) ? dist_reads[page] : 0;
  endfunction

  function automatic void expect_classes(int first, string pattern, string label);
    for (int i = 0; i < pattern.len(); i++) begin
      bit want_hit = pattern[i] == "h";
      check(
          first + i < requests.size() && requests[first+i].looked >= 0
            && requests[first+i].hit == want_hit,
          $sformatf("%s: request %0d should be a %s", label, i, want_hit ? "hit" : "miss"));
    end
  endfunction

  // cached pages 1000 + i, each delivered once and returned with write
  task automatic fill_dirty(int count);
    for (int i = 0; i < count; i++) send(1000 + i);
    settle("fill");
  endtask

  // cases

  // the same page back to back, cold and cached, and two cold pages back to back
  task automatic case_back_to_back();
    int first;
    start_phase(ModeFps);
    coord_reads.delete();
    send(7);
    send(7);
    send(7);
    wait_cycles(4);
    first = 0;
    expect_classes(first, "mmm", "cold page three times");
    settle("cold page three times");
    check(reads_of(7) == 1 && dist_reads_of(7) == 1, $sformatf(
          "page 7 read %0d and %0d times", reads_of(7), dist_reads_of(7)));

    send(7);
    send(7);
    wait_cycles(4);
    expect_classes(0, "hh", "cached page twice");
    settle("cached page twice");
    check(reads_of(7) == 1, "cached page read again");

    for (int round = 0; round < 8; round++) begin
      send(20 + 2 * round);
      send(21 + 2 * round);
    end
    settle("cold pages in pairs");

    // hit, miss, hit of the same page around a miss
    send(7);
    send(40);
    send(7);
    send(40);
    settle("hit and miss interleaved");
    flush_and_compare("back to back");
  endtask

  // a join whose action meets the last beat of the fill, swept over every cycle
  task automatic case_join_fill();
    bit reached[int];
    for (int order = 0; order < 2; order++) begin
      dist_extra = order ? 6 : -6;
      for (int gap = 0; gap < 40; gap++) begin
        int page = 100 + 40 * order + gap;
        int second;
        int action;
        start_phase(ModeFps);
        send(page);
        wait_cycles(gap);
        send(page);
        second = requests.size() - 1;
        while (requests[second].looked < 0) @(posedge clk);
        action = requests[second].looked - 1;
        settle($sformatf("join after %0d cycles", gap));
        reached[action-fill_done[page]] = 1;
        check(reads_of(page) == 1 && dist_reads_of(page) == 1, $sformatf(
              "page %0d read %0d and %0d times", page, reads_of(page), dist_reads_of(page)));
      end
    end
    dist_extra = 0;
    for (int delta = -2; delta <= 3; delta++)
      check(reached.exists(delta), $sformatf(
            "no join was looked up %0d cycles after the last beat of its fill", delta));
  endtask

  task automatic hold_rets();
    ret_budget = 0;
  endtask

  task automatic release_all();
    foreach (lanes[i]) lanes[i].due = cycle;
    ret_budget = -1;
  endtask

  // returns the oldest held delivery alone
  task automatic return_oldest();
    while (ret_valid) @(posedge clk);
    if (lanes.size() > 0) lanes[0].due = cycle;
    ret_budget = 1;
    while (ret_budget != 0 || ret_valid) @(posedge clk);
  endtask

  // waits until every accepted request has been delivered
  task automatic settle_deliveries(int limit = 4000);
    int start = cycle;
    bit done = 0;
    while (!done && cycle - start < limit) begin
      done = 1;
      foreach (requests[i]) if (!requests[i].delivered) done = 0;
      @(posedge clk);
    end
    check(done, "deliveries did not arrive");
  endtask

  // Pins every line but the one of free_page, sent first and returned alone,
  // so that line is the only victim.
  task automatic pin_all_but(int free_page);
    hold_rets();
    send(free_page);
    for (int i = 0; i < Lines - 1; i++) send(3000 + i);
    settle_deliveries();
    return_oldest();
    wait_cycles(4);
  endtask

  task automatic case_victim();
    start_phase(ModeFps);

    // the only victim is hit, and a miss follows at once
    pin_all_but(5000);
    send(5000);
    send(5001);
    wait_cycles(60);
    check(reads_of(5001) == 0 && dist_reads_of(5001) == 0,
          "a miss was filled while every line was pinned");
    release_all();
    settle("hit on the victim, then a miss");

    // a miss evicts the only victim's page, and that page follows at once
    pin_all_but(5002);
    send(5003);
    send(5002);
    wait_cycles(60);
    release_all();
    settle("miss evicting the next page");
    begin
      int again = 0;
      for (int i = 0; i < Lines - 1; i++) again += reads_of(3000 + i) - 1;
      $display("pages 3000 to %0d read again %0d times", 3000 + Lines - 2, again);
    end

    // the same with the write response held back, so the refill must wait for it
    pin_all_but(5004);
    write_hold = 1;
    send(5005);
    send(5004);
    wait_cycles(20);
    release_all();
    wait_cycles(100);
    check(dist_reads_of(5004) == 1, "a dirty page was refilled before its write-back response");
    write_hold = 0;
    settle("miss evicting a dirty page that follows");
    flush_and_compare("victim");
  endtask

  // a ret of a line accepted in the cycle in which the lookup hits that line
  task automatic case_ret_same_cycle();
    int met = 0;
    start_phase(ModeFps);
    send(60);
    settle("first fill");
    // the held delivery goes back between 4 cycles before and 8 after the second request
    for (int offset = 0; offset < 13; offset++) begin
      int start;
      int second;
      int previous;
      ret_delay = 1000;
      send(60);
      settle_deliveries();
      previous = latest(60);
      start = cycle;
      lanes[0].due = start + offset;
      wait_cycles(4);
      send(60);
      second = requests.size() - 1;
      ret_delay = 4;
      while (requests[second].looked < 0 || latest(60) == previous) @(posedge clk);
      if (version_cycle[60][previous+1] == requests[second].looked - 1) met++;
      settle($sformatf("ret %0d cycles after the hit", offset - 4));
    end
    check(met > 0, "no ret was taken in the cycle in which its line was looked up");

    // the line must be free again: pin every other line and take it as victim
    hold_rets();
    for (int i = 0; i < Lines - 1; i++) send(3000 + i);
    settle_deliveries();
    send(5100);
    settle_deliveries(2000);
    release_all();
    settle("victim after the rets");
    flush_and_compare("ret in the lookup cycle");
  endtask

  // a flush pulsed at every offset in a stream of hits, misses and rets with write
  task automatic case_flush();
    for (int offset = 0; offset < 24; offset++) begin
      start_phase(ModeFps);
      fill_dirty(Lines);
      fork
        begin
          for (int i = 0; i < 12; i++) begin
            send((i % 2) ? 1000 + i : 6000 + 100 * offset + i);
          end
        end
        begin
          wait_cycles(offset);
          pulse_flush();
        end
      join
      settle($sformatf("flush at %0d", offset));
      flush_and_compare($sformatf("flush at %0d", offset));
    end
  endtask

  // a drop as soon as it is legal, with write-backs in flight, then the evicted page again
  task automatic case_drop();
    start_phase(ModeFps);
    fill_dirty(Lines);
    write_hold = 1;
    write_latency = 200;
    for (int i = 0; i < 8; i++) send(7000 + i);
    settle_deliveries();
    while (lanes.size() > 0 || ret_valid) @(posedge clk);
    wait_cycles(3);
    check(writes.size() > 0, "no write-back in flight at the drop");
    pulse_drop();
    // dirty records in the lines are lost, and each page is what memory will hold
    versions.delete();
    version_cycle.delete();
    foreach (writes[i]) begin
      versions[writes[i].page].push_back(writes[i].data);
      version_cycle[writes[i].page].push_back(-1);
    end
    fork
      for (int i = 0; i < Lines; i++) send(1000 + i);
      begin
        wait_cycles(60);
        write_hold = 0;
      end
    join
    write_latency = 8;
    settle("requests after the drop");
    flush_and_compare("drop");
  endtask

  // discard raised at every offset in a stream, then a clear and a clean phase
  task automatic case_discard();
    for (int offset = 0; offset < 24; offset++) begin
      start_phase(ModeFps);
      fill_dirty(16);
      fork
        begin
          for (int i = 0; i < 12; i++) send((i % 3 == 0) ? 1000 + i : 8000 + 50 * offset + i);
        end
        begin
          wait_cycles(offset);
          discard <= 1;
        end
      join
      drain_and_clear();

      start_phase(ModeFps);
      for (int i = 0; i < 12; i++) send((i % 3 == 0) ? 1000 + i : 8000 + 50 * offset + i);
      settle($sformatf("phase after discard at %0d", offset));
      check(deliveries == rets, "a delivery was not returned");
    end
  endtask

  // discard meets a miss that waits for a victim, then one that waits for a write-back
  task automatic case_discard_stalled();
    for (int round = 0; round < 2; round++) begin
      int stalled;
      int reads_before;
      start_phase(ModeFps);
      if (round == 0) begin
        pin_all_but(5200);
        send(5200);
        stalled = 5202;
        reads_before = dist_reads_of(stalled);
        send(stalled);
      end else begin
        hold_rets();
        send(5200);
        send(5210);
        for (int i = 0; i < Lines - 2; i++) send(3000 + i);
        settle_deliveries();
        return_oldest();
        return_oldest();
        wait_cycles(4);
        write_hold = 1;
        send(5201);
        while (writes.size() == 0) @(posedge clk);
        stalled = writes[0].page;
        reads_before = dist_reads_of(stalled);
        send(stalled);
      end
      wait_cycles(30);
      check(dist_reads_of(stalled) == reads_before, $sformatf(
            "the stalled miss of page %0d was filled", stalled));
      discard <= 1;
      wait_cycles(3);
      release_all();
      write_hold = 0;
      drain_and_clear();
      start_phase(ModeFps);
      for (int i = 0; i < 8; i++) send(5200 + i);
      settle($sformatf("phase after discard round %0d", round));
      flush_and_compare("discard stalled");
    end
  endtask

  // An error beat on a fill that has joins waiting, with the discard that the
  // sequencer raises a few cycles later. Every beat must still be taken.
  task automatic case_error_fill();
    for (int round = 0; round < 24; round++) begin
      int page = 5300 + round;
      start_phase(ModeFps);
      fill_dirty(8);
      error_page = page;
      error_dist = round % 2;
      error_beat = (round / 2) % (error_dist ? 2 : 4);
      send(page);
      send(page);
      send(1000 + round % 8);
      send(page);
      for (int guard = 0; guard < 2000 && (error_beats == 0 || page_reading(page)); guard++)
      @(posedge clk);
      check(error_beats > 0, "no error beat was sent");
      error_beats = 0;
      wait_cycles(round / 8 + 1);
      discard <= 1;
      drain_and_clear();
      error_page = -1;
      start_phase(ModeFps);
      send(page);
      send(page);
      for (int i = 0; i < 8; i++) send(1000 + i);
      settle($sformatf(
             "phase after an error on beat %0d of the %s record",
             error_beat,
             error_dist ? "distance" : "coordinate"
             ));
      flush_and_compare("error fill");
    end
  endtask

  // the memory port drains, then the clear ends the discard
  task automatic drain_and_clear();
    int saved_delay = ret_delay;
    ret_delay = 0;
    wait_cycles(10);
    while (lanes.size() > 0 || ret_valid || reads.size() > 0 || writes.size() > 0) @(posedge clk);
    wait_cycles(5);
    clear <= 1;
    @(posedge clk);
    clear   <= 0;
    discard <= 0;
    lanes.delete();
    requests.delete();
    unclassified = 0;
    pulse_count = accepted_count;
    ret_delay = saved_delay;
    wait_cycles(2);
    check(idle === 1'b1 && busy === 1'b0, "cache not idle after the clear");
  endtask

  task automatic raise_discard();
    discard_at = -1;
    busy_low_at = -1;
    last_owed = -1;
    response_cycles = 0;
    drain_writes = 0;
    discard <= 1;
  endtask

  // Ends the drain as the sequencer does, once busy_o is low and the memory
  // port is idle, then clears. A drain that never ends stops the test.
  task automatic end_drain(string label, int limit);
    int start = cycle;
    wait_cycles(2);
    @(negedge clk);
    while (cycle - start < limit && !(busy === 1'b0 && bus_idle())) @(negedge clk);
    if (!(busy === 1'b0 && bus_idle())) begin
      check(0, $sformatf(
            "%s: drain not ended %0d cycles after discard (busy_o %b, %s)",
            label,
            limit,
            busy,
            bus_idle() ? "memory port idle" : owed_work()
            ));
      $display("TEST FAILED");
      $finish;
    end
    $display(
        "%s: discard at %0d, busy_o first low at %0d, last memory work at %0d, %0d cycles with a write response owed, %0d write-backs taken under discard, drain ended at %0d",
        label, discard_at, busy_low_at, last_owed, response_cycles, drain_writes, cycle);
    clear <= 1;
    @(posedge clk);
    clear   <= 0;
    discard <= 0;
    lanes.delete();
    requests.delete();
    unclassified = 0;
    pulse_count = accepted_count;
    versions.delete();
    version_cycle.delete();
    wait_cycles(2);
    check(idle === 1'b1 && busy === 1'b0 && clear_busy !== 1'b1, $sformatf(
          "%s: cache not idle after the clear", label));
  endtask

  task automatic wait_lookups(string label, int count);
    for (int guard = 0; guard < 2000 && unclassified < count; guard++) @(posedge clk);
    check(unclassified >= count, $sformatf(
          "%s: %0d of %0d requests looked up", label, unclassified, count));
  endtask

  // the job after a drain, with no second clear
  task automatic clean_job(string label);
    int count = 24;
    string misses = "";
    string hits = "";
    for (int i = 0; i < count; i++) begin
      misses = {misses, "m"};
      hits   = {hits, "h"};
    end
    command(ModeFps);
    for (int pass = 0; pass < 2; pass++) begin
      for (int i = 0; i < count; i++) send(i < 16 ? 1000 + i : 9000 + i);
      wait_lookups(label, count);
      expect_classes(0, pass ? hits : misses, $sformatf("%s, pass %0d", label, pass));
      settle($sformatf("%s, pass %0d", label, pass));
    end
    flush_and_compare(label);
  endtask

  // discard with one to four flush write-backs written and answered 200 cycles late
  task automatic case_discard_wresp();
    int saved_latency = write_latency;
    drain_watch = 1;
    watch_responses = 1;
    for (int round = 0; round < 4; round++) begin
      int complete = 0;
      string label;
      start_phase(ModeFps);
      fill_dirty(16);
      write_latency = 200;
      write_jitter = 0;
      pulse_flush();
      for (int guard = 0; guard < 2000 && complete <= round; guard++) begin
        @(negedge clk);
        complete = 0;
        foreach (writes[i]) if (writes[i].beats == 2) complete++;
      end
      label = $sformatf("round %0d, %0d write responses owed", round, complete);
      check(complete > round, $sformatf("%s: expected %0d", label, round + 1));
      raise_discard();
      end_drain(label, 1000);
      check(response_cycles >= 150, $sformatf(
            "%s: a write response was owed under discard for only %0d cycles",
            label,
            response_cycles
            ));
      write_latency = saved_latency;
      clean_job(label);
    end
  endtask

  // discard 0 to 11 cycles after a flush, then with the address channel held
  // until 20 cycles into the drain, so later records wait behind one address
  task automatic case_discard_unissued();
    int before_any = 0;
    int held = 0;
    drain_watch = 1;
    for (int round = 0; round < 16; round++) begin
      bit hold = round >= 12;
      int offset = hold ? 10 * (round - 11) : round;
      string label;
      start_phase(ModeFps);
      fill_dirty(16);
      write_address_hold = hold;
      wait_cycles(2);
      address_seen = 0;
      pulse_flush();
      wait_cycles(offset);
      // past the edge, so the address presented in this cycle is seen
      #2;
      label = $sformatf("round %0d, discard %0d cycles after the flush", round, offset);
      if (hold) label = {label, " with the address channel held"};
      if (!address_seen && wr_req_valid !== 1'b1) before_any++;
      if (hold && wr_req_valid === 1'b1) held++;
      raise_discard();
      if (hold) begin
        wait_cycles(20);
        write_address_hold = 0;
      end
      end_drain(label, 400);
      clean_job(label);
    end
    $display("%0d rounds with no write-back address before discard, %0d with one held", before_any,
             held);
    check(before_any > 0, "no round raised discard before the first write-back address");
    check(held > 0, "no round raised discard with a write-back address held");
  endtask

  // A line holds at most 63 pins, so with the rets held back the 64th delivery of one page
  // waits for a ret. The deliveries of the page held by the lanes are counted every cycle.
  localparam int PinLimit = 63;
  int pin_page = -1;
  int pin_held_max = 0;

  always @(posedge clk) begin
    if (pin_page >= 0) begin
      int held;
      held = 0;
      foreach (lanes[i]) if (lanes[i].page == pin_page) held++;
      if (held > pin_held_max) pin_held_max = held;
    end
  end

  task automatic case_pin_full();
    start_phase(ModeFps);
    send(90);
    settle("first fill");
    pin_page = 90;
    ret_delay = 300;
    for (int i = 0; i < PinLimit + 8; i++) send(90, tag_t'(i));
    ret_delay = 4;
    settle("a full pin count");
    pin_page = -1;
    check(pin_held_max == PinLimit, $sformatf(
          "%0d deliveries of one page held at once, expected %0d", pin_held_max, PinLimit));
    flush_and_compare("pin full");
  endtask

  // one page pinned by many requests at once
  task automatic case_pin_count();
    start_phase(ModeFps);
    send(90);
    settle("first fill");
    ret_delay = 300;
    for (int i = 0; i < 40; i++) send(90, tag_t'(i));
    for (int i = 0; i < Lines + 8; i++) send(9000 + i);
    ret_delay = 4;
    settle("many pins of one line");
    flush_and_compare("pin count");
  endtask

  // bursts of back-to-back requests over a pool a little larger than the cache
  int pool = 80;
  int stream_page = 0;

  task automatic random_setup();
    void'($value$plusargs("pages=%d", pool));
    void'($value$plusargs("ready_pct=%d", ready_pct));
    write_pct = 70;
    ret_delay = 0;
    ret_jitter = 12;
    read_latency = 4;
    read_jitter = 30;
    write_latency = 2;
    write_jitter = 40;
  endtask

  task automatic random_stream(int count);
    for (int i = 0; i < count; i++) begin
      case ($urandom_range(
          9
      ))
        0, 1, 2: ;
        3: stream_page = (stream_page + 1) % pool;
        default: stream_page = $urandom_range(pool - 1);
      endcase
      send(12000 + stream_page, tag_t'($urandom));
      if ($urandom_range(3) == 0) wait_cycles($urandom_range(3));
      if (mode == ModeFps && $urandom_range(399) == 0) pulse_flush();
    end
  endtask

  task automatic case_random();
    int count = 3000;
    void'($value$plusargs("requests=%d", count));
    random_setup();
    start_phase(ModeFps);
    random_stream(count);
    settle("random stream");
    flush_and_compare("random");
  endtask

  // Jobs of a sampling phase, a flush, a grouping phase on the same lines
  // and a drop, with a discard in some of them.
  task automatic case_phases();
    random_setup();
    for (int job = 0; job < 8; job++) begin
      bit fatal = job % 3 == 1;
      start_phase(ModeFps);
      fork
        random_stream(600);
        if (fatal) begin
          wait_cycles($urandom_range(50, 600));
          discard <= 1;
        end
      join
      if (fatal) begin
        drain_and_clear();
        continue;
      end
      settle($sformatf("job %0d sampling", job));
      flush_and_compare($sformatf("job %0d sampling", job));
      command(ModeBall);
      random_stream(600);
      settle($sformatf("job %0d grouping", job));
      pulse_drop();
      command(ModeFps);
      random_stream(300);
      settle($sformatf("job %0d after the drop", job));
      flush_and_compare($sformatf("job %0d after the drop", job));
    end
  endtask

  initial begin
    int timeout;
    if (!$value$plusargs("case=%s", case_name)) case_name = "back_to_back";
    if ($test$plusargs("free_clock")) gated = 0;
    if (!$value$plusargs("timeout=%d", timeout)) timeout = 400000;
    fork
      begin
        wait_cycles(timeout);
        check(0, $sformatf("watchdog after %0d cycles", timeout));
        $display("TEST FAILED");
        $finish;
      end
    join_none

    #1 rst_n = 0;
    req = '0;
    cmd = '0;
    ret = '0;
    rd_rsp = '0;
    wr_rsp = '0;
    wait_cycles(3);
    rst_n = 1;
    wait_cycles(3);

    case (case_name)
      "back_to_back": case_back_to_back();
      "join_fill": case_join_fill();
      "victim": case_victim();
      "ret_same_cycle": case_ret_same_cycle();
      "flush": case_flush();
      "drop": case_drop();
      "discard": case_discard();
      "pin_count": case_pin_count();
      "pin_full": case_pin_full();
      "random": case_random();
      "phases": case_phases();
      "discard_stalled": case_discard_stalled();
      "error_fill": case_error_fill();
      "discard_wresp": case_discard_wresp();
      "discard_unissued": case_discard_unissued();
      default: check(0, "unknown case");
    endcase

    $display("case %s: %0d checks, %0d errors, %0d requests, %0d hits, %0d misses, %0d cycles",
             case_name, checks, errors, accepted_count, hit_count, miss_count, cycle);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
/* verilator coverage_on */
