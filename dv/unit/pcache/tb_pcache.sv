/* verilator coverage_off */
module tb_pcache;
  import hfps_pkg::*;

  localparam int unsigned Lines = CFG.cache_lines;
  localparam logic [AddrBits-1:0] CoordBase = 40'h00_0010_0000;
  localparam logic [AddrBits-1:0] DistBase = 40'h00_0090_0000;
  localparam int unsigned RegionBytes = 16384 * PageCoordBytes;

  // knobs, set by the case
  string case_name;
  int    seed;
  int    pages;
  int    requests;
  int    write_pct;
  int    rd_ready_pct;
  int    wr_ready_pct;
  int    dlv_ready_pct;
  int    req_gap_pct;
  int    rd_lat_min;
  int    rd_lat_max;
  int    wr_lat_min;
  int    wr_lat_max;
  int    ret_delay_max;
  int    err_pct;
  bit    wr_youngest_first;
  bit    lanes_hold;
  mode_e mode;
  int    watchdog;

  logic clk;
  logic rst_n;
  int   cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // DUT
  logic       clear;
  logic       discard;
  logic       clear_busy;
  logic       cmd_valid;
  cache_cmd_t cmd;
  logic       flush;
  logic       drop;
  logic       idle;
  logic       req_valid;
  logic       req_ready;
  page_req_t  req;
  logic       dlv_valid;
  logic       dlv_ready;
  page_dlv_t  dlv;
  logic       ret_valid;
  logic       ret_ready;
  page_ret_t  ret;
  logic       rd_req_valid;
  logic       rd_req_ready;
  rd_req_t    rd_req;
  logic       rd_rsp_valid;
  logic       rd_rsp_ready;
  rd_rsp_t    rd_rsp;
  logic       wr_req_valid;
  logic       wr_req_ready;
  wr_req_t    wr_req;
  logic       wr_dat_valid;
  logic       wr_dat_ready;
  wr_dat_t    wr_dat;
  logic       wr_rsp_valid;
  wr_rsp_t    wr_rsp;
  logic       hit;
  logic       miss;
  logic       busy;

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
      .clk_i         (clk),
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

  // errors
  int errors;

  function automatic void fail(string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
  endfunction

  function automatic int chance(int pct);
    return ($urandom_range(99) < pct) ? 1 : 0;
  endfunction

  // memory contents. Coordinates are a fixed function of the page and slot.
  function automatic point_t coord_of(int page, int slot);
    point_t p;
    logic [31:0] h;
    h = (page * 32'h9E37_79B1) ^ (slot * 32'h85EB_CA6B) ^ 32'h1234_5678;
    p.index = IdxBits'(page * Lanes + slot);
    p.pos.x = XBits'(h);
    p.pos.y = YBits'(h >> 15);
    p.pos.z = ZBits'((h >> 7) ^ (h >> 21));
    return p;
  endfunction

  typedef logic [Lanes-1:0][DistBits-1:0] record_t;

  record_t dram[int];

  function automatic record_t dram_record(int page);
    record_t r;
    if (dram.exists(page)) begin
      return dram[page];
    end
    for (int i = 0; i < Lanes; i++) begin
      r[i] = ((page + i) % 3 == 0) ? DistInit : 32'(page * 977 + i * 31);
    end
    return r;
  endfunction

  // reference: every version of a page's record written through ret, and when each was accepted
  record_t versions     [int][$];
  int      version_cycle[int][$];

  function automatic int latest(int page);
    if (!versions.exists(page)) begin
      versions[page].push_back(dram_record(page));
      version_cycle[page].push_back(-1000);
    end
    return versions[page].size() - 1;
  endfunction

  // outstanding requests, matched to deliveries by tag, page and mask
  typedef struct {
    int    page;
    tag_t  tag;
    mask_t mask;
    int    version;
    bit    looked;
    bit    hit;
  } outstanding_t;

  outstanding_t outstanding       [$];
  int           accepted_requests;
  int           delivered;
  int           returned;
  int           lookups;

  // request stream of the case
  typedef struct {
    int    page;
    tag_t  tag;
    mask_t mask;
  } request_t;

  request_t stream     [$];
  bit       req_enable;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid <= 1'b0;
    end else begin
      if (req_valid && req_ready) begin
        outstanding_t o;
        o.page = int'(req.page);
        o.tag = req.tag;
        o.mask = req.mask;
        o.version = latest(int'(req.page));
        o.looked = 0;
        o.hit = 0;
        if (!discard) begin
          outstanding.push_back(o);
        end
        accepted_requests++;
      end
      if (!(req_valid && !req_ready)) begin
        req_valid <= 1'b0;
        if (req_enable && stream.size() != 0 && !chance(req_gap_pct)) begin
          request_t s;
          s = stream.pop_front();
          req_valid <= 1'b1;
          req.page  <= page_t'(s.page);
          req.tag   <= s.tag;
          req.mask  <= s.mask;
        end
      end
    end
  end

  // lanes: check each delivery and return it after a delay
  typedef struct {
    logic [LineBits-1:0] line;
    int                  page;
    int                  due;
  } lane_t;

  lane_t lanes           [$];
  int    dlv_first_valid;
  bit    dlv_seen;

  function automatic void check_delivery(page_dlv_t d);
    int found;
    int page;
    int low;
    int high;
    bit match;
    page  = int'(d.page);
    found = -1;
    // hits leave in lookup order, so a hit delivery is the oldest hit outstanding
    foreach (outstanding[i]) begin
      if (found < 0 && outstanding[i].hit) begin
        found = i;
      end
    end
    if (found >= 0 && !(outstanding[found].page == page && outstanding[found].tag == d.tag
        && outstanding[found].mask == d.mask)) begin
      found = -1;
    end
    if (found < 0) begin
      foreach (outstanding[i]) begin
        if (found < 0 && outstanding[i].looked && !outstanding[i].hit && outstanding[i].page == page
            && outstanding[i].tag == d.tag && outstanding[i].mask == d.mask) begin
          found = i;
        end
      end
    end
    if (found < 0) begin
      fail($sformatf(
           "delivery of page %0d tag %0d matches no looked-up miss and is not the oldest hit",
           page,
           d.tag
           ));
      return;
    end
    for (int i = 0; i < Lanes; i++) begin
      if (d.slot[i] !== coord_of(page, i)) begin
        fail($sformatf(
             "page %0d slot %0d coordinates %h, expected %h", page, i, d.slot[i], coord_of(page, i)
             ));
      end
    end
    if (mode == ModeFps) begin
      // With the lanes always ready a delivery appears two cycles after its line is read, so a ret
      // accepted three cycles before it appears must be in it. Otherwise the read may be anywhere
      // after the lookup.
      low  = outstanding[found].version;
      high = latest(page);
      if (dlv_ready_pct >= 100) begin
        for (int v = low + 1; v <= high; v++) begin
          if (version_cycle[page][v] <= dlv_first_valid - 3) begin
            low = v;
          end
        end
      end
      match = 0;
      for (int v = low; v <= high; v++) begin
        if (d.dval === versions[page][v]) begin
          match = 1;
        end
      end
      if (!match) begin
        int older;
        older = -1;
        for (int v = 0; v < low; v++) begin
          if (d.dval === versions[page][v]) begin
            older = v;
          end
        end
        fail($sformatf(
             "page %0d line %0d distance record is version %0d, expected one of %0d to %0d (requested at %0d, accepted at %0d, appeared at %0d)",
             page,
             d.line,
             older,
             low,
             high,
             outstanding[found].version,
             version_cycle[page][low],
             dlv_first_valid
             ));
      end
    end
    outstanding.delete(found);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dlv_ready <= 1'b0;
      dlv_seen  <= 1'b0;
    end else begin
      dlv_ready <= discard || chance(dlv_ready_pct) != 0;
      if (dlv_valid && !dlv_seen) begin
        dlv_first_valid = cycle;
      end
      dlv_seen <= dlv_valid && !dlv_ready;
      if (dlv_valid && dlv_ready) begin
        lane_t l;
        if (!discard) begin
          check_delivery(dlv);
        end
        l.line = dlv.line;
        l.page = int'(dlv.page);
        l.due  = cycle + $urandom_range(ret_delay_max);
        lanes.push_back(l);
        delivered++;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_valid <= 1'b0;
    end else if (clear) begin
      ret_valid <= 1'b0;
    end else begin
      if (ret_valid && ret_ready && lanes.size() != 0) begin
        int page;
        page = lanes[0].page;
        if (ret.write && !discard) begin
          void'(latest(page));
          versions[page].push_back(ret.dval);
          version_cycle[page].push_back(cycle);
        end
        void'(lanes.pop_front());
        returned++;
      end
      if (!(ret_valid && !ret_ready)) begin
        ret_valid <= 1'b0;
        if (lanes.size() != 0 && !lanes_hold && lanes[0].due <= cycle) begin
          record_t r;
          int page;
          page = lanes[0].page;
          r = versions.exists(page) ? versions[page][versions[page].size()-1] : dram_record(page);
          for (int i = 0; i < Lanes; i++) begin
            if (chance(40)) begin
              r[i] = $urandom();
            end
          end
          ret_valid <= 1'b1;
          ret.line  <= lanes[0].line;
          ret.write <= (mode == ModeFps) && chance(write_pct);
          ret.dval  <= r;
        end
      end
    end
  end

  // memory: reads
  typedef struct {
    logic [AddrBits-1:0] addr;
    int                  beats;
    int                  sent;
    logic [LidBits-1:0]  id;
    int                  due;
    bit                  error;
  } burst_t;

  burst_t reads                [$];
  int     coord_reads;
  int     dist_reads;
  int     rd_beats_outstanding;
  int     error_beats;

  function automatic logic [DataBits-1:0] read_beat(logic [AddrBits-1:0] addr);
    logic [DataBits-1:0] data;
    int page;
    int beat;
    record_t r;
    if (addr >= CoordBase && addr < CoordBase + RegionBytes) begin
      page = int'((addr - CoordBase) / PageCoordBytes);
      beat = int'(((addr - CoordBase) % PageCoordBytes) / 32);
      data = '0;
      for (int i = 0; i < 4; i++) begin
        data[i*64+:64] = 64'(coord_of(page, beat * 4 + i));
      end
    end else begin
      page = int'((addr - DistBase) / PageDistBytes);
      beat = int'(((addr - DistBase) % PageDistBytes) / 32);
      r = dram_record(page);
      data = r[beat*8+:8];
    end
    return data;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_req_ready <= 1'b0;
      rd_rsp_valid <= 1'b0;
      reads.delete();
    end else begin
      rd_req_ready <= chance(rd_ready_pct);
      if (rd_req_valid && rd_req_ready) begin
        burst_t b;
        b.addr = rd_req.addr;
        b.beats = int'(rd_req.len) + 1;
        b.sent = 0;
        b.id = rd_req.id;
        b.due = cycle + $urandom_range(rd_lat_min, rd_lat_max);
        b.error = chance(err_pct);
        if (rd_req.addr >= CoordBase && rd_req.addr < CoordBase + RegionBytes) begin
          coord_reads++;
          if (rd_req.len != 3 || rd_req.addr % PageCoordBytes != 0) begin
            fail($sformatf("coordinate read at %h with len %0d", rd_req.addr, rd_req.len));
          end
        end else if (rd_req.addr >= DistBase && rd_req.addr < DistBase + RegionBytes) begin
          dist_reads++;
          if (rd_req.len != 1 || rd_req.addr % PageDistBytes != 0) begin
            fail($sformatf("distance read at %h with len %0d", rd_req.addr, rd_req.len));
          end
          if (mode != ModeFps) begin
            fail("distance record read in a grouping mode");
          end
        end else begin
          fail($sformatf("read outside the page regions at %h", rd_req.addr));
        end
        foreach (reads[i]) begin
          if (reads[i].id == rd_req.id) begin
            fail("read ID reused while its burst is outstanding");
          end
        end
        reads.push_back(b);
        rd_beats_outstanding += b.beats;
      end
      if (rd_rsp_valid && rd_rsp_ready) begin
        rd_beats_outstanding--;
      end
      if (!(rd_rsp_valid && !rd_rsp_ready)) begin
        int pick;
        int candidates[$];
        rd_rsp_valid <= 1'b0;
        candidates.delete();
        // the oldest burst of each ID may send, in any order across IDs
        foreach (reads[i]) begin
          bit older;
          older = 0;
          for (int j = 0; j < i; j++) begin
            if (reads[j].id == reads[i].id) begin
              older = 1;
            end
          end
          if (!older && reads[i].due <= cycle) begin
            candidates.push_back(i);
          end
        end
        if (candidates.size() != 0) begin
          pick = candidates[$urandom_range(candidates.size()-1)];
          rd_rsp_valid <= 1'b1;
          rd_rsp.data <= read_beat(reads[pick].addr + AddrBits'(32 * reads[pick].sent));
          rd_rsp.id <= reads[pick].id;
          rd_rsp.resp <= (reads[pick].error && reads[pick].sent >= reads[pick].beats / 2) ? RespSlvErr : RespOkay;
          rd_rsp.last <= (reads[pick].sent == reads[pick].beats - 1);
          if (reads[pick].error && reads[pick].sent >= reads[pick].beats / 2) begin
            error_beats++;
          end
          reads[pick].sent++;
          if (reads[pick].sent == reads[pick].beats) begin
            reads.delete(pick);
          end
        end
      end
    end
  end

  // memory: writes, committed when they respond
  typedef struct {
    logic [AddrBits-1:0] addr;
    logic [LidBits-1:0]  id;
    int                  beats;
    record_t             data;
    int                  due;
  } write_t;

  write_t aw_queue         [$];
  write_t responding       [$];
  int     writes;
  int     write_data_beats;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_req_ready <= 1'b0;
      wr_dat_ready <= 1'b0;
      wr_rsp_valid <= 1'b0;
      aw_queue.delete();
      responding.delete();
    end else begin
      wr_req_ready <= chance(wr_ready_pct);
      wr_dat_ready <= chance(wr_ready_pct);
      if (wr_req_valid && wr_req_ready) begin
        write_t w;
        w.addr = wr_req.addr;
        w.id = wr_req.id;
        w.beats = 0;
        w.data = '0;
        if (wr_req.len != 1 || wr_req.addr < DistBase || wr_req.addr >= DistBase + RegionBytes
            || wr_req.addr % PageDistBytes != 0) begin
          fail($sformatf("write-back at %h with len %0d", wr_req.addr, wr_req.len));
        end
        foreach (aw_queue[i]) begin
          if (aw_queue[i].addr == wr_req.addr) begin
            fail("two write-backs of one page on the bus");
          end
        end
        foreach (responding[i]) begin
          if (responding[i].addr == wr_req.addr) begin
            fail("two write-backs of one page on the bus");
          end
        end
        aw_queue.push_back(w);
        writes++;
      end
      if (wr_dat_valid && wr_dat_ready) begin
        int open;
        open = -1;
        foreach (aw_queue[i]) begin
          if (open < 0 && aw_queue[i].beats < 2) begin
            open = i;
          end
        end
        if (open < 0) begin
          fail("write data without an address");
        end else begin
          if (wr_dat.strb != '1) begin
            fail("partial write strobe");
          end
          if (wr_dat.last != (aw_queue[open].beats == 1)) begin
            fail("write last flag out of place");
          end
          aw_queue[open].data[aw_queue[open].beats*8+:8] = wr_dat.data;
          aw_queue[open].beats++;
          write_data_beats++;
          if (aw_queue[open].beats == 2) begin
            write_t w;
            w = aw_queue[open];
            w.due = cycle + $urandom_range(wr_lat_min, wr_lat_max);
            aw_queue.delete(open);
            responding.push_back(w);
          end
        end
      end
      wr_rsp_valid <= 1'b0;
      begin
        int pick;
        pick = -1;
        foreach (responding[i]) begin
          if (responding[i].due <= cycle) begin
            if (pick < 0 || wr_youngest_first || chance(30)) begin
              pick = i;
            end
          end
        end
        if (pick >= 0) begin
          int page;
          page = int'((responding[pick].addr - DistBase) / PageDistBytes);
          dram[page] = responding[pick].data;
          wr_rsp_valid <= 1'b1;
          wr_rsp.id <= responding[pick].id;
          wr_rsp.resp <= RespOkay;
          responding.delete(pick);
        end
      end
    end
  end

  // lookups produce exactly one of hit and miss
  always @(posedge clk) begin
    if (rst_n) begin
      if (hit && miss) begin
        fail("hit and miss in one cycle");
      end
      if (hit || miss) begin
        int next;
        lookups++;
        // lookups follow the request order
        next = -1;
        foreach (outstanding[i]) begin
          if (next < 0 && !outstanding[i].looked) begin
            next = i;
          end
        end
        if (next < 0) begin
          fail("lookup without an outstanding request");
        end else begin
          outstanding[next].looked = 1;
          outstanding[next].hit = hit;
        end
      end
    end
  end

  int hits_seen;
  int misses_seen;

  always @(posedge clk) begin
    if (rst_n && hit) begin
      hits_seen++;
    end
    if (rst_n && miss) begin
      misses_seen++;
    end
  end

  // no new bus request starts under discard
  logic rd_req_valid_prev;
  logic wr_req_valid_prev;
  logic discard_prev;

  always @(posedge clk) begin
    rd_req_valid_prev <= rd_req_valid && !rd_req_ready;
    wr_req_valid_prev <= wr_req_valid && !wr_req_ready;
    discard_prev <= discard;
    if (rst_n && discard && discard_prev) begin
      if (rd_req_valid && !rd_req_valid_prev) begin
        fail("read request started under discard");
      end
      if (wr_req_valid && !wr_req_valid_prev) begin
        fail("write-back started under discard");
      end
    end
  end

  // watchdog
  always @(posedge clk) begin
    if (cycle > watchdog) begin
      fail($sformatf(
           "watchdog: %0d cycles, %0d requests outstanding, %0d lanes",
           cycle,
           outstanding.size(),
           lanes.size()
           ));
      $display("TEST FAILED");
      $finish;
    end
  end

  // steps
  task automatic step(int n = 1);
    repeat (n) @(posedge clk);
  endtask

  task automatic send(int page, int tag = 0, mask_t mask = '1);
    request_t r;
    r.page = page;
    r.tag  = tag_t'(tag);
    r.mask = mask;
    stream.push_back(r);
  endtask

  task automatic drain();
    req_enable = 1;
    while (stream.size() != 0 || req_valid || outstanding.size() != 0 || lanes.size() != 0 || ret_valid) begin
      step();
    end
  endtask

  task automatic wait_idle();
    step(2);
    while (!idle) begin
      step();
    end
  endtask

  task automatic pulse_flush();
    @(negedge clk);
    flush = 1'b1;
    @(negedge clk);
    flush = 1'b0;
    wait_idle();
  endtask

  task automatic pulse_drop();
    @(negedge clk);
    drop = 1'b1;
    @(negedge clk);
    drop = 1'b0;
    step();
  endtask

  task automatic set_mode(mode_e m);
    mode = m;
    @(negedge clk);
    cmd_valid = 1'b1;
    cmd.mode = m;
    cmd.page_coord_addr = CoordBase;
    cmd.page_dist_addr = DistBase;
    @(negedge clk);
    cmd_valid = 1'b0;
  endtask

  // every touched page's record in memory must be its latest version
  task automatic check_memory();
    foreach (versions[page]) begin
      if (dram_record(page) !== versions[page][versions[page].size()-1]) begin
        fail($sformatf("memory holds a stale record of page %0d after the flush", page));
      end
    end
  endtask

  task automatic random_stream(int n, int span, int base = 0);
    for (int i = 0; i < n; i++) begin
      int page;
      if (chance(30) && i > 0) begin
        page = stream.size() != 0 ? stream[$].page : base;
      end else begin
        page = base + $urandom_range(span - 1);
      end
      send(page, $urandom_range(Queries - 1), chance(80) ? '1 : mask_t'($urandom()));
    end
  endtask

  // after a clear the memory is what the next job sees
  task automatic restart_reference();
    versions.delete();
    version_cycle.delete();
    outstanding.delete();
    lanes.delete();
  endtask

  // cases
  task automatic case_random();
    random_stream(requests, pages);
    drain();
    pulse_flush();
    check_memory();
  endtask

  // a dirty page is evicted and requested at once, while its write-back is slow
  task automatic case_refill_during_writeback();
    for (int round = 0; round < 4; round++) begin
      for (int p = 0; p < Lines; p++) begin
        send(round * 1000 + p);
      end
      drain();
      for (int p = 0; p < 8; p++) begin
        send(round * 1000 + Lines + p);
        send(round * 1000 + p);
      end
      drain();
    end
    pulse_flush();
    check_memory();
  endtask

  // a flushed page is written again and evicted, and the memory answers the later write first
  task automatic case_two_writebacks();
    for (int round = 0; round < 6; round++) begin
      for (int p = 0; p < 4; p++) begin
        send(round * 100 + p);
      end
      drain();
      @(negedge clk);
      flush = 1'b1;
      @(negedge clk);
      flush = 1'b0;
      for (int p = 0; p < 4; p++) begin
        send(round * 100 + p);
      end
      drain();
      for (int p = 0; p < Lines; p++) begin
        send(round * 100 + 10 + p);
      end
      drain();
      for (int p = 0; p < 4; p++) begin
        send(round * 100 + p);
      end
      drain();
    end
    pulse_flush();
    check_memory();
  endtask

  // the flushed lines are the first clean victims, so their copies race the refills
  task automatic case_victim_while_copying();
    for (int round = 0; round < 4; round++) begin
      for (int p = 0; p < Lines; p++) begin
        send(round * 1000 + p);
      end
      drain();
      @(negedge clk);
      flush = 1'b1;
      @(negedge clk);
      flush = 1'b0;
      for (int p = 0; p < Lines; p++) begin
        send(round * 1000 + 500 + p);
      end
      drain();
    end
    pulse_flush();
    check_memory();
  endtask

  // one page delivered again and again while its rets land
  task automatic case_ret_hazard();
    for (int i = 0; i < requests; i++) begin
      send($urandom_range(1), i % Queries);
    end
    drain();
    pulse_flush();
    check_memory();
  endtask

  task automatic case_secondary();
    for (int round = 0; round < 20; round++) begin
      int page;
      page = 100 + round;
      for (int t = 0; t < 6; t++) begin
        send(page, t % Queries, t < 3 ? '1 : mask_t'(16'h00FF));
      end
      send(200 + round);
      send(page, 1);
    end
    drain();
    pulse_flush();
    check_memory();
  endtask

  // the lanes keep every delivery, so every line ends up pinned and lookups must wait
  task automatic case_all_pinned();
    int stalled;
    lanes_hold = 1;
    for (int p = 0; p < Lines + 20; p++) begin
      send(p);
    end
    req_enable = 1;
    while (delivered < Lines) begin
      step();
    end
    step(500);
    if (delivered != Lines) begin
      fail($sformatf("%0d deliveries with every line pinned, expected %0d", delivered, Lines));
    end
    stalled = 0;
    repeat (50) begin
      step();
      if (req_valid && !req_ready) begin
        stalled++;
      end
    end
    if (stalled == 0) begin
      fail("requests were not stalled with every line pinned");
    end
    lanes_hold = 0;
    drain();
    pulse_flush();
    check_memory();
  endtask

  // requests that meet the lookup's back-to-back hazards, then the replacement order
  task automatic case_back_to_back();
    int reads_before;
    int misses_before;

    // the second request for a page matches before the first has allocated it
    reads_before = coord_reads;
    for (int p = 0; p < 40; p++) begin
      send(p, 0);
      send(p, 1);
    end
    drain();
    if (coord_reads - reads_before != 40) begin
      fail($sformatf(
           "%0d fills for 40 pages requested twice back to back", coord_reads - reads_before));
    end
    pulse_flush();
    pulse_drop();

    // each page is requested right behind the miss that evicts it, while its write-back is in flight
    for (int p = 0; p < Lines; p++) begin
      send(1000 + p);
    end
    drain();
    wait_idle();
    misses_before = misses_seen;
    for (int p = 0; p < 8; p++) begin
      send(2000 + p);
      send(1000 + p);
    end
    drain();
    wait_idle();
    if (misses_seen - misses_before != 16) begin
      fail($sformatf(
           "%0d misses for 16 requests that each follow the eviction of their page",
           misses_seen - misses_before
           ));
    end
    pulse_flush();
    pulse_drop();

    // a full round of new pages replaces every line, the high-numbered ones included
    write_pct = 0;
    for (int p = 0; p < Lines; p++) begin
      send(3000 + p);
    end
    drain();
    for (int p = 0; p < Lines; p++) begin
      send(4000 + p);
    end
    drain();
    wait_idle();
    misses_before = misses_seen;
    for (int p = 0; p < Lines; p++) begin
      send(3000 + p);
    end
    drain();
    wait_idle();
    if (misses_seen - misses_before != Lines) begin
      fail($sformatf(
           "%0d of %0d pages still cached after a full round of new pages",
           Lines - (misses_seen - misses_before),
           Lines
           ));
    end
    check_memory();
  endtask

  // pages written just before a flush stay cached and clean, and a drop turns them into misses
  task automatic case_flush_drop();
    int hits_before;
    int misses_before;
    random_stream(requests, pages);
    drain();
    pulse_flush();
    check_memory();
    write_pct = 100;
    for (int p = 0; p < 8; p++) begin
      send(5000 + p);
    end
    drain();
    pulse_flush();
    check_memory();
    hits_before = hits_seen;
    for (int p = 0; p < 8; p++) begin
      send(5000 + p);
    end
    drain();
    if (hits_seen - hits_before != 8) begin
      fail($sformatf("%0d hits on 8 cached pages after a flush", hits_seen - hits_before));
    end
    pulse_flush();
    check_memory();
    pulse_drop();
    misses_before = misses_seen;
    for (int p = 0; p < 8; p++) begin
      send(5000 + p);
    end
    drain();
    if (misses_seen - misses_before != 8) begin
      fail($sformatf("%0d misses on 8 pages after a drop", misses_seen - misses_before));
    end
    pulse_flush();
    check_memory();
  endtask

  task automatic case_discard();
    random_stream(requests, pages);
    req_enable = 1;
    step(400);
    @(negedge clk);
    discard = 1'b1;
    step(20);
    req_enable = 0;
    stream.delete();
    while (req_valid || busy || reads.size() != 0 || aw_queue.size() != 0 || responding.size() != 0) begin
      step();
    end
    @(negedge clk);
    clear = 1'b1;
    @(negedge clk);
    clear   = 1'b0;
    discard = 1'b0;
    restart_reference();
    step(5);
    if (!idle) begin
      fail("not idle after the clear");
    end
    random_stream(requests / 2, pages);
    drain();
    pulse_flush();
    check_memory();
  endtask

  // event times for the timing case
  int req_times[$];
  int rd_req_times[$];
  int rd_beat_times[$];
  int dlv_times[$];
  int aw_times[$];
  int w_times[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (req_valid && req_ready) begin
        req_times.push_back(cycle);
      end
      if (rd_req_valid && rd_req_ready) begin
        rd_req_times.push_back(cycle);
      end
      if (rd_rsp_valid && rd_rsp_ready) begin
        rd_beat_times.push_back(cycle);
      end
      if (dlv_valid && dlv_ready) begin
        dlv_times.push_back(cycle);
      end
      if (wr_req_valid && wr_req_ready) begin
        aw_times.push_back(cycle);
      end
      if (wr_dat_valid && wr_dat_ready) begin
        w_times.push_back(cycle);
      end
    end
  end

  task automatic clear_times();
    req_times.delete();
    rd_req_times.delete();
    rd_beat_times.delete();
    dlv_times.delete();
    aw_times.delete();
    w_times.delete();
  endtask

  task automatic budget(string what, int cycles, int limit);
    $display("timing: %s took %0d cycles (budget %0d)", what, cycles, limit);
    if (cycles > limit) begin
      fail($sformatf("%s took %0d cycles, budget %0d", what, cycles, limit));
    end
  endtask

  // latencies against the performance budget, with a memory that never stalls
  task automatic case_timing();
    write_pct = 0;
    for (int p = 0; p < Lines; p++) begin
      send(p);
    end
    drain();
    wait_idle();

    // one miss with a clean victim
    clear_times();
    send(300);
    drain();
    budget("miss to read address", rd_req_times[0] - req_times[0], 4);
    budget("first fill beat to the lanes", dlv_times[0] - rd_beat_times[0], 10);
    wait_idle();

    // eight misses in a row, then the same with dirty victims
    for (int dirty = 0; dirty < 2; dirty++) begin
      write_pct = 100;
      for (int p = 0; p < Lines; p++) begin
        send(1000 * (dirty + 1) + p);
      end
      drain();
      wait_idle();
      write_pct = 0;
      if (dirty == 0) begin
        pulse_flush();
      end
      clear_times();
      for (int p = 0; p < 8; p++) begin
        send(1000 * (dirty + 1) + 500 + p);
      end
      drain();
      wait_idle();
      budget(
          dirty ? "eight misses with dirty victims to their last read address"
                   : "eight misses to their last read address",
          rd_req_times[$] - req_times[0], 4 + 7 * 7 + (dirty ? 2 * 8 : 0));
      budget("eight missed pages to the lanes", dlv_times[$] - req_times[0], 4 + 100 + 10 + 7 * 7);
      if (dirty) begin
        if (w_times.size() != 16) begin
          fail($sformatf("%0d write-back beats for eight dirty victims", w_times.size()));
        end else begin
          budget("sixteen write-back beats", w_times[$] - aw_times[0], 2 * 8 + 2);
        end
      end
    end
    pulse_flush();
    check_memory();
  endtask

  // a reset in mid-traffic abandons everything, and a request waits in the first cycle after it
  task automatic case_reset();
    int gap_pct;

    random_stream(requests, pages);
    req_enable = 1;
    step(300 + $urandom_range(200));
    #2;
    rst_n = 1'b0;
    req_enable = 0;
    stream.delete();
    restart_reference();
    step(2);
    accepted_requests = 0;
    lookups = 0;
    // no random gap before the first request, whose latency is the point of the check
    gap_pct = req_gap_pct;
    req_gap_pct = 0;
    send(7);
    req_enable = 1;
    @(negedge clk);
    rst_n = 1'b1;
    cmd_valid = 1'b1;
    @(negedge clk);
    cmd_valid = 1'b0;
    begin
      int released;
      released = cycle;
      while (accepted_requests == 0) begin
        step();
      end
      if (cycle - released > 3) begin
        fail($sformatf("first request after reset taken after %0d cycles", cycle - released));
      end
    end
    req_gap_pct = gap_pct;
    random_stream(requests / 2, pages);
    drain();
    pulse_flush();
    check_memory();
  endtask

  task automatic case_grouping();
    set_mode(ModeBall);
    random_stream(requests, pages);
    drain();
    wait_idle();
    if (dist_reads != 0 || writes != 0) begin
      fail("grouping read or wrote distance records");
    end
  endtask

  initial begin
    if (!$value$plusargs("case=%s", case_name)) begin
      case_name = "random";
    end
    pages = 100;
    requests = 2000;
    write_pct = 70;
    rd_ready_pct = 70;
    wr_ready_pct = 70;
    dlv_ready_pct = 80;
    req_gap_pct = 20;
    rd_lat_min = 5;
    rd_lat_max = 60;
    wr_lat_min = 5;
    wr_lat_max = 60;
    ret_delay_max = 8;
    err_pct = 0;
    wr_youngest_first = 0;
    lanes_hold = 0;
    watchdog = 400000;
    void'($value$plusargs("pages=%d", pages));
    void'($value$plusargs("requests=%d", requests));

    case (case_name)
      "thrash": begin
        pages = 400;
        err_pct = 5;
        rd_ready_pct = 40;
        wr_ready_pct = 30;
        dlv_ready_pct = 50;
        req_gap_pct = 0;
      end
      "refill_wb": begin
        rd_lat_min  = 2;
        rd_lat_max  = 6;
        wr_lat_min  = 150;
        wr_lat_max  = 300;
        write_pct   = 100;
        req_gap_pct = 0;
      end
      "two_wb": begin
        wr_lat_min = 40;
        wr_lat_max = 200;
        wr_youngest_first = 1;
        write_pct = 100;
      end
      "copy_race": begin
        write_pct = 100;
        rd_lat_min = 1;
        rd_lat_max = 3;
        wr_ready_pct = 20;
        req_gap_pct = 0;
      end
      "ret_hazard": begin
        requests = 3000;
        write_pct = 100;
        ret_delay_max = 3;
        req_gap_pct = 0;
        dlv_ready_pct = 100;
      end
      "secondary": begin
        rd_lat_min = 80;
        rd_lat_max = 120;
      end
      "timing": begin
        rd_ready_pct = 100;
        wr_ready_pct = 100;
        dlv_ready_pct = 100;
        req_gap_pct = 0;
        rd_lat_min = 100;
        rd_lat_max = 100;
        wr_lat_min = 100;
        wr_lat_max = 100;
        ret_delay_max = 0;
      end
      "error_fill": begin
        err_pct = 30;
      end
      "back_to_back": begin
        write_pct = 100;
        req_gap_pct = 0;
        dlv_ready_pct = 100;
      end
      default: begin
      end
    endcase

    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    clear = 1'b0;
    discard = 1'b0;
    cmd_valid = 1'b0;
    cmd = '0;
    flush = 1'b0;
    drop = 1'b0;
    req_enable = 0;
    mode = ModeFps;
    step(3);
    @(negedge clk);
    rst_n = 1'b1;
    set_mode(ModeFps);
    @(negedge clk);
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;

    case (case_name)
      "random", "thrash", "error_fill": case_random();
      "refill_wb": case_refill_during_writeback();
      "two_wb": case_two_writebacks();
      "copy_race": case_victim_while_copying();
      "ret_hazard": case_ret_hazard();
      "secondary": case_secondary();
      "back_to_back": case_back_to_back();
      "all_pinned": case_all_pinned();
      "flush_drop": case_flush_drop();
      "discard": case_discard();
      "grouping": case_grouping();
      "timing": case_timing();
      "reset": case_reset();
      default: fail($sformatf("unknown case %s", case_name));
    endcase

    wait_idle();
    if (outstanding.size() != 0) begin
      fail($sformatf("%0d requests never delivered", outstanding.size()));
    end
    if (case_name != "discard" && lookups != accepted_requests) begin
      fail($sformatf("%0d lookups for %0d requests", lookups, accepted_requests));
    end
    if (err_pct != 0 && error_beats == 0) begin
      fail("no error response was sent");
    end
    $display(
        "case %s: %0d requests, %0d deliveries, %0d hits, %0d misses, %0d coordinate reads, %0d distance reads, %0d write-backs, %0d error beats, %0d cycles",
        case_name, accepted_requests, delivered, hits_seen, misses_seen, coord_reads, dist_reads,
        writes, error_beats, cycle);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
/* verilator coverage_on */
