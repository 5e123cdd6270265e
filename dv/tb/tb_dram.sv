/* verilator coverage_off */
module tb_dram;
  import tb_pkg::*;

  localparam int ID_BITS = 8;
  localparam int ADDR_BITS = 40;
  localparam longint unsigned BASE = 40'h10_0000_0000;
  localparam longint unsigned ERR_BASE = BASE + 40'h8000;
  localparam longint unsigned SLOW_BASE = BASE + 40'h4_0000;
  localparam int LATENCY = 100;

  logic clk = 0;
  logic rst_n = 0;
  always #1 clk = ~clk;

  logic awvalid = 0, awready, wvalid = 0, wready, wlast = 0, bvalid, bready = 0;
  logic arvalid = 0, arready, rvalid, rready = 0, rlast;
  logic [ID_BITS-1:0] awid = 0, arid = 0, bid, rid;
  logic [ADDR_BITS-1:0] awaddr = 0, araddr = 0;
  logic [7:0] awlen = 0, arlen = 0;
  logic [255:0] wdata = 0, rdata;
  logic [31:0] wstrb = 0;
  logic [1:0] bresp, rresp;

  axi_dram #(.ID_BITS(ID_BITS), .ADDR_BITS(ADDR_BITS)) u_dram (
    .clk(clk),
    .rst_n(rst_n),
    .awvalid(awvalid),
    .awready(awready),
    .awid(awid),
    .awaddr(awaddr),
    .awlen(awlen),
    .awsize(3'd5),
    .awburst(2'b01),
    .awcache(4'b0011),
    .awprot(3'b000),
    .wvalid(wvalid),
    .wready(wready),
    .wdata(wdata),
    .wstrb(wstrb),
    .wlast(wlast),
    .bvalid(bvalid),
    .bready(bready),
    .bid(bid),
    .bresp(bresp),
    .arvalid(arvalid),
    .arready(arready),
    .arid(arid),
    .araddr(araddr),
    .arlen(arlen),
    .arsize(3'd5),
    .arburst(2'b01),
    .arcache(4'b0011),
    .arprot(3'b000),
    .rvalid(rvalid),
    .rready(rready),
    .rid(rid),
    .rdata(rdata),
    .rresp(rresp),
    .rlast(rlast)
  );

  typedef struct {
    logic [ID_BITS-1:0] id;
    longint unsigned addr;
    int len;
    int beat;
    longint unsigned accepted_at;
    int resp;
  } pending_t;

  int errors = 0;
  longint unsigned cycle = 0;
  bit [255:0] shadow[longint unsigned];
  pending_t pending_reads[$];
  int write_responses[$];
  int expected_write_resp[$];
  logic [ID_BITS-1:0] expected_bid[$];
  longint unsigned beats_seen = 0;
  longint unsigned strobe_bytes = 0;
  int last_rid = -1;
  bit last_open = 0;
  int switches = 0;
  int read_error_beats = 0;
  int ready_pct = 100;

  // cycles from each read address to its first beat, by ID, counted in one block to avoid races
  longint unsigned edge_count = 0;
  longint unsigned address_edge[int];
  int first_beat_latency[int];

  always @(posedge clk) begin
    edge_count++;
    if (rst_n && arvalid && arready) begin
      address_edge[int'(arid)] = edge_count;
      first_beat_latency.delete(int'(arid));
    end
    if (rst_n && rvalid && rready && address_edge.exists(int'(rid))) begin
      first_beat_latency[int'(rid)] = int'(edge_count - address_edge[int'(rid)]);
      address_edge.delete(int'(rid));
    end
  end

  task automatic fail(string message);
    errors++;
    $error("%s", message);
  endtask

  always @(posedge clk) begin
    cycle++;
    if (rvalid && rready && wvalid && wready) fail("two beats in one cycle");
    rready <= ($urandom_range(99) < ready_pct);
    bready <= ($urandom_range(99) < ready_pct);
  end

  // read data checker
  always @(posedge clk) begin
    if (rst_n && rvalid && rready) begin
      int index;
      bit [255:0] expected;
      index = -1;
      foreach (pending_reads[i]) if (pending_reads[i].id == rid && index < 0) index = i;
      if (index < 0) begin
        fail($sformatf("read beat with id %0d that has no burst", rid));
      end else begin
        longint unsigned addr;
        addr = pending_reads[index].addr + 32 * pending_reads[index].beat;
        if (pending_reads[index].beat == 0 && cycle < pending_reads[index].accepted_at + 100)
          fail($sformatf("first beat %0d cycles after the read address", cycle -
                         pending_reads[index].accepted_at));
        expected = shadow.exists(addr) ? shadow[addr] : '0;
        if (rresp != pending_reads[index].resp[1:0])
          fail($sformatf("read at %h resp %0d, expected %0d", addr, rresp,
                         pending_reads[index].resp));
        if (rresp != 0) read_error_beats++;
        else if (rdata !== expected) fail($sformatf("read at %h returned wrong data", addr));
        if (rlast != (pending_reads[index].beat == pending_reads[index].len))
          fail($sformatf("rlast wrong at beat %0d", pending_reads[index].beat));
        if (last_open && int'(rid) != last_rid) switches++;
        last_rid = rid;
        last_open = !rlast;
        beats_seen++;
        pending_reads[index].beat++;
        if (rlast) pending_reads.delete(index);
      end
    end
    if (rst_n && bvalid && bready) begin
      int index;
      index = -1;
      foreach (expected_bid[i]) if (expected_bid[i] == bid && index < 0) index = i;
      if (index < 0) fail($sformatf("write response with id %0d that has no burst", bid));
      else begin
        if (bresp != expected_write_resp[index][1:0])
          fail($sformatf("write resp %0d, expected %0d", bresp, expected_write_resp[index]));
        expected_bid.delete(index);
        expected_write_resp.delete(index);
      end
    end
  end

  task automatic write_burst(logic [ID_BITS-1:0] id, longint unsigned addr, int len, int resp);
    bit [255:0] beats[16];
    bit [31:0] strobes[16];
    for (int b = 0; b <= len; b++) begin
      beats[b] = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
      strobes[b] = ($urandom_range(3) == 0) ? $urandom : 32'hffff_ffff;
    end
    @(posedge clk);
    awvalid <= 1;
    awid <= id;
    awaddr <= addr;
    awlen <= len;
    expected_bid.push_back(id);
    expected_write_resp.push_back(resp);
    do @(posedge clk); while (!awready);
    awvalid <= 0;
    for (int b = 0; b <= len; b++) begin
      wvalid <= 1;
      wdata <= beats[b];
      wstrb <= strobes[b];
      wlast <= (b == len);
      do @(posedge clk); while (!wready);
      strobe_bytes += $countones(strobes[b]);
      if (resp == 0) begin
        bit [255:0] old;
        longint unsigned beat_addr;
        beat_addr = addr + 32 * b;
        old = shadow.exists(beat_addr) ? shadow[beat_addr] : '0;
        for (int byte_index = 0; byte_index < 32; byte_index++)
          if (strobes[b][byte_index]) old[8*byte_index+:8] = beats[b][8*byte_index+:8];
        shadow[beat_addr] = old;
      end
    end
    wvalid <= 0;
    wlast <= 0;
  endtask

  task automatic read_burst(logic [ID_BITS-1:0] id, longint unsigned addr, int len, int resp);
    pending_t p;
    while (pending_reads.size() >= 32) @(posedge clk);
    @(posedge clk);
    arvalid <= 1;
    arid <= id;
    araddr <= addr;
    arlen <= len;
    do @(posedge clk); while (!arready);
    arvalid <= 0;
    p.id = id;
    p.addr = addr;
    p.len = len;
    p.beat = 0;
    p.accepted_at = cycle;
    p.resp = resp;
    pending_reads.push_back(p);
  endtask

  function automatic longint unsigned random_addr(longint unsigned base, int len);
    longint unsigned addr;
    addr = base + 32 * $urandom_range(1023);
    if (((addr & 12'hfff) + 32 * (len + 1)) > 4096) addr = addr & ~longint'(12'hfff);
    return addr;
  endfunction

  task automatic wait_quiet();
    int guard = 0;
    while ((pending_reads.size() > 0 || expected_bid.size() > 0) && guard < 100000) begin
      @(posedge clk);
      guard++;
    end
    if (guard >= 100000) fail("traffic did not finish");
  endtask

  initial begin
    longint unsigned reads_before;
    dram_clear();
    repeat (3) @(posedge clk);
    rst_n = 1;

    // full speed: latency and data
    for (int i = 0; i < 40; i++) write_burst(8'(i % 4), random_addr(BASE, 7), 7, 0);
    wait_quiet();
    for (int i = 0; i < 40; i++) read_burst(8'(i % 8), random_addr(BASE, 15), 15, 0);
    wait_quiet();

    // backpressure, reordering and interleaving
    ready_pct = 60;
    u_dram.set_traffic(60, 70, 1, 12);
    for (int i = 0; i < 60; i++) begin
      int len;
      len = $urandom_range(15);
      if (i % 3 == 0) write_burst(8'($urandom_range(7)), random_addr(BASE + 40'h10000, len), len, 0);
      read_burst(8'($urandom_range(7) << 5 | $urandom_range(3)), random_addr(BASE, len), len, 0);
    end
    wait_quiet();
    if (switches == 0) fail("no interleaved read data seen");
    if (u_dram.reordered_bursts == 0) fail("no reordered read burst seen");

    // error injection by address range and by time
    u_dram.add_error(ERR_BASE, ERR_BASE + 40'hfff, 0, 1, 0, -1, RESP_SLVERR, -1);
    read_burst(8'h21, ERR_BASE + 64, 3, RESP_SLVERR);
    read_burst(8'h22, BASE + 64, 3, 0);
    wait_quiet();
    if (read_error_beats != 4) fail($sformatf("%0d error beats, expected 4", read_error_beats));
    u_dram.add_error(0, '1, cycle + 5, 0, 1, 3, RESP_DECERR, 1);
    repeat (10) @(posedge clk);
    write_burst(8'h61, BASE + 40'h200, 1, RESP_DECERR);
    write_burst(8'h62, BASE + 40'h240, 1, 0);
    write_burst(8'h63, BASE + 40'h280, 1, 0);
    wait_quiet();
    u_dram.clear_errors();
    read_burst(8'h01, BASE + 40'h200, 3, 0);
    wait_quiet();

    // backdoor both ways
    dram_write32(BASE + 40'h9000, 32'hcafe_f00d);
    shadow[BASE + 40'h9000] = {224'd0, 32'hcafe_f00d};
    read_burst(8'h05, BASE + 40'h9000, 0, 0);
    wait_quiet();
    if (dram_read32(BASE + 40'h240) != shadow[BASE + 40'h240][31:0])
      fail("backdoor read differs from the bus write");

    // extra read latency by address range
    ready_pct = 100;
    u_dram.full_speed();
    u_dram.set_slow_range(0, SLOW_BASE, 40'h3000, 300);
    u_dram.set_slow_range(1, SLOW_BASE + 40'h1_0000, 40'h1000, 57);
    begin
      longint unsigned addrs[$];
      int lens[$];
      int extras[$];
      addrs = '{SLOW_BASE - 32, SLOW_BASE - 512, SLOW_BASE, SLOW_BASE + 40'h1800,
                SLOW_BASE + 40'h3000 - 32, SLOW_BASE + 40'h3000, SLOW_BASE + 40'h1_0000 - 32,
                SLOW_BASE + 40'h1_0000, SLOW_BASE + 40'h1_1000 - 128, SLOW_BASE + 40'h1_1000};
      lens = '{0, 15, 15, 3, 0, 7, 0, 1, 3, 0};
      extras = '{0, 0, 300, 300, 300, 0, 0, 57, 57, 0};
      foreach (addrs[i]) begin
        read_burst(8'(8'h40 + i), addrs[i], lens[i], 0);
        wait_quiet();
        if (first_beat_latency[8'h40 + i] != LATENCY + extras[i])
          fail($sformatf("read at %h: first beat after %0d cycles, expected %0d", addrs[i],
                         first_beat_latency[8'h40 + i], LATENCY + extras[i]));
      end
      if (u_dram.slow_read_bursts[0] != 3 || u_dram.slow_read_bursts[1] != 2)
        fail($sformatf("%0d and %0d bursts counted in the slow ranges, expected 3 and 2",
                       u_dram.slow_read_bursts[0], u_dram.slow_read_bursts[1]));

      // a slow burst does not hold back a later one of another ID
      read_burst(8'h50, SLOW_BASE + 40'h200, 7, 0);
      read_burst(8'h51, SLOW_BASE + 40'h8000, 7, 0);
      wait_quiet();
      if (first_beat_latency[8'h50] != LATENCY + 300 || first_beat_latency[8'h51] != LATENCY)
        fail($sformatf("slow and plain reads back to back: first beats after %0d and %0d cycles",
                       first_beat_latency[8'h50], first_beat_latency[8'h51]));

      u_dram.clear_slow_ranges();
      read_burst(8'h52, SLOW_BASE, 0, 0);
      wait_quiet();
      if (first_beat_latency[8'h52] != LATENCY)
        fail($sformatf("first beat after %0d cycles with the ranges cleared",
                       first_beat_latency[8'h52]));
    end

    // counters
    reads_before = u_dram.read_total();
    if (reads_before != beats_seen * 32)
      fail($sformatf("read byte counter %0d, beats seen %0d", reads_before, beats_seen));
    if (u_dram.write_strobe_bytes != strobe_bytes)
      fail($sformatf("write strobe counter %0d, expected %0d", u_dram.write_strobe_bytes,
                     strobe_bytes));

    $display("dram self-test: %0d read beats, %0d interleave switches, %0d reordered bursts",
             beats_seen, switches, u_dram.reordered_bursts);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    #2000000;
    $error("watchdog: the self-test hung");
    $display("TEST FAILED");
    $finish;
  end
endmodule
/* verilator coverage_on */
