  // memory port as the AXI master's ports show it

  localparam int PORT_MAX_READS = 32;
  localparam int PORT_MAX_WRITES = 64;
  localparam int PORT_REPORTS = 4;
  localparam longint unsigned PORT_STALL_LIMIT = 20_000;

  typedef struct {
    logic [ID_BITS-1:0] id;
    int client;
    longint unsigned addr;
    int len;
    int beats;
  } port_read_t;

  typedef struct {
    logic [ID_BITS-1:0] id;
    int client;
    longint unsigned addr;
    int len;
    longint unsigned order;
    bit record;
  } port_write_t;

  port_read_t port_reads[$];
  port_write_t port_writes[$];
  int port_reads_open[8];
  int port_writes_open[8];

  // write data against write addresses, in address order
  int port_aw_lens[$];
  int port_w_early[$];
  int port_w_beats = 0;
  longint unsigned port_aw_count = 0;
  longint unsigned port_w_bursts = 0;

  bit port_record_open = 0;
  longint unsigned port_r_stall = 0;
  longint unsigned port_b_stall = 0;
  int port_errors = 0;

  // figures of the run
  int port_max_reads = 0;
  int port_max_writes = 0;
  longint unsigned port_max_r_stall = 0;
  longint unsigned port_max_b_stall = 0;
  longint unsigned port_records = 0;

  function automatic void port_fail(string message);
    port_errors++;
    if (port_errors <= PORT_REPORTS) fail({"memory port: ", message});
    else errors++;
  endfunction

  function automatic bit port_read_client(int client);
    return client inside {CL_DESC, CL_INGEST, CL_FILL, CL_READBACK};
  endfunction

  function automatic bit port_write_client(int client);
    return client inside {CL_BUILD, CL_WRITEBACK, CL_OUT};
  endfunction

  function automatic bit port_crosses(longint unsigned addr, int len);
    return (addr >> 12) != ((addr + longint'(len + 1) * (DATA_BITS / 8) - 1) >> 12);
  endfunction

  // what of the sample slot and, with no later job fetched, of the build slot is still open
  function automatic string port_open_at_record();
    string text = "";
    int build_reads = flight_open.size() > 1 ? 0 : port_reads_open[CL_INGEST];
    int build_writes = flight_open.size() > 1 ? 0 : port_writes_open[CL_BUILD];
    if (port_reads_open[CL_FILL] > 0) text = {text, $sformatf(" %0d fill reads", port_reads_open[CL_FILL])};
    if (port_reads_open[CL_READBACK] > 0)
      text = {text, $sformatf(" %0d readback reads", port_reads_open[CL_READBACK])};
    if (port_writes_open[CL_WRITEBACK] > 0)
      text = {text, $sformatf(" %0d write-backs", port_writes_open[CL_WRITEBACK])};
    if (port_writes_open[CL_OUT] > 0)
      text = {text, $sformatf(" %0d output writes", port_writes_open[CL_OUT])};
    if (build_reads > 0) text = {text, $sformatf(" %0d input reads", build_reads)};
    if (build_writes > 0) text = {text, $sformatf(" %0d build writes", build_writes)};
    return text;
  endfunction

  // a write burst's data has fully arrived once as many W bursts have ended as came before it
  function automatic void port_w_burst_end(int beats);
    if (port_aw_lens.size() > 0) begin
      int expected = port_aw_lens.pop_front() + 1;
      if (beats != expected)
        port_fail($sformatf("write burst of %0d beats ended by WLAST, its AWLEN gives %0d", beats,
                            expected));
    end else begin
      port_w_early.push_back(beats);
    end
    port_w_bursts++;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      port_reads.delete();
      port_writes.delete();
      foreach (port_reads_open[i]) port_reads_open[i] = 0;
      foreach (port_writes_open[i]) port_writes_open[i] = 0;
      port_aw_lens.delete();
      port_w_early.delete();
      port_w_beats = 0;
      port_aw_count = 0;
      port_w_bursts = 0;
      port_record_open = 0;
      port_r_stall = 0;
      port_b_stall = 0;
    end else begin

      // read beats
      if (m_axi_rvalid === 1'b1 && m_axi_rready === 1'b1) begin
        automatic int found = -1;
        foreach (port_reads[i]) if (port_reads[i].id == m_axi_rid && found < 0) found = i;
        if (found < 0) begin
          port_fail($sformatf("read beat of ID %h with no read burst of that ID open", m_axi_rid));
        end else begin
          port_reads[found].beats++;
          if ((m_axi_rlast === 1'b1) != (port_reads[found].beats == port_reads[found].len + 1))
            port_fail($sformatf("read beat %0d of the burst at %h (ID %h, %0d beats) has RLAST %b",
                                port_reads[found].beats, port_reads[found].addr, m_axi_rid,
                                port_reads[found].len + 1, m_axi_rlast));
          if (m_axi_rlast === 1'b1) begin
            port_reads_open[port_reads[found].client]--;
            port_reads.delete(found);
          end
        end
      end

      // write responses, each for the oldest write of its ID, and only after its data
      if (m_axi_bvalid === 1'b1 && m_axi_bready === 1'b1) begin
        automatic int found = -1;
        foreach (port_writes[i]) if (port_writes[i].id == m_axi_bid && found < 0) found = i;
        if (found < 0) begin
          port_fail($sformatf("write response of ID %h with no write burst of that ID open",
                              m_axi_bid));
        end else begin
          automatic port_write_t entry = port_writes[found];
          if (entry.order >= port_w_bursts)
            port_fail($sformatf("write response of ID %h for the burst at %h before its last data beat",
                                m_axi_bid, entry.addr));
          port_writes.delete(found);
          port_writes_open[entry.client]--;
          if (entry.record) port_record_open = 0;
        end
      end

      // read requests
      if (m_axi_arvalid === 1'b1 && m_axi_arready === 1'b1) begin
        automatic port_read_t entry;
        entry.id = m_axi_arid;
        entry.client = int'(m_axi_arid[ID_BITS-1-:3]);
        entry.addr = longint'(m_axi_araddr);
        entry.len = int'(m_axi_arlen);
        entry.beats = 0;
        if (!port_read_client(entry.client))
          port_fail($sformatf("read at %h with ID %h, whose client %0d does not read", entry.addr,
                              entry.id, entry.client));
        if (port_crosses(entry.addr, entry.len))
          port_fail($sformatf("read burst at %h of %0d beats crosses 4 KiB", entry.addr,
                              entry.len + 1));
        if (port_record_open && entry.client inside {CL_FILL, CL_READBACK})
          port_fail($sformatf("client %0d read at %h while the completion record waits for its response",
                              entry.client, entry.addr));
        if (flight_open.size() == 0 && entry.client inside {CL_FILL, CL_READBACK})
          port_fail($sformatf("client %0d read at %h with no job in flight", entry.client,
                              entry.addr));
        port_reads.push_back(entry);
        port_reads_open[entry.client]++;
        if (port_reads.size() > port_max_reads) port_max_reads = port_reads.size();
        if (port_reads.size() > PORT_MAX_READS)
          port_fail($sformatf("%0d read bursts outstanding", port_reads.size()));
      end

      // write requests
      if (m_axi_awvalid === 1'b1 && m_axi_awready === 1'b1) begin
        automatic port_write_t entry;
        entry.id = m_axi_awid;
        entry.client = int'(m_axi_awid[ID_BITS-1-:3]);
        entry.addr = longint'(m_axi_awaddr);
        entry.len = int'(m_axi_awlen);
        entry.order = port_aw_count++;
        entry.record = entry.client == CL_OUT && flight_in_cring(entry.addr);
        if (!port_write_client(entry.client))
          port_fail($sformatf("write at %h with ID %h, whose client %0d does not write", entry.addr,
                              entry.id, entry.client));
        if (port_crosses(entry.addr, entry.len))
          port_fail($sformatf("write burst at %h of %0d beats crosses 4 KiB", entry.addr,
                              entry.len + 1));
        if (port_record_open && entry.client == CL_WRITEBACK)
          port_fail($sformatf("client %0d write at %h while the completion record waits for its response",
                              entry.client, entry.addr));
        if (flight_open.size() == 0 && entry.client inside {CL_WRITEBACK, CL_OUT})
          port_fail($sformatf("client %0d write at %h with no job in flight", entry.client,
                              entry.addr));
        if (entry.record) begin
          automatic string left = port_open_at_record();
          if (left.len() > 0)
            port_fail($sformatf("completion record at %h presented with bursts of the job open:%s",
                                entry.addr, left));
          port_record_open = 1;
          port_records++;
        end
        if (port_w_early.size() > 0) begin
          automatic int beats = port_w_early.pop_front();
          if (beats != entry.len + 1)
            port_fail($sformatf("write burst at %h has AWLEN %0d, but its %0d data beats came first",
                                entry.addr, entry.len, beats));
        end else begin
          port_aw_lens.push_back(entry.len);
        end
        port_writes.push_back(entry);
        port_writes_open[entry.client]++;
        if (port_writes.size() > port_max_writes) port_max_writes = port_writes.size();
        if (port_writes.size() > PORT_MAX_WRITES)
          port_fail($sformatf("%0d write bursts outstanding", port_writes.size()));
      end

      // write data, WLAST on exactly the last beat once the burst's address is known
      if (m_axi_wvalid === 1'b1 && m_axi_wready === 1'b1) begin
        port_w_beats++;
        if (port_w_early.size() == 0 && port_aw_lens.size() > 0 && m_axi_wlast !== 1'b1 &&
            port_w_beats >= port_aw_lens[0] + 1)
          port_fail($sformatf("write beat %0d of a burst of %0d beats without WLAST", port_w_beats,
                              port_aw_lens[0] + 1));
        if (m_axi_wlast === 1'b1) begin
          port_w_burst_end(port_w_beats);
          port_w_beats = 0;
        end
      end

      // responses are taken, so an error never stalls the bus
      if (m_axi_rvalid === 1'b1 && m_axi_rready !== 1'b1 && clock_run) port_r_stall++;
      else port_r_stall = 0;
      if (m_axi_bvalid === 1'b1 && m_axi_bready !== 1'b1 && clock_run) port_b_stall++;
      else port_b_stall = 0;
      if (port_r_stall > port_max_r_stall) port_max_r_stall = port_r_stall;
      if (port_b_stall > port_max_b_stall) port_max_b_stall = port_b_stall;
      if (port_r_stall == PORT_STALL_LIMIT)
        port_fail($sformatf("read beat of ID %h not taken for %0d cycles", m_axi_rid, port_r_stall));
      if (port_b_stall == PORT_STALL_LIMIT)
        port_fail($sformatf("write response of ID %h not taken for %0d cycles", m_axi_bid,
                            port_b_stall));
    end
  end

  // payload held while valid waits for ready
  a_port_ar_held: assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid &&
      $stable({m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arcache,
               m_axi_arprot}))
    else port_fail("AR withdrawn or changed before arready");
  a_port_aw_held: assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid &&
      $stable({m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awcache,
               m_axi_awprot}))
    else port_fail("AW withdrawn or changed before awready");
  a_port_w_held: assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid &&
      $stable({m_axi_wdata, m_axi_wstrb, m_axi_wlast}))
    else port_fail("W withdrawn or changed before wready");

  // the memory model keeps its side of the handshakes too
  a_port_r_held: assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid && !m_axi_rready |=> m_axi_rvalid &&
      $stable({m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast}))
    else port_fail("R withdrawn or changed before rready");
  a_port_b_held: assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_bvalid && !m_axi_bready |=> m_axi_bvalid && $stable({m_axi_bid, m_axi_bresp}))
    else port_fail("B withdrawn or changed before bready");

  final begin
    if (port_aw_count > 0 || port_reads.size() > 0)
      $display("memory port: %0d write bursts, %0d records, at most %0d reads and %0d writes open, longest R wait %0d and B wait %0d cycles, %0d bursts open at the end",
               port_aw_count, port_records, port_max_reads, port_max_writes, port_max_r_stall,
               port_max_b_stall, port_reads.size() + port_writes.size());
  end
