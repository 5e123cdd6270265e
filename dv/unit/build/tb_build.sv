/* verilator coverage_off */
module tb_build;
  import hfps_pkg::*;
  import build_model_pkg::*;

  localparam longint CoordBase = 40'h10_0000_0000;
  localparam longint DistBase = 40'h20_0000_1000;
  localparam int StallLimit = 20_000;

  // splits that fill the configured code width, the default one first
  localparam bit Small = (CubeBits == 14);
  localparam int Sx = Small ? 6 : 7;
  localparam int Sy = Small ? 6 : 7;
  localparam int Sz = Small ? 2 : 3;
  localparam int Ax = Small ? 7 : 8;
  localparam int Ay = Small ? 6 : 8;
  localparam int Az = 1;
  localparam int Bx = Small ? 5 : 6;
  localparam int By = Small ? 5 : 6;
  localparam int Bz = Small ? 4 : 5;

  logic clk;
  logic rst_n;
  logic clear;
  logic discard;
  logic clear_busy;
  bank_t bld_bank;
  bank_t smp_bank;
  logic cmd_valid;
  logic cmd_ready;
  build_cmd_t cmd;
  logic pt_valid;
  logic pt_ready;
  point_t pt;
  logic in_done;
  logic done;
  logic fault;
  status_e status;
  logic start_found;
  point_t start_point;
  logic wr_req_valid;
  logic wr_req_ready;
  wr_req_t wr_req;
  logic wr_dat_valid;
  logic wr_dat_ready;
  wr_dat_t wr_dat;
  logic wr_rsp_valid;
  wr_rsp_t wr_rsp;
  logic occ_re;
  logic [OccWordBits-1:0] occ_addr;
  logic [63:0] occ_rdata;
  logic ptr_re;
  cube_t ptr_addr;
  cube_ptr_t ptr_rdata;
  logic ptab_re;
  cube_ptr_t ptab_addr;
  ptab_entry_t ptab_rdata;
  logic next_re;
  page_t next_addr;
  page_t next_rdata;
  logic box_re;
  page_t box_addr;
  box_t box_rdata;
  logic dbg_req_valid;
  dbg_req_t dbg_req;
  logic dbg_rsp_valid;
  dbg_data_t dbg_rsp;
  logic busy;

  hfps_build #(
      .CFG         (CFG),
      .cmd_t       (build_cmd_t),
      .point_t     (point_t),
      .ptab_entry_t(ptab_entry_t),
      .wr_req_t    (wr_req_t),
      .wr_dat_t    (wr_dat_t),
      .wr_rsp_t    (wr_rsp_t),
      .dbg_req_t   (dbg_req_t)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .clear_i        (clear),
      .discard_i      (discard),
      .clear_busy_o   (clear_busy),
      .bld_bank_i     (bld_bank),
      .smp_bank_i     (smp_bank),
      .cmd_valid_i    (cmd_valid),
      .cmd_ready_o    (cmd_ready),
      .cmd_i          (cmd),
      .pt_valid_i     (pt_valid),
      .pt_ready_o     (pt_ready),
      .pt_i           (pt),
      .in_done_i      (in_done),
      .done_o         (done),
      .fault_o        (fault),
      .status_o       (status),
      .start_found_o  (start_found),
      .start_o        (start_point),
      .wr_req_valid_o (wr_req_valid),
      .wr_req_ready_i (wr_req_ready),
      .wr_req_o       (wr_req),
      .wr_dat_valid_o (wr_dat_valid),
      .wr_dat_ready_i (wr_dat_ready),
      .wr_dat_o       (wr_dat),
      .wr_rsp_valid_i (wr_rsp_valid),
      .wr_rsp_i       (wr_rsp),
      .occ_re_i       (occ_re),
      .occ_addr_i     (occ_addr),
      .occ_rdata_o    (occ_rdata),
      .ptr_re_i       (ptr_re),
      .ptr_addr_i     (ptr_addr),
      .ptr_rdata_o    (ptr_rdata),
      .ptab_re_i      (ptab_re),
      .ptab_addr_i    (ptab_addr),
      .ptab_rdata_o   (ptab_rdata),
      .next_re_i      (next_re),
      .next_addr_i    (next_addr),
      .next_rdata_o   (next_rdata),
      .box_re_i       (box_re),
      .box_addr_i     (box_addr),
      .box_rdata_o    (box_rdata),
      .dbg_req_valid_i(dbg_req_valid),
      .dbg_req_i      (dbg_req),
      .dbg_rsp_valid_o(dbg_rsp_valid),
      .dbg_rsp_o      (dbg_rsp),
      .busy_o         (busy)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  int errors;
  longint cycle;
  longint last_progress;

  task automatic fail(input string msg);
    errors++;
    $error("%0t: %s", $time, msg);
    if (errors > 20) begin
      $display("TEST FAILED");
      $finish;
    end
  endtask

  // knobs
  int in_valid_pct;
  int aw_ready_pct;
  int w_ready_pct;
  bit expect_quiet;

  // memory side
  typedef struct {
    longint addr;
    int     beats;
  } aw_t;

  aw_t aw_q[$];
  int beat_in_burst;
  longint rsp_due[$];
  logic [63:0] slot_data[int];
  int slot_writes[int];
  int dist_beats[int];
  int coord_bursts;
  int dist_bursts;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_req_ready <= 1'b0;
      wr_dat_ready <= 1'b0;
      wr_rsp_valid <= 1'b0;
      wr_rsp <= '0;
      beat_in_burst = 0;
      aw_q.delete();
      rsp_due.delete();
    end else begin
      if (expect_quiet && (wr_req_valid || wr_dat_valid)) fail("write after done");
      if (wr_req_valid && wr_req_ready) begin
        aw_t a;
        a.addr  = longint'(wr_req.addr);
        a.beats = int'(wr_req.len) + 1;
        if (wr_req.id != '0) fail("write id");
        if ((a.addr >> 12) != ((a.addr + 32 * a.beats - 1) >> 12)) fail("write crosses 4 KiB");
        if (a.addr >= DistBase) begin
          if (a.beats != 2 || (a.addr - DistBase) % 64 != 0)
            fail($sformatf("bad distance burst %h", a.addr));
          dist_bursts++;
        end else begin
          if (a.beats != 1 || a.addr < CoordBase)
            fail($sformatf("bad coordinate burst %h", a.addr));
          coord_bursts++;
        end
        aw_q.push_back(a);
        last_progress = cycle;
      end
      if (wr_dat_valid && wr_dat_ready) begin
        if (aw_q.size() == 0) fail("write data before its address");
        else begin
          aw_t a;
          longint addr;
          a = aw_q[0];
          addr = a.addr + 32 * beat_in_burst;
          if (wr_dat.last != (beat_in_burst == a.beats - 1)) fail("write last flag");
          if (a.addr >= DistBase) begin
            int page;
            page = int'((a.addr - DistBase) / 64);
            if (wr_dat.data !== '1 || wr_dat.strb !== '1)
              fail($sformatf("distance record of page %0d not all ones", page));
            dist_beats[page] = dist_beats.exists(page) ? dist_beats[page] + 1 : 1;
          end else begin
            for (int s = 0; s < 4; s++) begin
              logic [7:0] strobe;
              int key;
              strobe = wr_dat.strb[8*s+:8];
              key = int'((addr - CoordBase) / 8) + s;
              if (strobe == 8'hFF) begin
                slot_data[key]   = wr_dat.data[64*s+:64];
                slot_writes[key] = slot_writes.exists(key) ? slot_writes[key] + 1 : 1;
              end else if (strobe != 8'h00) begin
                fail($sformatf("partial slot strobe %h", strobe));
              end
            end
          end
          beat_in_burst++;
          if (beat_in_burst == a.beats) begin
            beat_in_burst = 0;
            void'(aw_q.pop_front());
            rsp_due.push_back(cycle + $urandom_range(2, 30));
          end
        end
        last_progress = cycle;
      end
      wr_req_ready <= ($urandom_range(99) < aw_ready_pct);
      // the memory port takes data only after its address
      wr_dat_ready <= ($urandom_range(99) < w_ready_pct) && (aw_q.size() != 0);
      if (rsp_due.size() != 0 && rsp_due[0] <= cycle) begin
        void'(rsp_due.pop_front());
        wr_rsp_valid <= 1'b1;
        wr_rsp <= '0;
      end else begin
        wr_rsp_valid <= 1'b0;
      end
    end
  end

  // every debug answer needs a request of a build table before it, also right after reset
  int dbg_open;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dbg_open <= 0;
    end else begin
      if (dbg_rsp_valid && dbg_open == 0 && !(dbg_req_valid && dbg_req.table_sel <= DbgPageBox)) begin
        $error("debug answer without a request");
        $display("TEST FAILED");
        $finish;
      end
      dbg_open <= dbg_open + int'(dbg_req_valid && dbg_req.table_sel <= DbgPageBox) - int'(dbg_rsp_valid);
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (pt_valid && pt_ready) last_progress <= cycle;
    if (dbg_rsp_valid || clear_busy || occ_re) last_progress <= cycle;
    if (cycle - last_progress > StallLimit) begin
      $error("watchdog: no progress for %0d cycles", StallLimit);
      $display("TEST FAILED");
      $finish;
    end
  end

  // driver
  point_t points[$];
  build_model model;
  int done_count;
  longint build_cycles;

  // readers of the sample bank, counted by the build bank's phase
  bit readers_stop;
  phase_e job_phase;
  int cube_reads[phase_e];
  int dbg_reads[phase_e];

  always @(posedge clk) begin
    if (done) done_count++;
  end

  // a job builds into the bank after the sample bank, chosen with its clear
  task automatic clear_tables();
    longint start;
    @(posedge clk);
    clear <= 1'b1;
    bld_bank <= bank_t'((int'(smp_bank) + 1) % Banks);
    job_phase = PhaseClear;
    @(posedge clk);
    clear <= 1'b0;
    start = cycle;
    @(posedge clk);
    if (!clear_busy) fail("clear_busy not raised after the clear pulse");
    while (clear_busy) @(posedge clk);
    if (cycle - start > OccWords + 16) fail($sformatf("clear took %0d cycles", cycle - start));
    job_phase = PhaseBuild;
  endtask

  // with a model of the sample bank given, its tables are read through the cube ports and the
  // debug window from the clear until done
  task automatic run_build(input int sx, input int sy, input int sz, input int start_index,
                           input string name, input bit check_tables,
                           input build_model sample = null);
    readers_stop = 0;
    fork
      if (sample != null) read_sample_bank(sample);
      begin
        feed_build(sx, sy, sz, start_index, name);
        readers_stop = 1;
      end
    join
    job_phase = PhaseIdle;
    @(posedge clk);
    smp_bank <= bld_bank;
    check_result(start_index);
    if (check_tables) check_all_tables();
    repeat (40) @(posedge clk);
    if (rsp_due.size() != 0 || aw_q.size() != 0) fail("write responses left over");
    expect_quiet = 0;
    if (busy) fail("busy after done and responses");
  endtask

  task automatic feed_build(input int sx, input int sy, input int sz, input int start_index,
                            input string name);
    build_cmd_t c;
    int sent;
    int done_before;
    longint start;
    c.split.sx = 4'(sx);
    c.split.sy = 4'(sy);
    c.split.sz = 4'(sz);
    c.start = IdxBits'(start_index);
    c.page_coord_addr = AddrBits'(CoordBase);
    c.page_dist_addr = AddrBits'(DistBase);
    model = new(sx, sy, sz);
    foreach (points[i]) model.add(points[i]);
    slot_data.delete();
    slot_writes.delete();
    dist_beats.delete();
    coord_bursts = 0;
    dist_bursts  = 0;
    expect_quiet = 0;
    clear_tables();
    done_before = done_count;
    @(posedge clk);
    cmd_valid <= 1'b1;
    cmd <= c;
    do @(posedge clk); while (!cmd_ready);
    cmd_valid <= 1'b0;
    start = cycle;
    sent  = 0;
    while (sent < points.size()) begin
      if (!pt_valid || pt_ready) begin
        if ($urandom_range(99) < in_valid_pct) begin
          pt_valid <= 1'b1;
          pt <= points[sent];
        end else begin
          pt_valid <= 1'b0;
        end
      end
      @(posedge clk);
      if (pt_valid && pt_ready) sent++;
      if (done_count != done_before) fail("done before the input ended");
    end
    pt_valid <= 1'b0;
    repeat ($urandom_range(3)) @(posedge clk);
    in_done <= 1'b1;
    @(posedge clk);
    in_done <= 1'b0;
    while (done_count == done_before) @(posedge clk);
    expect_quiet = 1;
    build_cycles = cycle - start;
    $display(
        "%0t: %s: %0d points, %0d cubes, %0d pages, %0d coordinate and %0d distance bursts, %0d cycles",
        $time, name, points.size(), model.cubes(), model.pages(), coord_bursts, dist_bursts,
        cycle - start);
  endtask

  task automatic check_result(input int start_index);
    int found = -1;
    if (fault != model.fault) fail($sformatf("fault %0b, expected %0b", fault, model.fault));
    if (model.fault && status != model.status)
      fail($sformatf("status %s, expected %s", status.name(), model.status.name()));
    if (!model.fault && status != StatusOk)
      fail($sformatf("status %s without fault", status.name()));
    foreach (points[i]) begin
      if (int'(points[i].index) == start_index) found = i;
    end
    if (start_found != (found >= 0)) fail("start found flag");
    else if (found >= 0 && start_point !== points[found]) fail("start point");

    // every admitted point in exactly one slot, once
    foreach (model.point_of[i]) begin
      int key = model.point_page[i] * Lanes + model.point_slot[i];
      if (!slot_writes.exists(key)) begin
        fail($sformatf(
             "point %0d never written to page %0d slot %0d",
             i,
             model.point_page[i],
             model.point_slot[i]
             ));
      end else begin
        if (slot_writes[key] != 1)
          fail($sformatf(
               "page %0d slot %0d written %0d times",
               model.point_page[i],
               model.point_slot[i],
               slot_writes[key]
               ));
        if (slot_data[key] !== {6'b0, model.point_of[i]}) begin
          fail($sformatf(
               "page %0d slot %0d holds %h, expected %h",
               model.point_page[i],
               model.point_slot[i],
               slot_data[key],
               {
                 6'b0, model.point_of[i]
               }
               ));
        end
      end
    end
    if (slot_writes.size() != model.point_of.size()) begin
      fail($sformatf(
           "%0d slots written, %0d points admitted", slot_writes.size(), model.point_of.size()));
    end
    for (int p = 0; p < model.pages(); p++) begin
      if (!dist_beats.exists(p) || dist_beats[p] != 2)
        fail($sformatf("distance record of page %0d", p));
    end
    if (dist_beats.size() != model.pages())
      fail($sformatf("%0d distance records for %0d pages", dist_beats.size(), model.pages()));
  endtask

  // debug window, one response per request
  task automatic dbg_read(input dbg_table_e sel, input int addr, output dbg_data_t data);
    int wait_cycles = 0;
    @(posedge clk);
    dbg_req_valid <= 1'b1;
    dbg_req.table_sel <= sel;
    dbg_req.addr <= 20'(addr);
    @(posedge clk);
    dbg_req_valid <= 1'b0;
    while (!dbg_rsp_valid) begin
      @(posedge clk);
      if (++wait_cycles > 20) begin
        fail("debug read not answered");
        return;
      end
    end
    data = dbg_rsp;
    @(posedge clk);
    if (dbg_rsp_valid) fail("second debug response");
  endtask

  task automatic check_all_tables();
    dbg_data_t data;
    logic [63:0] word;
    bit in_word;
    // bitmap through debug, every word
    for (int w = 0; w < OccWords; w++) begin
      word = '0;
      for (int b = 0; b < 64; b++) begin
        if (model.cube_ptr.exists(64 * w + b)) word[b] = 1'b1;
      end
      dbg_read(DbgOccBitmap, w, data);
      if (data !== DbgDataBits'(word))
        fail($sformatf("bitmap word %0d %h, expected %h", w, data, word));
    end
    for (int c = 0; c < model.cubes(); c++) begin
      ptab_entry_t want;
      int code = model.cube_code[c];
      dbg_read(DbgOccPointer, code, data);
      if (data !== DbgDataBits'(c))
        fail($sformatf("pointer of cube %0d is %0d, expected %0d", code, data, c));
      want = model.entry_of(c);
      dbg_read(DbgPageTable, c, data);
      if (data !== DbgDataBits'(want))
        fail($sformatf("page table entry %0d %h, expected %h", c, data, want));
    end
    for (int p = 0; p < model.pages(); p++) begin
      box_t want_box = model.box_of(p);
      if (model.next_page[p] >= 0) begin
        dbg_read(DbgNextPage, p, data);
        if (data !== DbgDataBits'(model.next_page[p]))
          fail($sformatf("next of page %0d is %0d, expected %0d", p, data, model.next_page[p]));
      end
      dbg_read(DbgPageBox, p, data);
      if (data !== DbgDataBits'(want_box))
        fail($sformatf("box of page %0d %h, expected %h", p, data, want_box));
    end
    // a foreign select gets no answer
    @(posedge clk);
    dbg_req_valid <= 1'b1;
    dbg_req.table_sel <= DbgLevel0;
    @(posedge clk);
    dbg_req_valid <= 1'b0;
    repeat (6) begin
      @(posedge clk);
      if (dbg_rsp_valid) fail("answer to a foreign debug select");
    end
    check_cube_ports();
  endtask

  // the cube unit ports, one cycle of latency
  task automatic check_cube_ports();
    for (int n = 0; n < 200 && model.cubes() > 0; n++) begin
      int c = $urandom_range(model.cubes() - 1);
      int code = model.cube_code[c];
      int p = $urandom_range(model.pages() - 1);
      ptab_entry_t want = model.entry_of(c);
      @(posedge clk);
      occ_re <= 1'b1;
      occ_addr <= OccWordBits'(code >> 6);
      ptr_re <= 1'b1;
      ptr_addr <= cube_t'(code);
      ptab_re <= 1'b1;
      ptab_addr <= cube_ptr_t'(c);
      next_re <= 1'b1;
      next_addr <= page_t'(p);
      box_re <= 1'b1;
      box_addr <= page_t'(p);
      @(posedge clk);
      occ_re  <= 1'b0;
      ptr_re  <= 1'b0;
      ptab_re <= 1'b0;
      next_re <= 1'b0;
      box_re  <= 1'b0;
      #1;
      if (occ_rdata[code%64] !== 1'b1) fail("cube port bitmap");
      if (ptr_rdata !== cube_ptr_t'(c)) fail("cube port pointer");
      if (ptab_rdata !== want) fail("cube port page table");
      if (model.next_page[p] >= 0 && next_rdata !== page_t'(model.next_page[p]))
        fail("cube port next page");
      if (box_rdata !== model.box_of(p)) fail("cube port box");
    end
  endtask

  function automatic logic [63:0] occ_word(input build_model m, input int w);
    occ_word = '0;
    for (int b = 0; b < 64; b++) begin
      if (m.cube_ptr.exists(64 * w + b)) occ_word[b] = 1'b1;
    end
  endfunction

  // each table is read in about half of the cycles, so a debug read of a table waits little
  task automatic cube_reader(input build_model m);
    while (!readers_stop) begin
      logic [4:0] use_table = 5'($urandom);
      int word = $urandom_range(OccWords - 1);
      int c = (m.cubes() > 0) ? $urandom_range(m.cubes() - 1) : 0;
      int p = (m.pages() > 0) ? $urandom_range(m.pages() - 1) : 0;
      int code = (m.cubes() > 0) ? m.cube_code[c] : 0;
      if (m.cubes() == 0) use_table[4:1] = '0;
      if (m.pages() == 0 || m.next_page[p] < 0) use_table[3] = 1'b0;
      @(posedge clk);
      occ_re <= use_table[0];
      occ_addr <= OccWordBits'(word);
      ptr_re <= use_table[1];
      ptr_addr <= cube_t'(code);
      ptab_re <= use_table[2];
      ptab_addr <= cube_ptr_t'(c);
      next_re <= use_table[3];
      next_addr <= page_t'(p);
      box_re <= use_table[4];
      box_addr <= page_t'(p);
      @(posedge clk);
      occ_re  <= 1'b0;
      ptr_re  <= 1'b0;
      ptab_re <= 1'b0;
      next_re <= 1'b0;
      box_re  <= 1'b0;
      #1;
      if (use_table != '0) cube_reads[job_phase]++;
      if (use_table[0] && occ_rdata !== occ_word(m, word))
        fail($sformatf("sample bank bitmap word %0d %h, expected %h", word, occ_rdata,
                       occ_word(m, word)));
      if (use_table[1] && ptr_rdata !== cube_ptr_t'(c))
        fail($sformatf("sample bank pointer of cube %0d is %0d, expected %0d", code, ptr_rdata, c));
      if (use_table[2] && ptab_rdata !== m.entry_of(c))
        fail($sformatf("sample bank page table entry %0d %h", c, ptab_rdata));
      if (use_table[3] && next_rdata !== page_t'(m.next_page[p]))
        fail($sformatf("sample bank next of page %0d is %0d", p, next_rdata));
      if (use_table[4] && box_rdata !== m.box_of(p))
        fail($sformatf("sample bank box of page %0d %h", p, box_rdata));
    end
  endtask

  task automatic dbg_reader(input build_model m);
    while (!readers_stop) begin
      dbg_data_t data;
      dbg_data_t want;
      dbg_table_e sel;
      int addr;
      int c = (m.cubes() > 0) ? $urandom_range(m.cubes() - 1) : 0;
      int p = (m.pages() > 0) ? $urandom_range(m.pages() - 1) : 0;
      int linked[$] = m.next_page.find_index(x) with (x >= 0);
      int kind = (m.cubes() > 0) ? $urandom_range(linked.size() > 0 ? 4 : 3) : 0;
      case (kind)
        0: begin
          sel  = DbgOccBitmap;
          addr = $urandom_range(OccWords - 1);
          want = DbgDataBits'(occ_word(m, addr));
        end
        1: begin
          sel  = DbgOccPointer;
          addr = m.cube_code[c];
          want = DbgDataBits'(c);
        end
        2: begin
          sel  = DbgPageTable;
          addr = c;
          want = DbgDataBits'(m.entry_of(c));
        end
        3: begin
          sel  = DbgPageBox;
          addr = p;
          want = DbgDataBits'(m.box_of(p));
        end
        default: begin
          // the next-page word of a tail page is left unwritten
          p    = linked[$urandom_range(linked.size() - 1)];
          sel  = DbgNextPage;
          addr = p;
          want = DbgDataBits'(m.next_page[p]);
        end
      endcase
      dbg_read(sel, addr, data);
      dbg_reads[job_phase]++;
      if (data !== want)
        fail($sformatf("sample bank debug read of %s %0d gave %h, expected %h", sel.name(), addr,
                       data, want));
      repeat ($urandom_range(4)) @(posedge clk);
    end
  endtask

  task automatic read_sample_bank(input build_model m);
    fork
      cube_reader(m);
      dbg_reader(m);
    join
  endtask

  // two banks in turn, each built while the other one is read
  task automatic run_banks(input string name);
    build_model first;
    build_model second;
    bank_t first_bank;
    cube_reads.delete();
    dbg_reads.delete();
    random_walk(model, 2500, 200, 1);
    run_build(Sx, Sy, Sz, 40, {name, ", first bank"}, 1);
    first = model;
    first_bank = smp_bank;
    recent_cubes(model, 3000);
    run_build(Sx, Sy, Sz, 2, {name, ", second bank, first one read"}, 1, first);
    second = model;
    if (smp_bank == first_bank) fail("both jobs built into one bank");

    // the first bank, read back in full after the second build
    @(posedge clk);
    smp_bank <= bank_t'((int'(smp_bank) + 1) % Banks);
    model = first;
    repeat (2) @(posedge clk);
    check_all_tables();
    @(posedge clk);
    smp_bank <= bank_t'((int'(smp_bank) + 1) % Banks);
    model = second;
    repeat (2) @(posedge clk);
    check_all_tables();

    // the first bank cleared and built again while the second one is read
    block_fill(model, 5);
    run_build(Sx, Sy, Sz, 9999, {name, ", first bank again, second one read"}, 1, second);
    if (smp_bank != first_bank) fail("third job not built into the first bank");
    if (cube_reads[PhaseClear] == 0 || cube_reads[PhaseBuild] < 200)
      fail($sformatf("cube port reads of the sample bank: %0d in the clear, %0d in the build",
                     cube_reads[PhaseClear], cube_reads[PhaseBuild]));
    if (dbg_reads[PhaseClear] == 0 || dbg_reads[PhaseBuild] < 20)
      fail($sformatf("debug reads of the sample bank: %0d in the clear, %0d in the build",
                     dbg_reads[PhaseClear], dbg_reads[PhaseBuild]));
    $display("%0t: sample bank reads: %0d and %0d by the cube ports, %0d and %0d by debug",
             $time, cube_reads[PhaseClear], cube_reads[PhaseBuild], dbg_reads[PhaseClear],
             dbg_reads[PhaseBuild]);
  endtask

  // point sets
  function automatic void random_walk(input build_model shape, input int count, input int step,
                                      input int jump_pct);
    int x = $urandom_range(32767);
    int y = $urandom_range(32767);
    int z = $urandom_range(2047);
    points.delete();
    for (int i = 0; i < count; i++) begin
      point_t p;
      if ($urandom_range(99) < jump_pct) begin
        x = $urandom_range(32767);
        y = $urandom_range(32767);
        z = $urandom_range(2047);
      end
      x = (x + $urandom_range(2 * step) - step) & 32'h7FFF;
      y = (y + $urandom_range(2 * step) - step) & 32'h7FFF;
      z = (z + $urandom_range(step / 4 + 1) - step / 8) & 32'h7FF;
      p.index = IdxBits'(i);
      p.pos.x = XBits'(x);
      p.pos.y = YBits'(y);
      p.pos.z = ZBits'(z);
      points.push_back(p);
    end
  endfunction

  // the next cube is one of the last few, so every forwarding distance occurs
  function automatic void recent_cubes(input build_model shape, input int count);
    int recent[$];
    points.delete();
    for (int i = 0; i < count; i++) begin
      int code;
      if (recent.size() == 0 || $urandom_range(99) < 20) begin
        code = $urandom_range((1 << CubeBits) - 1);
        // often a neighbor in the same 64-cube block
        if (recent.size() != 0 && $urandom_range(1)) code = (recent[$] & ~63) | $urandom_range(63);
        recent.push_back(code);
        if (recent.size() > 6) void'(recent.pop_front());
      end else begin
        code = recent[recent.size()-1-$urandom_range(recent.size()-1)];
      end
      points.push_back(shape.point_in(code, i));
    end
  endfunction

  function automatic void one_cube(input build_model shape, input int count);
    int code = $urandom_range((1 << CubeBits) - 1);
    points.delete();
    for (int i = 0; i < count; i++) points.push_back(shape.point_in(code, i));
  endfunction

  // every cube of some 64-cube blocks, back to back, then revisits
  function automatic void block_fill(input build_model shape, input int blocks);
    int order[64];
    points.delete();
    for (int b = 0; b < blocks; b++) begin
      int base = $urandom_range((1 << CubeBits) / 64 - 1) * 64;
      for (int i = 0; i < 64; i++) order[i] = i;
      order.shuffle();
      for (int i = 0; i < 64; i++) points.push_back(shape.point_in(base + order[i], points.size()));
      for (int i = 0; i < 64; i++) points.push_back(shape.point_in(base + i, points.size()));
    end
  endfunction

  // distinct cubes in a scattered order, one point each unless repeat is set
  function automatic void distinct_cubes(input build_model shape, input int cubes,
                                         input int per_cube);
    int stride = 40503;
    points.delete();
    for (int c = 0; c < cubes; c++) begin
      int code = (c * stride) % (1 << CubeBits);
      for (int k = 0; k < per_cube; k++) points.push_back(shape.point_in(code, points.size()));
    end
  endfunction

  // pages: each cube gets full pages, the extra ones going to the first cubes
  function automatic void many_pages(input build_model shape, input int cubes, input int pages);
    int stride = 40503;
    int extra = pages - cubes;
    points.delete();
    for (int c = 0; c < cubes; c++) begin
      int code = (c * stride) % (1 << CubeBits);
      int cube_pages = 1 + extra / cubes + ((c < extra % cubes) ? 1 : 0);
      for (int k = 0; k < 16 * (cube_pages - 1) + 1; k++) begin
        points.push_back(shape.point_in(code, points.size()));
      end
    end
  endfunction

  // a cube comes back after exactly d - 1 other points, for d from 1 to 6, first as an old
  // cube, then as a new one, then as a new neighbor in the same 64-cube block
  function automatic void spaced_revisits(input build_model shape, input int rounds);
    int fillers[$];
    int targets[$];
    bit used[int];
    int next_filler = 0;
    points.delete();
    while (fillers.size() < 8) begin
      int code = $urandom_range((1 << CubeBits) - 1);
      if (!used.exists(code)) begin
        used[code] = 1;
        fillers.push_back(code);
        points.push_back(shape.point_in(code, points.size()));
      end
    end
    while (targets.size() < 3) begin
      int code = $urandom_range((1 << CubeBits) - 1);
      if (!used.exists(code)) begin
        used[code] = 1;
        targets.push_back(code);
        points.push_back(shape.point_in(code, points.size()));
      end
    end
    for (int r = 0; r < rounds; r++) begin
      for (int d = 1; d <= 6; d++) begin
        for (int kind = 0; kind < 3; kind++) begin
          int first;
          int second;
          if (kind == 0) begin
            first = targets[(r+d)%3];
          end else begin
            do first = $urandom_range((1 << CubeBits) - 1); while (used.exists(first));
            used[first] = 1;
          end
          second = first;
          if (kind == 2) begin
            do second = (first & ~63) | $urandom_range(63); while (used.exists(second));
            used[second] = 1;
          end
          // old cubes first, so the stall after the last new cube ends before the group
          for (int k = 0; k < 6; k++) begin
            points.push_back(shape.point_in(fillers[next_filler], points.size()));
            next_filler = (next_filler + 1) % fillers.size();
          end
          points.push_back(shape.point_in(first, points.size()));
          for (int k = 1; k < d; k++) begin
            points.push_back(shape.point_in(fillers[next_filler], points.size()));
            next_filler = (next_filler + 1) % fillers.size();
          end
          points.push_back(shape.point_in(second, points.size()));
        end
      end
    end
  endfunction

  // build at the default split, fed without gaps and left valid
  task automatic start_and_feed(input int drawn, input int count, output int sent);
    build_cmd_t c;
    random_walk(model, drawn, 300, 2);
    clear_tables();
    c.split.sx = 4'(Sx);
    c.split.sy = 4'(Sy);
    c.split.sz = 4'(Sz);
    c.start = '0;
    c.page_coord_addr = AddrBits'(CoordBase);
    c.page_dist_addr = AddrBits'(DistBase);
    @(posedge clk);
    cmd_valid <= 1'b1;
    cmd <= c;
    do @(posedge clk); while (!cmd_ready);
    cmd_valid <= 1'b0;
    sent = 0;
    while (sent < count) begin
      pt_valid <= 1'b1;
      pt <= points[sent];
      @(posedge clk);
      if (pt_valid && pt_ready) sent++;
    end
  endtask

  // reset in the middle of a build, with writes on the way
  task automatic run_reset();
    int sent;
    start_and_feed(2000, 700, sent);
    pt_valid <= 1'b0;
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    if (busy || wr_req_valid || wr_dat_valid || done || fault) fail("state left after reset");
    if (!cmd_ready) fail("command not ready after reset");
    $display("%0t: reset after %0d points", $time, sent);
  endtask

  task automatic run_discard();
    int sent;
    start_and_feed(3000, 1000, sent);
    discard <= 1'b1;
    repeat (2) @(posedge clk);
    // input stays ready and is dropped
    for (int i = 0; i < 50; i++) begin
      pt_valid <= 1'b1;
      pt <= points[sent+i];
      @(posedge clk);
      if (!pt_ready) fail("input not ready under discard");
    end
    pt_valid <= 1'b0;
    while (busy || aw_q.size() != 0 || rsp_due.size() != 0) @(posedge clk);
    if (beat_in_burst != 0) fail("write burst cut short by discard");
    repeat (5) @(posedge clk);
    if (wr_req_valid || wr_dat_valid) fail("write under discard after idle");
    discard <= 1'b0;
    @(posedge clk);
    $display("%0t: discard after %0d points", $time, sent);
  endtask

  initial begin
    string scenario;
    int first_job_bank;
    errors = 0;
    cycle = 0;
    last_progress = 0;
    done_count = 0;
    rst_n = 1'b0;
    clear = 1'b0;
    discard = 1'b0;
    cmd_valid = 1'b0;
    cmd = '0;
    pt_valid = 1'b0;
    pt = '0;
    in_done = 1'b0;
    occ_re = 1'b0;
    occ_addr = '0;
    ptr_re = 1'b0;
    ptr_addr = '0;
    ptab_re = 1'b0;
    ptab_addr = '0;
    next_re = 1'b0;
    next_addr = '0;
    box_re = 1'b0;
    box_addr = '0;
    dbg_req_valid = 1'b0;
    dbg_req = '0;
    job_phase = PhaseIdle;
    readers_stop = 0;
    expect_quiet = 0;
    in_valid_pct = 80;
    aw_ready_pct = 70;
    w_ready_pct = 70;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "mixed";
    // the first job builds into the bank after the sample bank
    if (!$value$plusargs("first_bank=%d", first_job_bank)) first_job_bank = 0;
    bld_bank = bank_t'(first_job_bank);
    smp_bank = bank_t'((first_job_bank + Banks - 1) % Banks);
    model = new(Sx, Sy, Sz);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    case (scenario)
      "mixed": begin
        points.delete();
        run_build(Sx, Sy, Sz, 0, "no points", 1);
        random_walk(model, 3000, 200, 1);
        run_build(Sx, Sy, Sz, 1234, "random walk", 1);
        recent_cubes(model, 3000);
        run_build(Sx, Sy, Sz, 5, "recent cubes", 1);
        one_cube(model, 1000);
        run_build(Sx, Sy, Sz, 999, "one cube", 1);
        block_fill(model, 6);
        run_build(Sx, Sy, Sz, 70000, "whole blocks", 1);
        in_valid_pct = 100;
        aw_ready_pct = 100;
        w_ready_pct  = 100;
        distinct_cubes(model, 3000, 1);
        run_build(Sx, Sy, Sz, 2999, "new cube every cycle", 1);
        block_fill(model, 4);
        run_build(Sx, Sy, Sz, 3, "whole blocks back to back", 1);
        in_valid_pct = 80;
        aw_ready_pct = 30;
        w_ready_pct  = 40;
        recent_cubes(model, 2000);
        run_build(Sx, Sy, Sz, 1999, "recent cubes, slow memory", 1);
        aw_ready_pct = 70;
        w_ready_pct  = 70;
        run_discard();
        random_walk(model, 1500, 300, 1);
        run_build(Sx, Sy, Sz, 17, "after discard", 1);
        aw_ready_pct = 40;
        run_reset();
        aw_ready_pct = 70;
        random_walk(model, 1500, 300, 1);
        run_build(Sx, Sy, Sz, 23, "after reset", 1);
      end
      "splits": begin
        build_model shape;
        shape = new(Ax, Ay, Az);
        random_walk(shape, 2500, 100, 1);
        run_build(Ax, Ay, Az, 100, "random walk split A", 1);
        recent_cubes(shape, 2000);
        run_build(Ax, Ay, Az, 100, "recent cubes split A", 1);
        shape = new(Bx, By, Bz);
        random_walk(shape, 2500, 400, 1);
        run_build(Bx, By, Bz, 7, "random walk split B", 1);
        recent_cubes(shape, 2000);
        run_build(Bx, By, Bz, 7, "recent cubes split B", 1);
        shape = new(Sx, Sy, Sz);
        block_fill(shape, 3);
        run_build(Sx, Sy, Sz, 7, "blocks", 1);
      end
      "cube_limit": begin
        in_valid_pct = 100;
        distinct_cubes(model, MaxCubes, 1);
        run_build(Sx, Sy, Sz, 8191, "cube limit", 1);
        distinct_cubes(model, MaxCubes + 1, 1);
        run_build(Sx, Sy, Sz, 8192, "cube limit plus one", 0);
        distinct_cubes(model, MaxCubes + 3, 2);
        run_build(Sx, Sy, Sz, 1, "cube limit plus three, two points each", 0);
      end
      "page_limit": begin
        in_valid_pct = 100;
        aw_ready_pct = 100;
        w_ready_pct  = 100;
        many_pages(model, MaxCubes, MaxPages);
        run_build(Sx, Sy, Sz, 100000, "page limit", 1);
        many_pages(model, MaxCubes, MaxPages + 1);
        run_build(Sx, Sy, Sz, 100000, "page limit plus one", 0);
      end
      "spacing": begin
        in_valid_pct = 100;
        aw_ready_pct = 100;
        w_ready_pct  = 100;
        spaced_revisits(model, 30);
        run_build(Sx, Sy, Sz, 77, "revisits at every distance", 1);
        aw_ready_pct = 70;
        w_ready_pct  = 70;
        spaced_revisits(model, 20);
        run_build(Sx, Sy, Sz, 5, "revisits at every distance, busy memory", 1);
      end
      "banks": begin
        run_banks("banks");
        in_valid_pct = 100;
        aw_ready_pct = 100;
        w_ready_pct  = 100;
        run_banks("banks at full rate");
        in_valid_pct = 80;
        aw_ready_pct = 30;
        w_ready_pct  = 40;
        run_banks("banks, slow memory");
      end
      "rate": begin
        in_valid_pct = 100;
        aw_ready_pct = 100;
        w_ready_pct  = 100;
        random_walk(model, 120000, 12, 0);
        run_build(Sx, Sy, Sz, 0, "rate", 0);
        if (build_cycles > 300000) fail($sformatf("120,000 points took %0d cycles", build_cycles));
      end
      default: fail($sformatf("unknown scenario %s", scenario));
    endcase

    repeat (10) @(posedge clk);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
/* verilator coverage_on */
