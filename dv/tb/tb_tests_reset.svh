  // reset release and first accesses

  localparam int ACCESS_LIMIT = 64;

  // Edges are rising edges of the block's clock, counted from the release. Every variable of
  // this block is written with blocking assignments at the edge, so other processes read them
  // only away from the rising edge.
  int since_release = 0;
  int aw_taken_at = -1;
  int w_taken_at = -1;
  int ar_taken_at = -1;

  // register slave driven by the release test instead of the host's tasks
  typedef struct {
    logic [11:0] addr;
    logic [31:0] allowed[$];
    int taken_at;
  } open_read_t;

  bit release_host = 0;
  int release_present_at = -1;
  bit release_hold_responses = 0;
  logic [31:0] release_writes[$];
  logic [11:0] release_reads[$];
  bit write_shown = 0;
  bit aw_done = 0;
  bit w_done = 0;
  bit read_shown = 0;
  logic [31:0] write_value;
  logic [31:0] writes_open[$];
  int write_taken_at = 0;
  open_read_t reads_open[$];
  logic [31:0] dring_base_lo = 0;
  logic [31:0] cring_base_lo = 0;
  int expected_aw_at = -1;
  int expected_w_at = -1;
  int expected_ar_at = -1;
  string release_label = "";

  always @(posedge clk_dut) begin
    if (rst_n !== 1'b1) begin
      since_release = 0;
      aw_taken_at = -1;
      w_taken_at = -1;
      ar_taken_at = -1;
      if (release_host) release_in_reset();
    end else begin
      since_release++;
      if (release_host) release_edge();
      if (aw_taken_at < 0 && s_axil_awvalid === 1'b1 && s_axil_awready === 1'b1)
        aw_taken_at = since_release;
      if (w_taken_at < 0 && s_axil_wvalid === 1'b1 && s_axil_wready === 1'b1)
        w_taken_at = since_release;
      if (ar_taken_at < 0 && s_axil_arvalid === 1'b1 && s_axil_arready === 1'b1)
        ar_taken_at = since_release;
    end
  end

  // first access after a release

  // the edge at which an idle slave takes an access presented after the given edge
  function automatic int first_taken_edge(int presented_after);
    return (presented_after < SLAVE_CLOSED_EDGES ? SLAVE_CLOSED_EDGES : presented_after) + 1;
  endfunction

  task automatic wait_after_release(int edges, string label);
    check(rst_n === 1'b1 && since_release <= edges,
          $sformatf("%s: %0d edges after the release, too late to present the access after %0d",
                    label, since_release, edges));
    while (since_release < edges) @(negedge clk);
  endtask

  // presents a write after the given number of edges and checks the edge at which it is taken
  task automatic first_write(int edges, logic [11:0] addr, logic [31:0] data, string label);
    int delay = u_host.max_delay;
    int expected = first_taken_edge(edges);
    wait_after_release(edges, label);
    u_host.max_delay = 0;
    u_host.write32(addr, data);
    u_host.max_delay = delay;
    check(aw_taken_at == expected && w_taken_at == expected,
          $sformatf("%s: write presented after edge %0d of the release taken at edge %0d (address) and %0d (data), expected %0d",
                    label, edges, aw_taken_at, w_taken_at, expected));
  endtask

  task automatic first_read(int edges, logic [11:0] addr, output logic [31:0] data, input string label);
    int delay = u_host.max_delay;
    int expected = first_taken_edge(edges);
    wait_after_release(edges, label);
    u_host.max_delay = 0;
    u_host.read32(addr, data);
    u_host.max_delay = delay;
    check(ar_taken_at == expected,
          $sformatf("%s: read presented after edge %0d of the release taken at edge %0d, expected %0d",
                    label, edges, ar_taken_at, expected));
  endtask

  // the release test's host, one edge at a time

  task automatic release_in_reset();
    writes_open.delete();
    reads_open.delete();
    u_host.writes_open = 0;
    u_host.reads_open = 0;
    dring_base_lo = 0;
    cring_base_lo = 0;
  endtask

  task automatic release_edge();
    bit aw_now = s_axil_awvalid === 1'b1 && s_axil_awready === 1'b1;
    bit w_now = s_axil_wvalid === 1'b1 && s_axil_wready === 1'b1;
    bit ar_now = s_axil_arvalid === 1'b1 && s_axil_arready === 1'b1;
    bit b_now = s_axil_bvalid === 1'b1 && s_axil_bready === 1'b1;
    bit r_now = s_axil_rvalid === 1'b1 && s_axil_rready === 1'b1;
    string at = $sformatf("%s, edge %0d after the release", release_label, since_release);

    // closed window
    if (since_release <= SLAVE_CLOSED_EDGES)
      check(s_axil_awready === 1'b0 && s_axil_wready === 1'b0 && s_axil_arready === 1'b0,
            $sformatf("%s: register slave readies aw %b w %b ar %b", at, s_axil_awready,
                      s_axil_wready, s_axil_arready));
    if (since_release <= MASTER_CLOSED_EDGES)
      check(m_axi_arvalid === 1'b0 && m_axi_awvalid === 1'b0 && m_axi_wvalid === 1'b0 &&
            m_axi_rready === 1'b0 && m_axi_bready === 1'b0,
            $sformatf("%s: memory master arvalid %b awvalid %b wvalid %b rready %b bready %b", at,
                      m_axi_arvalid, m_axi_awvalid, m_axi_wvalid, m_axi_rready, m_axi_bready));

    // responses only to accesses taken
    if (s_axil_bvalid === 1'b1)
      check(writes_open.size() > 0, $sformatf("%s: write response without a write taken", at));
    if (s_axil_rvalid === 1'b1)
      check(reads_open.size() > 0, $sformatf("%s: read response without a read taken", at));
    if (r_now && reads_open.size() > 0) begin
      open_read_t read = reads_open.pop_front();
      check(s_axil_rresp === 2'b00 && (s_axil_rdata inside {read.allowed}),
            $sformatf("%s: read of %h taken at edge %0d returns %h (%b), allowed %p", at,
                      read.addr, read.taken_at, s_axil_rdata, s_axil_rresp, read.allowed));
    end

    // handshakes of the presented accesses
    if (aw_now) begin
      check(write_shown && !aw_done, $sformatf("%s: write address taken twice", at));
      if (expected_aw_at > 0)
        check(since_release == expected_aw_at, $sformatf(
              "%s: first write address taken, expected at edge %0d", at, expected_aw_at));
      expected_aw_at = -1;
      aw_done = 1;
      u_host.awvalid <= 0;
    end
    if (w_now) begin
      check(write_shown && !w_done, $sformatf("%s: write data taken twice", at));
      if (expected_w_at > 0)
        check(since_release == expected_w_at, $sformatf(
              "%s: first write data taken, expected at edge %0d", at, expected_w_at));
      expected_w_at = -1;
      w_done = 1;
      u_host.wvalid <= 0;
    end
    if (write_shown && aw_done && w_done) begin
      writes_open.push_back(write_value);
      write_taken_at = since_release;
      foreach (reads_open[i])
        if (reads_open[i].addr == REG_DRING_BASE_LO) reads_open[i].allowed.push_back(write_value);
      write_shown = 0;
    end
    if (ar_now) begin
      open_read_t read;
      check(read_shown, $sformatf("%s: read address taken twice", at));
      if (expected_ar_at > 0)
        check(since_release == expected_ar_at, $sformatf(
              "%s: first read address taken, expected at edge %0d", at, expected_ar_at));
      expected_ar_at = -1;
      read.addr = u_host.araddr;
      read.taken_at = since_release;
      case (read.addr)
        REG_ID: read.allowed.push_back(ID_VALUE);
        REG_CRING_BASE_LO: read.allowed.push_back(cring_base_lo);
        default: begin
          read.allowed.push_back(dring_base_lo);
          foreach (writes_open[i]) read.allowed.push_back(writes_open[i]);
        end
      endcase
      reads_open.push_back(read);
      read_shown = 0;
      u_host.arvalid <= 0;
    end
    if (b_now && writes_open.size() > 0) begin
      check(s_axil_bresp === 2'b00, $sformatf("%s: write response %b", at, s_axil_bresp));
      dring_base_lo = writes_open.pop_front();
    end

    // hangs
    if (writes_open.size() > 0 && !release_hold_responses &&
        since_release - write_taken_at > ACCESS_LIMIT) begin
      check(0, $sformatf("%s: write taken at edge %0d has no response", at, write_taken_at));
      writes_open.delete();
    end
    if (reads_open.size() > 0 && !release_hold_responses &&
        since_release - reads_open[0].taken_at > ACCESS_LIMIT) begin
      check(0, $sformatf("%s: read taken at edge %0d has no response", at, reads_open[0].taken_at));
      reads_open.delete();
    end
    if ((write_shown || read_shown) && release_present_at >= 0 &&
        since_release > first_taken_edge(release_present_at) + ACCESS_LIMIT) begin
      check(0, $sformatf("%s: access presented after edge %0d not taken", at, release_present_at));
      write_shown = 0;
      read_shown = 0;
      u_host.awvalid <= 0;
      u_host.wvalid <= 0;
      u_host.arvalid <= 0;
    end

    // next accesses; a new write or read waits only for the previous one to be taken
    if (release_present_at >= 0 && since_release >= release_present_at) begin
      if (!write_shown && release_writes.size() > 0) present_write();
      if (!read_shown && release_reads.size() > 0) present_read();
    end
    u_host.bready <= !release_hold_responses;
    u_host.rready <= !release_hold_responses;
    u_host.writes_open = writes_open.size() + write_shown;
    u_host.reads_open = reads_open.size() + read_shown;
  endtask

  task automatic present_write();
    write_value = release_writes.pop_front();
    write_shown = 1;
    aw_done = 0;
    w_done = 0;
    u_host.awvalid <= 1;
    u_host.awaddr <= REG_DRING_BASE_LO;
    u_host.awprot <= 3'($urandom_range(7));
    u_host.wvalid <= 1;
    u_host.wdata <= write_value;
    u_host.wstrb <= 4'hf;
  endtask

  task automatic present_read();
    read_shown = 1;
    u_host.arvalid <= 1;
    u_host.araddr <= release_reads.pop_front();
    u_host.arprot <= 3'($urandom_range(7));
  endtask

  function automatic bit release_idle();
    return !write_shown && !read_shown && writes_open.size() == 0 && reads_open.size() == 0 &&
           release_writes.size() == 0 && release_reads.size() == 0;
  endfunction

  // takes the register slave from the host's tasks; called away from a rising edge
  task automatic take_host();
    u_host.lock();
    u_host.awvalid = 0;
    u_host.wvalid = 0;
    u_host.arvalid = 0;
    u_host.bready = 0;
    u_host.rready = 0;
    write_shown = 0;
    read_shown = 0;
    release_present_at = -1;
    release_hold_responses = 0;
    release_writes.delete();
    release_reads.delete();
    expected_aw_at = -1;
    expected_w_at = -1;
    expected_ar_at = -1;
    release_host = 1;
  endtask

  task automatic give_host();
    release_host = 0;
    u_host.awvalid = 0;
    u_host.wvalid = 0;
    u_host.arvalid = 0;
    u_host.bready = 0;
    u_host.rready = 0;
    u_host.writes_open = 0;
    u_host.reads_open = 0;
    u_host.unlock();
  endtask

  task automatic wait_release_idle(string label);
    int guard = 0;
    while (!release_idle() && guard++ < 4 * ACCESS_LIMIT) @(negedge clk);
    check(release_idle(), $sformatf("%s: accesses still open after %0d cycles", label, guard));
  endtask

  // an access presented on an idle slave, to compare the first access after a release with
  task automatic steady_latency(output int aw_edges, output int w_edges, output int ar_edges);
    int start;
    @(negedge clk);
    take_host();
    release_label = "steady state";
    start = since_release;
    aw_taken_at = -1;
    w_taken_at = -1;
    ar_taken_at = -1;
    release_writes.push_back(32'h0000_0fc0);
    release_reads.push_back(REG_ID);
    release_present_at = start + 1;
    wait_release_idle("steady state");
    aw_edges = aw_taken_at - release_present_at;
    w_edges = w_taken_at - release_present_at;
    ar_edges = ar_taken_at - release_present_at;
    give_host();
    $display("idle slave takes a write after %0d/%0d edges (address/data) and a read after %0d",
             aw_edges, w_edges, ar_edges);
  endtask

  // The release is placed within one clock cycle, 4 and 1 time units before the edge, at the
  // edge and 1 unit after it. A zero-delay simulator never goes metastable, so it only shows
  // the two clean outcomes of a release in the capture window: rst_n seen high at that edge
  // (just before) or only at the next one (at and just after). A release written at the edge
  // with a nonblocking assignment is seen after it, so every edge counts the same way in the
  // block and here. A late resolution of the synchronizer's first stage, and copies of it that
  // resolve apart, cannot be shown.
  localparam int PHASE_COUNT = 4;
  localparam int MODE_COUNT = 3;

  function automatic string phase_name(int phase);
    case (phase)
      0: return "4 units before an edge";
      1: return "1 unit before an edge";
      2: return "at an edge";
      default: return "1 unit after an edge";
    endcase
  endfunction

  function automatic string mode_name(int mode);
    case (mode)
      0: return "presented from the release";
      1: return "presented a cycle early";
      default: return "presented in the first open cycle";
    endcase
  endfunction

  task automatic release_round(int round, int phase, int mode, int hold, bit open_at_reset,
                               int steady_aw, int steady_w, int steady_ar);
    logic [31:0] cring_before = ($urandom & 32'hffff_ffe0) | 32'h0000_0020;
    logic [31:0] dring_before = ($urandom & 32'hfff0_0000) | 32'(round * 8 + 7) << 6;
    logic [31:0] value;
    int present_at;
    string label = $sformatf("round %0d, reset over %0d edge(s), released %s, %s%s", round, hold,
                             phase_name(phase), mode_name(mode),
                             open_at_reset ? ", accesses open at the reset" : "");

    reg_write(REG_CRING_BASE_LO, cring_before);
    reg_write(REG_DRING_BASE_LO, dring_before);
    @(negedge clk);
    take_host();
    release_label = label;
    cring_base_lo = cring_before;

    // a write and a read taken, their responses held back when the reset falls
    if (open_at_reset) begin
      release_hold_responses = 1;
      release_writes.push_back(dring_before ^ 32'h0000_1000);
      release_reads.push_back(REG_CRING_BASE_LO);
      release_present_at = since_release + 1;
      while ((write_shown || read_shown || release_writes.size() > 0 ||
              release_reads.size() > 0) && since_release < release_present_at + ACCESS_LIMIT)
        @(negedge clk);
      check(writes_open.size() == 1 && reads_open.size() == 1,
            $sformatf("%s: %0d writes and %0d reads open before the reset", label,
                      writes_open.size(), reads_open.size()));
    end

    // reset
    @(negedge clk);
    rst_n = 0;
    u_host.awvalid = 0;
    u_host.wvalid = 0;
    u_host.arvalid = 0;
    u_host.bready = 0;
    u_host.rready = 0;
    write_shown = 0;
    read_shown = 0;
    release_writes.delete();
    release_reads.delete();
    release_hold_responses = 0;
    release_present_at = -1;
    for (int i = 0; i < 3; i++) begin
      release_writes.push_back(($urandom & 32'hfff0_0000) | 32'(round * 8 + i + 1) << 6);
      release_reads.push_back(i == 0 ? REG_CRING_BASE_LO : REG_DRING_BASE_LO);
    end
    case (mode)
      0: present_at = 0;
      1: present_at = SLAVE_CLOSED_EDGES - 1;
      default: present_at = SLAVE_CLOSED_EDGES;
    endcase
    expected_aw_at = (present_at < SLAVE_CLOSED_EDGES ? SLAVE_CLOSED_EDGES : present_at) + steady_aw;
    expected_w_at = (present_at < SLAVE_CLOSED_EDGES ? SLAVE_CLOSED_EDGES : present_at) + steady_w;
    expected_ar_at = (present_at < SLAVE_CLOSED_EDGES ? SLAVE_CLOSED_EDGES : present_at) + steady_ar;
    repeat (hold) @(posedge clk);
    case (phase)
      0: #6;
      1: #9;
      2: ;
      default: #1;
    endcase
    rst_n <= 1;
    if (mode == 0) begin
      present_write();
      present_read();
      u_host.bready <= 1;
      u_host.rready <= 1;
      u_host.writes_open = 1;
      u_host.reads_open = 1;
    end
    release_present_at = present_at;

    wait_release_idle(label);
    check(expected_aw_at < 0 && expected_w_at < 0 && expected_ar_at < 0,
          $sformatf("%s: first write or read never taken", label));
    value = dring_base_lo;
    give_host();
    reg_expect(REG_DRING_BASE_LO, value, {label, ": DRING_BASE_LO after the last write"});
    reg_expect(REG_CRING_BASE_LO, 0, {label, ": CRING_BASE_LO after the reset"});
  endtask

  task automatic test_reset_release();
    int steady_aw, steady_w, steady_ar;
    int round = 0;
    u_host.max_delay = 0;
    steady_latency(steady_aw, steady_w, steady_ar);
    for (int pass = 0; pass < plus_int("passes", 6); pass++)
      for (int phase = 0; phase < PHASE_COUNT; phase++)
        for (int mode = 0; mode < MODE_COUNT; mode++) begin
          release_round(round, phase, mode, 1 + $urandom_range(2), $urandom_range(1), steady_aw,
                        steady_w, steady_ar);
          round++;
        end
    $display("%0d releases", round);
  endtask

  task automatic run_reset_test(string name, output bit found);
    found = 1;
    case (name)
      "reset_release": test_reset_release();
      default: found = 0;
    endcase
  endtask
