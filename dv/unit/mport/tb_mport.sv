/* verilator coverage_off */
module tb_mport;
  import hfps_pkg::*;
  import mport_tb_pkg::*;

  localparam int unsigned LidCount = 1 << LidBits;
  localparam int unsigned ByteCountBits = $clog2(StrbBits + 1);
  localparam longint CycleLimit = 600000;
  localparam longint StallLimit = 4000;
  localparam int unsigned ErrorPrintLimit = 30;
  localparam int unsigned Slots = 2;
  localparam int SlotBld = 0;
  localparam int SlotSmp = 1;
  localparam int unsigned IngestLimit = 4;

  typedef struct packed {
    addr_t              addr;
    logic [LenBits-1:0] len;
    logic [LidBits-1:0] lid;
  } cmd_t;

  typedef struct packed {
    beat_t data;
    strb_t strb;
    logic  last;
  } wbeat_t;

  typedef struct packed {
    cmd_t       cmd;
    logic [1:0] resp;
  } wexp_t;

  typedef struct packed {
    logic [2:0] client;
    logic [1:0] resp;
    addr_t      addr;
  } err_event_t;

  // clock and reset
  logic clk;
  logic dut_clk;
  logic dut_wake;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // the unit runs on a gated clock, woken as the top level wakes it
  hfps_clkgate u_gate (
      .clk_i    (clk),
      .en_i     (dut_wake),
      .test_en_i(1'b0),
      .clk_o    (dut_clk)
  );

  // dut
  logic                                      m_awvalid;
  logic                                      m_awready;
  logic     [ IdBits-1:0]                    m_awid;
  addr_t                                     m_awaddr;
  logic     [        7:0]                    m_awlen;
  logic     [        2:0]                    m_awsize;
  logic     [        1:0]                    m_awburst;
  logic     [        3:0]                    m_awcache;
  logic     [        2:0]                    m_awprot;
  logic                                      m_wvalid;
  logic                                      m_wready;
  beat_t                                     m_wdata;
  strb_t                                     m_wstrb;
  logic                                      m_wlast;
  logic                                      m_bvalid;
  logic                                      m_bready;
  logic     [ IdBits-1:0]                    m_bid;
  logic     [        1:0]                    m_bresp;
  logic                                      m_arvalid;
  logic                                      m_arready;
  logic     [ IdBits-1:0]                    m_arid;
  addr_t                                     m_araddr;
  logic     [        7:0]                    m_arlen;
  logic     [        2:0]                    m_arsize;
  logic     [        1:0]                    m_arburst;
  logic     [        3:0]                    m_arcache;
  logic     [        2:0]                    m_arprot;
  logic                                      m_rvalid;
  logic                                      m_rready;
  logic     [ IdBits-1:0]                    m_rid;
  beat_t                                     m_rdata;
  logic     [        1:0]                    m_rresp;
  logic                                      m_rlast;

  logic     [RdPorts-1:0]                    rd_req_valid;
  logic     [RdPorts-1:0]                    rd_req_ready;
  rd_req_t  [RdPorts-1:0]                    rd_req;
  logic     [RdPorts-1:0]                    rd_rsp_valid;
  logic     [RdPorts-1:0]                    rd_rsp_ready;
  rd_rsp_t                                   rd_rsp;
  logic     [WrPorts-1:0]                    wr_req_valid;
  logic     [WrPorts-1:0]                    wr_req_ready;
  wr_req_t  [WrPorts-1:0]                    wr_req;
  logic     [WrPorts-1:0]                    wr_dat_valid;
  logic     [WrPorts-1:0]                    wr_dat_ready;
  wr_dat_t  [WrPorts-1:0]                    wr_dat;
  logic     [WrPorts-1:0]                    wr_rsp_valid;
  wr_rsp_t                                   wr_rsp;
  logic                                      smp_active;
  logic     [  Slots-1:0]                    err_clear;
  bus_err_t                                  bus_err      [Slots];
  logic                                      rd_pending;
  logic     [WrPorts-1:0]                    wr_pending;
  logic     [  Slots-1:0]                    rd_beat;
  logic     [  Slots-1:0][ByteCountBits-1:0] wr_bytes;
  logic                                      idle;
  logic     [  Slots-1:0]                    slot_idle;
  logic                                      busy;

  // the clock also runs in reset, because a two-state simulator sees no
  // reset edge at time zero
  assign dut_wake = !rst_n || busy || (rd_req_valid != '0) || (wr_req_valid != '0) || (wr_dat_valid != '0)
      || m_rvalid || m_bvalid || (err_clear != '0);

  hfps_mport #(
      .CFG     (CFG),
      .rd_req_t(rd_req_t),
      .rd_rsp_t(rd_rsp_t),
      .wr_req_t(wr_req_t),
      .wr_dat_t(wr_dat_t),
      .wr_rsp_t(wr_rsp_t)
  ) dut (
      .clk_i          (dut_clk),
      .rst_ni         (rst_n),
      .m_awvalid_o    (m_awvalid),
      .m_awready_i    (m_awready),
      .m_awid_o       (m_awid),
      .m_awaddr_o     (m_awaddr),
      .m_awlen_o      (m_awlen),
      .m_awsize_o     (m_awsize),
      .m_awburst_o    (m_awburst),
      .m_awcache_o    (m_awcache),
      .m_awprot_o     (m_awprot),
      .m_wvalid_o     (m_wvalid),
      .m_wready_i     (m_wready),
      .m_wdata_o      (m_wdata),
      .m_wstrb_o      (m_wstrb),
      .m_wlast_o      (m_wlast),
      .m_bvalid_i     (m_bvalid),
      .m_bready_o     (m_bready),
      .m_bid_i        (m_bid),
      .m_bresp_i      (m_bresp),
      .m_arvalid_o    (m_arvalid),
      .m_arready_i    (m_arready),
      .m_arid_o       (m_arid),
      .m_araddr_o     (m_araddr),
      .m_arlen_o      (m_arlen),
      .m_arsize_o     (m_arsize),
      .m_arburst_o    (m_arburst),
      .m_arcache_o    (m_arcache),
      .m_arprot_o     (m_arprot),
      .m_rvalid_i     (m_rvalid),
      .m_rready_o     (m_rready),
      .m_rid_i        (m_rid),
      .m_rdata_i      (m_rdata),
      .m_rresp_i      (m_rresp),
      .m_rlast_i      (m_rlast),
      .rd_req_valid_i (rd_req_valid),
      .rd_req_ready_o (rd_req_ready),
      .rd_req_i       (rd_req),
      .rd_rsp_valid_o (rd_rsp_valid),
      .rd_rsp_ready_i (rd_rsp_ready),
      .rd_rsp_o       (rd_rsp),
      .wr_req_valid_i (wr_req_valid),
      .wr_req_ready_o (wr_req_ready),
      .wr_req_i       (wr_req),
      .wr_dat_valid_i (wr_dat_valid),
      .wr_dat_ready_o (wr_dat_ready),
      .wr_dat_i       (wr_dat),
      .wr_rsp_valid_o (wr_rsp_valid),
      .wr_rsp_o       (wr_rsp),
      .smp_active_i   (smp_active),
      .bld_err_clear_i(err_clear[SlotBld]),
      .smp_err_clear_i(err_clear[SlotSmp]),
      .bld_bus_err_o  (bus_err[SlotBld]),
      .smp_bus_err_o  (bus_err[SlotSmp]),
      .rd_pending_o   (rd_pending),
      .wr_pending_o   (wr_pending),
      .rd_beat_bld_o  (rd_beat[SlotBld]),
      .rd_beat_smp_o  (rd_beat[SlotSmp]),
      .wr_bytes_bld_o (wr_bytes[SlotBld]),
      .wr_bytes_smp_o (wr_bytes[SlotSmp]),
      .idle_o         (idle),
      .bld_idle_o     (slot_idle[SlotBld]),
      .smp_idle_o     (slot_idle[SlotSmp]),
      .busy_o         (busy)
  );

  // slave knobs
  int unsigned ar_ready_pct;
  int unsigned aw_ready_pct;
  int unsigned w_ready_pct;
  int unsigned r_valid_pct;
  int unsigned b_valid_pct;
  int unsigned switch_pct;
  int unsigned latency_max;
  logic        r_hold;
  logic        b_hold;

  mport_axi_slave #(
      .ID_BITS (IdBits),
      .RD_LIMIT(CFG.rd_outstanding),
      .WR_LIMIT(CFG.wr_outstanding)
  ) u_slave (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .ar_ready_pct(ar_ready_pct),
      .aw_ready_pct(aw_ready_pct),
      .w_ready_pct (w_ready_pct),
      .r_valid_pct (r_valid_pct),
      .b_valid_pct (b_valid_pct),
      .switch_pct  (switch_pct),
      .latency_max (latency_max),
      .r_hold_i    (r_hold),
      .b_hold_i    (b_hold),
      .awvalid_i   (m_awvalid),
      .awready_o   (m_awready),
      .awid_i      (m_awid),
      .awaddr_i    (m_awaddr),
      .awlen_i     (m_awlen),
      .awsize_i    (m_awsize),
      .awburst_i   (m_awburst),
      .awcache_i   (m_awcache),
      .awprot_i    (m_awprot),
      .wvalid_i    (m_wvalid),
      .wready_o    (m_wready),
      .wdata_i     (m_wdata),
      .wstrb_i     (m_wstrb),
      .wlast_i     (m_wlast),
      .bvalid_o    (m_bvalid),
      .bready_i    (m_bready),
      .bid_o       (m_bid),
      .bresp_o     (m_bresp),
      .arvalid_i   (m_arvalid),
      .arready_o   (m_arready),
      .arid_i      (m_arid),
      .araddr_i    (m_araddr),
      .arlen_i     (m_arlen),
      .arsize_i    (m_arsize),
      .arburst_i   (m_arburst),
      .arcache_i   (m_arcache),
      .arprot_i    (m_arprot),
      .rvalid_o    (m_rvalid),
      .rready_i    (m_rready),
      .rid_o       (m_rid),
      .rdata_o     (m_rdata),
      .rresp_o     (m_rresp),
      .rlast_o     (m_rlast)
  );

  // client knobs
  int unsigned               req_pct;
  int unsigned               dat_pct;
  int unsigned               rsp_ready_pct;

  // client queues
  cmd_t                      rd_todo            [           RdPorts] [$];
  cmd_t                      rd_on_bus          [           RdPorts] [$];
  cmd_t                      rd_expect          [RdPorts * LidCount] [$];
  int                        rd_beat_index      [RdPorts * LidCount];
  cmd_t                      wr_todo            [           WrPorts] [$];
  wbeat_t                    wr_dat_todo        [           WrPorts] [$];
  cmd_t                      wr_on_bus          [           WrPorts] [$];
  wexp_t                     wr_expect          [WrPorts * LidCount] [$];
  int                        wr_dat_allowed     [           WrPorts];
  wbeat_t                    wr_dat_early       [           WrPorts] [$];
  beat_t                     expected_mem       [            addr_t];

  // bus error model, in the order responses are taken from the bus
  longint                    r_bus_cycles       [                 $];
  longint                    b_bus_cycles       [                 $];
  longint                    all_err_events     [                 $];
  longint                    slot_err_events    [             Slots] [$];
  bit                        first_taken        [             Slots];
  bit                        first_read         [             Slots];
  longint                    first_bus_cycle    [             Slots];
  bit                        first_delivered    [             Slots];
  longint                    first_deliver_cycle[             Slots];
  err_event_t                first_event        [             Slots];
  longint                    clear_cycle        [             Slots];
  bus_err_t                  bus_err_prev       [             Slots];
  logic        [  Slots-1:0] err_clear_prev;

  // per-port read bursts, and the slot priority as the unit sees it (registered)
  int                        rd_port_model      [           RdPorts];
  logic                      smp_active_prev;
  longint                    priority_checks;
  longint                    cap_checks;
  int                        ingest_peak;

  // pending model, value after the previous cycle and the one prior
  int                        rd_model;
  int                        rd_arb_model;
  int                        rd_port_arb        [           RdPorts];
  int                        rd_model_prev1;
  int                        rd_model_prev2;
  int                        wr_model           [           WrPorts];
  int                        wr_model_prev1     [           WrPorts];
  int                        wr_model_prev2     [           WrPorts];

  // stream stability on the client side
  logic        [RdPorts-1:0] rd_rsp_wait;
  rd_rsp_t                   rd_rsp_prev;

  // counters
  longint                    cycle;
  longint                    last_progress;
  int unsigned               errors;
  int unsigned               rd_beats_checked;
  int unsigned               wr_rsps_checked;
  int unsigned               rd_err_beats;
  int unsigned               wr_err_rsps;
  int unsigned               bus_err_captures;
  int unsigned               err_clears;
  longint                    rd_beat_pulses     [             Slots];
  longint                    r_slot_beats       [             Slots];
  longint                    r_handshakes;
  longint                    wr_bytes_sum       [             Slots];
  longint                    w_handshake_bytes;
  longint                    client_bytes;
  longint                    client_slot_bytes  [             Slots];
  longint                    mem_beats_compared;
  longint                    gated_cycles;

  string                     test_name;

  function automatic void fail(string msg);
    errors++;
    if (errors <= ErrorPrintLimit) begin
      $error("cycle %0d: %s", cycle, msg);
    end
  endfunction

  function automatic bit chance(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  // port to client code, as the package assigns them
  function automatic logic [2:0] rd_client_of(int unsigned port);
    case (port)
      RdPortDesc: return 3'(ClientDesc);
      RdPortIngest: return 3'(ClientIngest);
      RdPortReadback: return 3'(ClientReadback);
      default: return 3'(ClientCacheFill);
    endcase
  endfunction

  // slot of a client code, -1 for the descriptor client and unknown codes
  function automatic int slot_of(logic [2:0] client);
    case (client)
      3'(ClientIngest), 3'(ClientBuild): return SlotBld;
      3'(ClientCacheFill), 3'(ClientCacheWb), 3'(ClientOut), 3'(ClientReadback): return SlotSmp;
      default: return -1;
    endcase
  endfunction

  function automatic bit rd_sample_port(int unsigned port);
    return slot_of(rd_client_of(port)) == SlotSmp;
  endfunction

  function automatic bit wr_sample_port(int unsigned port);
    return slot_of(wr_client_of(port)) == SlotSmp;
  endfunction

  function automatic logic [2:0] wr_client_of(int unsigned port);
    case (port)
      WrPortBuild: return 3'(ClientBuild);
      WrPortCache: return 3'(ClientCacheWb);
      default: return 3'(ClientOut);
    endcase
  endfunction

  function automatic int rd_port_of(logic [2:0] client);
    for (int unsigned p = 0; p < RdPorts; p++) begin
      if (rd_client_of(p) == client) begin
        return int'(p);
      end
    end
    return -1;
  endfunction

  function automatic int wr_port_of(logic [2:0] client);
    for (int unsigned p = 0; p < WrPorts; p++) begin
      if (wr_client_of(p) == client) begin
        return int'(p);
      end
    end
    return -1;
  endfunction

  function automatic logic [1:0] burst_resp(cmd_t cmd);
    for (int unsigned b = 0; b <= cmd.len; b++) begin
      logic [1:0] resp;
      resp = resp_of(cmd.addr + addr_t'(b * BeatBytes));
      if (resp != Okay) begin
        return resp;
      end
    end
    return Okay;
  endfunction

  function automatic bit queues_empty();
    for (int unsigned p = 0; p < RdPorts; p++) begin
      if (rd_todo[p].size() != 0 || rd_on_bus[p].size() != 0) begin
        return 1'b0;
      end
    end
    for (int unsigned s = 0; s < RdPorts * LidCount; s++) begin
      if (rd_expect[s].size() != 0) begin
        return 1'b0;
      end
    end
    for (int unsigned p = 0; p < WrPorts; p++) begin
      if (wr_todo[p].size() != 0 || wr_dat_todo[p].size() != 0 || wr_on_bus[p].size() != 0) begin
        return 1'b0;
      end
    end
    for (int unsigned s = 0; s < WrPorts * LidCount; s++) begin
      if (wr_expect[s].size() != 0) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // checks of a delivered read beat
  function automatic void check_read_beat(int unsigned port);
    int unsigned slot;
    cmd_t        cmd;
    int          beat;
    addr_t       addr;
    longint      bus_cycle;
    slot = port * LidCount + int'(rd_rsp.id);
    bus_cycle = r_bus_cycles.pop_front();
    if (rd_expect[slot].size() == 0) begin
      fail($sformatf("read port %0d: beat for local id %0d with no burst", port, rd_rsp.id));
      return;
    end
    cmd  = rd_expect[slot][0];
    beat = rd_beat_index[slot];
    addr = cmd.addr + addr_t'(beat * BeatBytes);
    if (rd_rsp.data !== pattern(addr)) begin
      fail($sformatf(
           "read port %0d id %0d: data of beat %0d at %h wrong", port, rd_rsp.id, beat, addr));
    end
    if (rd_rsp.resp !== resp_of(addr)) begin
      fail($sformatf(
           "read port %0d id %0d: resp %0d at %h, expected %0d",
           port,
           rd_rsp.id,
           rd_rsp.resp,
           addr,
           resp_of(
               addr
           )
           ));
    end
    if (rd_rsp.last !== (beat == int'(cmd.len))) begin
      fail($sformatf(
           "read port %0d id %0d: last %b on beat %0d of %0d",
           port,
           rd_rsp.id,
           rd_rsp.last,
           beat,
           cmd.len
           ));
    end
    if (rd_rsp.resp[1] === 1'b1) begin
      int s;
      all_err_events.push_back(cycle);
      s = slot_of(rd_client_of(port));
      if (s >= 0) begin
        slot_err_events[s].push_back(cycle);
        if (first_taken[s] && !first_delivered[s] && first_read[s]
            && bus_cycle == first_bus_cycle[s]) begin
          deliver_first(s, '{rd_client_of(port), rd_rsp.resp, cmd.addr});
        end
      end
      rd_err_beats++;
    end
    rd_beats_checked++;
    if (beat == int'(cmd.len)) begin
      void'(rd_expect[slot].pop_front());
      rd_beat_index[slot] = 0;
      rd_model--;
      rd_port_model[port]--;
      rd_arb_model--;
      rd_port_arb[port]--;
    end else begin
      rd_beat_index[slot] = beat + 1;
    end
  endfunction

  function automatic void check_write_rsp(int unsigned port);
    int unsigned slot;
    wexp_t       expected;
    longint      bus_cycle;
    slot = port * LidCount + int'(wr_rsp.id);
    bus_cycle = b_bus_cycles.pop_front();
    if (wr_expect[slot].size() == 0) begin
      fail($sformatf("write port %0d: response for local id %0d with no burst", port, wr_rsp.id));
      return;
    end
    expected = wr_expect[slot].pop_front();
    if (wr_rsp.resp !== expected.resp) begin
      fail($sformatf(
           "write port %0d id %0d: resp %0d for burst at %h, expected %0d",
           port,
           wr_rsp.id,
           wr_rsp.resp,
           expected.cmd.addr,
           expected.resp
           ));
    end
    if (wr_rsp.resp[1] === 1'b1) begin
      int s;
      all_err_events.push_back(cycle);
      s = slot_of(wr_client_of(port));
      slot_err_events[s].push_back(cycle);
      if (first_taken[s] && !first_delivered[s] && !first_read[s]
          && bus_cycle == first_bus_cycle[s]) begin
        deliver_first(s, '{wr_client_of(port), wr_rsp.resp, expected.cmd.addr});
      end
      wr_err_rsps++;
    end
    wr_rsps_checked++;
    wr_model[port]--;
  endfunction

  // writes land in the order the port issued them, and the beats still
  // queued for earlier bursts come first. Beats taken ahead of their address were
  // removed from the queue and wait in wr_dat_early.
  function automatic void expect_write(int unsigned port, cmd_t cmd);
    int first;
    first = wr_dat_allowed[port];
    for (int unsigned b = 0; b <= cmd.len; b++) begin
      addr_t  addr;
      beat_t  old;
      wbeat_t beat;
      int     position;
      addr = cmd.addr + addr_t'(b * BeatBytes);
      old = expected_mem.exists(addr) ? expected_mem[addr] : pattern(addr);
      position = first + int'(b);
      if (position < 0) begin
        beat = wr_dat_early[port].pop_front();
      end else if (wr_dat_todo[port].size() <= position) begin
        fail($sformatf("write port %0d: data queue short", port));
        return;
      end else begin
        beat = wr_dat_todo[port][position];
      end
      if (resp_of(addr) == Okay) begin
        expected_mem[addr] = merge(old, beat.data, beat.strb);
      end
    end
  endfunction

  // bus error of each slot: the first error response of the slot's clients taken from the bus
  // in or after the cycle of the slot's last clear, valid two to three cycles after it reaches
  // its client
  function automatic void deliver_first(int slot, err_event_t event_value);
    first_delivered[slot]     = 1'b1;
    first_deliver_cycle[slot] = cycle;
    first_event[slot]         = event_value;
  endfunction

  function automatic void check_bus_err(int slot);
    err_event_t seen;
    string      name;
    name = (slot == SlotBld) ? "build" : "sample";
    seen = '{3'(bus_err[slot].client), bus_err[slot].resp, addr_t'(bus_err[slot].addr)};
    if (err_clear_prev[slot]) begin
      if (bus_err[slot].valid !== 1'b0) begin
        fail($sformatf("%s bus error still valid after the clear", name));
      end
    end else if (bus_err_prev[slot].valid === 1'b1) begin
      if (bus_err[slot] !== bus_err_prev[slot]) begin
        fail($sformatf(
             "%s bus error changed from %p to %p without a clear",
             name,
             bus_err_prev[slot],
             bus_err[slot]
             ));
      end
    end else if (bus_err[slot].valid === 1'b1) begin
      if (!first_delivered[slot] || cycle < first_deliver_cycle[slot] + 2
          || seen !== first_event[slot]) begin
        fail($sformatf(
             "%s bus error %p is not the first error since the clear of cycle %0d",
             name,
             bus_err[slot],
             clear_cycle[slot]
             ));
        if (first_taken[slot]) begin
          $display("  first error taken in cycle %0d, %s", first_bus_cycle[slot],
                   first_delivered[slot] ? $sformatf("delivered in cycle %0d: %p",
                                                     first_deliver_cycle[slot], first_event[slot])
                   : "not delivered");
        end
      end
      bus_err_captures++;
    end
    if (bus_err[slot].valid !== 1'b1 && first_delivered[slot]
        && cycle >= first_deliver_cycle[slot] + 3) begin
      fail($sformatf(
           "%s error taken in cycle %0d and delivered in cycle %0d not captured",
           name,
           first_bus_cycle[slot],
           first_deliver_cycle[slot]
           ));
    end
  endfunction

  // runs after the clear of the same cycle, because an error taken with the clear is kept
  function automatic void note_bus_errors(int slot);
    bit r_err;
    bit b_err;
    r_err = m_rvalid && m_rready && m_rresp[1] === 1'b1 && slot_of(m_rid[IdBits-1-:3]) == slot;
    b_err = m_bvalid && m_bready && m_bresp[1] === 1'b1 && slot_of(m_bid[IdBits-1-:3]) == slot;
    if (!first_taken[slot] && (r_err || b_err)) begin
      first_taken[slot]     = 1'b1;
      first_read[slot]      = r_err;
      first_bus_cycle[slot] = cycle;
      first_delivered[slot] = 1'b0;
    end
  endfunction

  function automatic void note_clear(int slot);
    first_taken[slot]     = 1'b0;
    first_delivered[slot] = 1'b0;
    clear_cycle[slot]     = cycle;
    err_clears++;
  endfunction

  // an error response holds every pending flag up for up to three cycles, until it is captured
  function automatic void check_pending();
    bit error_hold;
    error_hold = ((rd_rsp_valid & rd_rsp_ready) != '0 && rd_rsp.resp[1] === 1'b1)
              || (wr_rsp_valid != '0 && wr_rsp.resp[1] === 1'b1);
    foreach (all_err_events[i]) begin
      if (all_err_events[i] >= cycle - 3) begin
        error_hold = 1'b1;
      end
    end
    if (error_hold) begin
      if (rd_model_prev1 > 0 && rd_model_prev2 > 0 && rd_pending !== 1'b1) begin
        fail("rd_pending fell with a burst outstanding");
      end
      return;
    end
    bool_check(rd_pending, rd_model_prev1 > 0, rd_model_prev2 > 0, "rd_pending");
    for (int unsigned p = 0; p < WrPorts; p++) begin
      bool_check(wr_pending[p], wr_model_prev1[p] > 0, wr_model_prev2[p] > 0, $sformatf(
                 "wr_pending[%0d]", p));
    end
  endfunction

  // a status may lag its cause by one cycle
  function automatic void bool_check(logic value, bit now, bit prior, string name);
    if (now == prior && value !== now) begin
      fail($sformatf("%s is %b, expected %b", name, value, now));
    end
  endfunction

  // idle must be low from the cycle after a request is taken into its slice until its last
  // beat or response is handed over, and high otherwise once no error response is on its way
  // to capture. Each slot's idle follows the same rule for the slot's own ports and errors.
  longint idle_checks;
  longint slot_idle_checks[Slots];

  function automatic bit error_recent(longint events[$]);
    foreach (events[i]) begin
      if (events[i] >= cycle - 3) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void check_idle();
    bit open;
    bit error_near;
    open = rd_model > 0;
    for (int unsigned p = 0; p < WrPorts; p++) begin
      open |= wr_model[p] > 0;
    end
    error_near = ((rd_rsp_valid & rd_rsp_ready) != '0 && rd_rsp.resp[1] === 1'b1)
              || (wr_rsp_valid != '0 && wr_rsp.resp[1] === 1'b1) || error_recent(all_err_events);
    if (open && idle !== 1'b0) begin
      fail("idle high with bursts outstanding");
    end
    if (!open && !error_near && idle !== 1'b1) begin
      fail("idle low with nothing outstanding");
    end
    if (open && (dut.rd_head_valid != '0 || dut.wr_head_valid != '0)) begin
      idle_checks++;
    end

    for (int s = 0; s < Slots; s++) begin
      open = 1'b0;
      error_near = error_recent(slot_err_events[s]);
      for (int unsigned p = 0; p < RdPorts; p++) begin
        if (slot_of(rd_client_of(p)) == s) begin
          open |= rd_port_model[p] > 0;
          error_near |= rd_rsp_valid[p] && rd_rsp_ready[p] && rd_rsp.resp[1] === 1'b1;
        end
      end
      for (int unsigned p = 0; p < WrPorts; p++) begin
        if (slot_of(wr_client_of(p)) == s) begin
          open |= wr_model[p] > 0;
          error_near |= wr_rsp_valid[p] && wr_rsp.resp[1] === 1'b1;
        end
      end
      if (open && slot_idle[s] !== 1'b0) begin
        fail($sformatf("slot %0d idle high with bursts outstanding", s));
      end
      if (!open && !error_near && slot_idle[s] !== 1'b1) begin
        fail($sformatf("slot %0d idle low with nothing outstanding", s));
      end
      if (open && !slot_idle[s]) begin
        slot_idle_checks[s]++;
      end
    end
  endfunction

  function automatic void check_busy();
    bit active;
    active = rd_pending || (wr_pending != '0) || m_arvalid || m_awvalid || m_wvalid
          || (rd_rsp_valid != '0) || (wr_rsp_valid != '0) || (rd_beat != '0) || (wr_bytes != '0)
          || rd_model_prev1 > 0;
    for (int unsigned p = 0; p < WrPorts; p++) begin
      active |= wr_model_prev1[p] > 0;
    end
    if (active && busy !== 1'b1) begin
      fail("busy low while work is in flight");
    end
  endfunction

  int   rd_waits  [RdPorts];
  int   wr_waits  [WrPorts];
  logic prio_prev;

  // round robin: a waiting port sees at most one grant to each other port. While the sample
  // slot has priority the rule holds within the sample ports, and a sample port that requests
  // leaves the others no grant. The counts restart whenever the priority changes.
  function automatic void check_fair(bit reads, int unsigned ports, logic [3:0] valid,
                                     logic [3:0] ready, bit prio);
    logic [3:0] taken;
    logic [3:0] sample;
    int unsigned class_size;
    taken  = valid & ready;
    sample = '0;
    for (int unsigned p = 0; p < ports; p++) begin
      sample[p] = reads ? rd_sample_port(p) : wr_sample_port(p);
    end
    class_size = prio ? $countones(sample) : ports;
    if (prio && (valid & sample) != '0) begin
      if ((taken & ~sample) != '0) begin
        fail($sformatf(
             "%s port %b taken while sample port %b waits",
             reads ? "read" : "write",
             taken & ~sample,
             valid & sample
             ));
      end
      if ((taken & sample) != '0) begin
        priority_checks++;
      end
    end
    for (int unsigned p = 0; p < ports; p++) begin
      int waits;
      waits = reads ? rd_waits[p] : wr_waits[p];
      if (prio != prio_prev || !valid[p] || taken[p] || (prio && !sample[p])) begin
        waits = 0;
      end else if (taken != '0) begin
        waits++;
        if (waits > int'(class_size) - 1) begin
          fail($sformatf("%s port %0d passed over %0d times", reads ? "read" : "write", p, waits));
        end
      end
      if (reads) begin
        rd_waits[p] = waits;
      end else begin
        wr_waits[p] = waits;
      end
    end
  endfunction

  // request and data slices: what a client handed over and the unit has not taken, per port
  int rd_slice_count[RdPorts];
  int wr_slice_count[WrPorts];
  int wd_slice_count[WrPorts];
  bit slices_awake;
  longint slice_full_checks;

  function automatic void check_slice(string name, int count, logic ready, logic head_valid);
    if (count < 0 || count > 2) begin
      fail($sformatf("%s slice holds %0d", name, count));
    end
    if (head_valid !== (count != 0)) begin
      fail($sformatf("%s slice output valid %b while it holds %0d", name, head_valid, count));
    end
    // ready is low in the cycle after reset, before the first clock edge reaches the slices
    if (slices_awake && ready !== (count < 2)) begin
      fail($sformatf("%s slice ready %b while it holds %0d", name, ready, count));
    end
    if (count == 2) begin
      slice_full_checks++;
    end
  endfunction

  function automatic void check_slices();
    for (int unsigned p = 0; p < RdPorts; p++) begin
      check_slice($sformatf("read port %0d", p), rd_slice_count[p], rd_req_ready[p],
                  dut.rd_head_valid[p]);
    end
    for (int unsigned p = 0; p < WrPorts; p++) begin
      check_slice($sformatf("write port %0d", p), wr_slice_count[p], wr_req_ready[p],
                  dut.wr_head_valid[p]);
      check_slice($sformatf("write data port %0d", p), wd_slice_count[p], wr_dat_ready[p],
                  dut.wd_head_valid[p]);
    end
    for (int unsigned p = 0; p < RdPorts; p++) begin
      rd_slice_count[p] += int'(rd_req_valid[p] && rd_req_ready[p]) - int'(dut.rd_taken[p]);
      slices_awake |= rd_req_valid[p] && rd_req_ready[p];
    end
    for (int unsigned p = 0; p < WrPorts; p++) begin
      wr_slice_count[p] += int'(wr_req_valid[p] && wr_req_ready[p]) - int'(dut.wr_taken[p]);
      wd_slice_count[p] += int'(wr_dat_valid[p] && wr_dat_ready[p])
                         - int'(dut.wd_head_valid[p] && dut.wd_head_ready[p]);
      slices_awake |= (wr_req_valid[p] && wr_req_ready[p]) || (wr_dat_valid[p] && wr_dat_ready[p]);
    end
  endfunction

  // cycles in which a port's client handed a request to its slice
  longint rd_accept_cycles[RdPorts][$];
  longint wr_accept_cycles[WrPorts][$];
  longint wd_accept_cycles[WrPorts][$];

  function automatic void note_accepts();
    for (int unsigned p = 0; p < RdPorts; p++) begin
      if (rd_req_valid[p] && rd_req_ready[p]) begin
        rd_accept_cycles[p].push_back(cycle);
      end
    end
    for (int unsigned p = 0; p < WrPorts; p++) begin
      if (wr_req_valid[p] && wr_req_ready[p]) begin
        wr_accept_cycles[p].push_back(cycle);
      end
      if (wr_dat_valid[p] && wr_dat_ready[p]) begin
        wd_accept_cycles[p].push_back(cycle);
      end
    end
  endfunction

  // sample every handshake of the cycle that ends at this edge
  function automatic void sample ();
    bit progress;
    progress = 1'b0;

    check_pending();
    check_idle();
    check_busy();
    check_slices();
    note_accepts();

    // arbitration among the slice outputs, with the priority the unit registered from the
    // previous cycle
    check_fair(1'b1, RdPorts, 4'(dut.rd_head_valid), 4'(dut.rd_taken), smp_active_prev);
    check_fair(1'b0, WrPorts, 4'(dut.wr_head_valid), 4'(dut.wr_taken), smp_active_prev);
    prio_prev = smp_active_prev;

    // ingest cap, from the testbench's own count of the bursts the arbiter took
    if (smp_active_prev && dut.rd_head_valid[RdPortIngest]) begin
      if (dut.rd_taken[RdPortIngest] && rd_port_arb[RdPortIngest] >= int'(IngestLimit)) begin
        fail($sformatf(
             "ingest burst taken with %0d outstanding under the sample slot",
             rd_port_arb[RdPortIngest]
             ));
      end
      if (rd_port_arb[RdPortIngest] >= int'(IngestLimit)) begin
        cap_checks++;
      end
    end
    for (int unsigned p = 0; p < RdPorts; p++) begin
      if (dut.rd_taken[p]) begin
        rd_arb_model++;
        rd_port_arb[p]++;
      end
    end

    // read requests
    for (int unsigned p = 0; p < RdPorts; p++) begin
      if (rd_req_valid[p] && rd_req_ready[p]) begin
        cmd_t cmd;
        cmd = rd_todo[p].pop_front();
        rd_on_bus[p].push_back(cmd);
        rd_expect[p*LidCount+int'(cmd.lid)].push_back(cmd);
        rd_model++;
        rd_port_model[p]++;
        progress = 1'b1;
      end
    end
    if (smp_active_prev && rd_port_arb[RdPortIngest] > ingest_peak) begin
      ingest_peak = rd_port_arb[RdPortIngest];
    end

    // read data
    if (!$onehot0(rd_rsp_valid)) begin
      fail($sformatf("rd_rsp_valid %b not one-hot", rd_rsp_valid));
    end
    for (int unsigned p = 0; p < RdPorts; p++) begin
      if (rd_rsp_wait[p] && (!rd_rsp_valid[p] || rd_rsp !== rd_rsp_prev)) begin
        fail($sformatf("read port %0d: response changed prior it was taken", p));
      end
      rd_rsp_wait[p] = rd_rsp_valid[p] && !rd_rsp_ready[p];
      if (rd_rsp_valid[p] && rd_rsp_ready[p]) begin
        check_read_beat(p);
        progress = 1'b1;
      end
    end
    rd_rsp_prev = rd_rsp;

    // write requests and data
    for (int unsigned p = 0; p < WrPorts; p++) begin
      if (wr_req_valid[p] && wr_req_ready[p]) begin
        cmd_t cmd;
        cmd = wr_todo[p].pop_front();
        expect_write(p, cmd);
        wr_on_bus[p].push_back(cmd);
        wr_expect[p*LidCount+int'(cmd.lid)].push_back('{cmd, burst_resp(cmd)});
        wr_dat_allowed[p] += int'(cmd.len) + 1;
        wr_model[p]++;
        progress = 1'b1;
      end
      if (wr_dat_valid[p] && wr_dat_ready[p]) begin
        wbeat_t beat;
        // the data slice may take two beats ahead of their address
        if (wr_dat_allowed[p] <= -2) begin
          fail($sformatf("write port %0d: data taken too far ahead of its address", p));
        end
        beat = wr_dat_todo[p].pop_front();
        if (wr_dat_allowed[p] <= 0) begin
          wr_dat_early[p].push_back(beat);
        end
        wr_dat_allowed[p]--;
        client_bytes += longint'(popcount(beat.strb));
        client_slot_bytes[slot_of(wr_client_of(p))] += longint'(popcount(beat.strb));
        progress = 1'b1;
      end
    end

    // write responses
    if (!$onehot0(wr_rsp_valid)) begin
      fail($sformatf("wr_rsp_valid %b not one-hot", wr_rsp_valid));
    end
    for (int unsigned p = 0; p < WrPorts; p++) begin
      if (wr_rsp_valid[p]) begin
        check_write_rsp(p);
        progress = 1'b1;
      end
    end

    // bus side: ids, order per port, counters
    if (m_arvalid && m_arready) begin
      int port;
      port = rd_port_of(m_arid[IdBits-1-:3]);
      if (port < 0) begin
        fail($sformatf("AR id %h has no read client", m_arid));
      end else if (rd_on_bus[port].size() == 0) begin
        fail($sformatf("AR id %h at %h with no request on port %0d", m_arid, m_araddr, port));
      end else begin
        cmd_t cmd;
        cmd = rd_on_bus[port].pop_front();
        if (m_araddr !== cmd.addr || m_arlen !== 8'(cmd.len)
            || m_arid[LidBits-1:0] !== cmd.lid) begin
          fail($sformatf(
               "AR %h/%h/%0d on port %0d, expected %h/%0d",
               m_arid,
               m_araddr,
               m_arlen,
               port,
               cmd.addr,
               cmd.len
               ));
        end
      end
      progress = 1'b1;
    end
    if (m_awvalid && m_awready) begin
      int port;
      port = wr_port_of(m_awid[IdBits-1-:3]);
      if (port < 0) begin
        fail($sformatf("AW id %h has no write client", m_awid));
      end else if (wr_on_bus[port].size() == 0) begin
        fail($sformatf("AW id %h at %h with no request on port %0d", m_awid, m_awaddr, port));
      end else begin
        cmd_t cmd;
        cmd = wr_on_bus[port].pop_front();
        if (m_awaddr !== cmd.addr || m_awlen !== 8'(cmd.len)
            || m_awid[LidBits-1:0] !== cmd.lid) begin
          fail($sformatf(
               "AW %h/%h/%0d on port %0d, expected %h/%0d",
               m_awid,
               m_awaddr,
               m_awlen,
               port,
               cmd.addr,
               cmd.len
               ));
        end
      end
      progress = 1'b1;
    end
    if (m_rvalid && m_rready) begin
      int s;
      r_bus_cycles.push_back(cycle);
      r_handshakes++;
      s = slot_of(m_rid[IdBits-1-:3]);
      if (s >= 0) begin
        r_slot_beats[s]++;
      end
      progress = 1'b1;
    end
    if (m_wvalid && m_wready) begin
      w_handshake_bytes += longint'(popcount(m_wstrb));
      progress = 1'b1;
    end
    if (m_bvalid && m_bready) begin
      b_bus_cycles.push_back(cycle);
      progress = 1'b1;
    end
    if (m_bready !== 1'b1 && m_bvalid) begin
      fail("bready low while a response waits");
    end
    if (!dut_wake) begin
      gated_cycles++;
    end
    // counting outputs per slot: beats of the slot's clients on R, and bytes the slot's clients
    // handed over, which reach the bus no earlier
    for (int s = 0; s < Slots; s++) begin
      rd_beat_pulses[s] += longint'(rd_beat[s]);
      wr_bytes_sum[s] += longint'(wr_bytes[s]);
      if (rd_beat_pulses[s] > r_slot_beats[s] || r_slot_beats[s] - rd_beat_pulses[s] > 1) begin
        fail($sformatf(
             "slot %0d: rd_beat count %0d against %0d R handshakes",
             s,
             rd_beat_pulses[s],
             r_slot_beats[s]
             ));
      end
      if (wr_bytes_sum[s] > client_slot_bytes[s]) begin
        fail($sformatf(
             "slot %0d: wr_bytes sum %0d against %0d bytes from its clients",
             s,
             wr_bytes_sum[s],
             client_slot_bytes[s]
             ));
      end
    end
    if (wr_bytes_sum[SlotBld] + wr_bytes_sum[SlotSmp] > w_handshake_bytes
        || w_handshake_bytes - wr_bytes_sum[SlotBld] - wr_bytes_sum[SlotSmp] > StrbBits) begin
      fail($sformatf(
           "wr_bytes sum %0d against %0d bytes strobed",
           wr_bytes_sum[SlotBld] + wr_bytes_sum[SlotSmp],
           w_handshake_bytes
           ));
    end

    // error capture of each slot
    for (int s = 0; s < Slots; s++) begin
      check_bus_err(s);
      if (err_clear[s]) begin
        note_clear(s);
      end
      note_bus_errors(s);
      bus_err_prev[s] = bus_err[s];
    end
    err_clear_prev  = err_clear;
    smp_active_prev = smp_active;

    // pending history
    rd_model_prev2  = rd_model_prev1;
    rd_model_prev1  = rd_model;
    for (int unsigned p = 0; p < WrPorts; p++) begin
      wr_model_prev2[p] = wr_model_prev1[p];
      wr_model_prev1[p] = wr_model[p];
    end

    if (progress) begin
      last_progress = cycle;
    end
  endfunction

  // drive the client inputs for the next cycle
  logic [Slots-1:0] err_clear_request;
  logic smp_active_request;

  function automatic void drive();
    for (int unsigned p = 0; p < RdPorts; p++) begin
      if (rd_req_valid[p] && !rd_req_ready[p]) begin
        // held
      end else if (rd_todo[p].size() != 0 && chance(req_pct)) begin
        rd_req_valid[p] <= 1'b1;
        rd_req[p].addr <= rd_todo[p][0].addr;
        rd_req[p].len <= rd_todo[p][0].len;
        rd_req[p].id <= rd_todo[p][0].lid;
      end else begin
        rd_req_valid[p] <= 1'b0;
        rd_req[p]       <= 'x;
      end
      rd_rsp_ready[p] <= chance(rsp_ready_pct);
    end
    for (int unsigned p = 0; p < WrPorts; p++) begin
      if (wr_req_valid[p] && !wr_req_ready[p]) begin
        // held
      end else if (wr_todo[p].size() != 0 && chance(req_pct)) begin
        wr_req_valid[p] <= 1'b1;
        wr_req[p].addr <= wr_todo[p][0].addr;
        wr_req[p].len <= wr_todo[p][0].len;
        wr_req[p].id <= wr_todo[p][0].lid;
      end else begin
        wr_req_valid[p] <= 1'b0;
        wr_req[p]       <= 'x;
      end
      if (wr_dat_valid[p] && !wr_dat_ready[p]) begin
        // held
      end else if (wr_dat_todo[p].size() != 0 && chance(dat_pct)) begin
        wr_dat_valid[p] <= 1'b1;
        wr_dat[p].data  <= wr_dat_todo[p][0].data;
        wr_dat[p].strb  <= wr_dat_todo[p][0].strb;
        wr_dat[p].last  <= wr_dat_todo[p][0].last;
      end else begin
        wr_dat_valid[p] <= 1'b0;
        wr_dat[p]       <= 'x;
      end
    end
    err_clear <= err_clear_request;
    err_clear_request = '0;
    smp_active <= smp_active_request;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_req_valid <= '0;
      rd_rsp_ready <= '0;
      wr_req_valid <= '0;
      wr_dat_valid <= '0;
      err_clear    <= '0;
      smp_active   <= 1'b0;
      rd_rsp_wait = '0;
      err_clear_request = '0;
      err_clear_prev = '0;
      bus_err_prev = '{default: '0};
      smp_active_prev = 1'b0;
    end else begin
      sample ();
      drive();
      cycle++;
      if (cycle > CycleLimit) begin
        $error("watchdog: %0d cycles", cycle);
        $display("TEST FAILED");
        $finish;
      end
      if (cycle - last_progress > StallLimit && !(queues_empty() && u_slave.idle())) begin
        $error("watchdog: no progress for %0d cycles", StallLimit);
        $display("TEST FAILED");
        $finish;
      end
    end
  end

  // stimulus helpers
  function automatic strb_t random_strb();
    case ($urandom_range(
        5
    ))
      0, 1, 2: return '1;
      3:       return strb_t'({$urandom(), $urandom()});
      4: begin
        int unsigned first;
        int unsigned count;
        strb_t       strb;
        first = $urandom_range(BeatBytes - 1);
        count = $urandom_range(BeatBytes - first, 1);
        strb  = '0;
        for (int unsigned b = first; b < first + count; b++) begin
          strb[b] = 1'b1;
        end
        return strb;
      end
      default: return ($urandom_range(3) == 0) ? '0 : strb_t'($urandom());
    endcase
  endfunction

  function automatic beat_t random_beat();
    beat_t value;
    for (int unsigned word = 0; word < BeatBits / 32; word++) begin
      value[32*word+:32] = $urandom();
    end
    return value;
  endfunction

  function automatic addr_t page_addr(addr_t base, int unsigned page, int unsigned beat);
    return base + addr_t'(page * PageBytes) + addr_t'(beat * BeatBytes);
  endfunction

  // a random page: one of 16 ordinary pages, or an error page err_pct percent of the time
  function automatic int unsigned random_page(int unsigned err_pct);
    if (chance(err_pct)) begin
      return int'(PageSlvErr) + $urandom_range(3);
    end
    return $urandom_range(15);
  endfunction

  function automatic cmd_t make_cmd(addr_t base, int unsigned page, int unsigned len,
                                    int unsigned lid);
    cmd_t cmd;
    int unsigned beat;
    beat = $urandom_range(PageBeats - 1 - len);
    cmd.addr = page_addr(base, page, beat);
    cmd.len = LenBits'(len);
    cmd.lid = LidBits'(lid);
    return cmd;
  endfunction

  function automatic void push_read(int unsigned port, cmd_t cmd);
    rd_todo[port].push_back(cmd);
  endfunction

  function automatic void push_write(int unsigned port, cmd_t cmd);
    wr_todo[port].push_back(cmd);
    for (int unsigned b = 0; b <= cmd.len; b++) begin
      wr_dat_todo[port].push_back('{random_beat(), random_strb(), b == cmd.len});
    end
  endfunction

  function automatic void random_read(int unsigned port, int unsigned lid_span,
                                      int unsigned err_pct);
    push_read(port, make_cmd(
              ReadBase, random_page(err_pct), $urandom_range(15), $urandom_range(lid_span - 1)));
  endfunction

  function automatic void random_write(int unsigned port, int unsigned lid_span,
                                       int unsigned err_pct);
    push_write(port, make_cmd(
               WriteBase + RegionBytes * port,
               random_page(
                   err_pct
               ),
               $urandom_range(
                   15
               ),
               $urandom_range(
                   lid_span - 1)
               ));
  endfunction

  function automatic void set_knobs(int unsigned client_pct, int unsigned slave_pct,
                                    int unsigned latency, int unsigned switch_chance);
    req_pct = client_pct;
    dat_pct = client_pct;
    rsp_ready_pct = client_pct;
    ar_ready_pct = slave_pct;
    aw_ready_pct = slave_pct;
    w_ready_pct = slave_pct;
    r_valid_pct = slave_pct;
    b_valid_pct = slave_pct;
    latency_max = latency;
    switch_pct = switch_chance;
  endfunction

  function automatic void randomize_knobs();
    req_pct = $urandom_range(100, 20);
    dat_pct = $urandom_range(100, 20);
    rsp_ready_pct = $urandom_range(100, 10);
    ar_ready_pct = $urandom_range(100, 10);
    aw_ready_pct = $urandom_range(100, 10);
    w_ready_pct = $urandom_range(100, 10);
    r_valid_pct = $urandom_range(100, 10);
    b_valid_pct = $urandom_range(100, 10);
    latency_max = $urandom_range(40);
    switch_pct = $urandom_range(100);
  endfunction

  task automatic drain(string what);
    longint start;
    start = cycle;
    while (!(queues_empty() && u_slave.idle())) begin
      @(negedge clk);
    end
    repeat (6) @(negedge clk);
    if (busy !== 1'b0) begin
      fail($sformatf("%s: busy still high when idle", what));
    end
    if (rd_pending !== 1'b0 || wr_pending !== '0) begin
      fail($sformatf("%s: pending %b/%b when idle", what, rd_pending, wr_pending));
    end
    $display("%s: drained after %0d cycles", what, cycle - start);
  endtask

  task automatic clear_slot(int slot);
    @(negedge clk);
    err_clear_request[slot] = 1'b1;
    repeat (3) @(negedge clk);
    if (bus_err[slot].valid !== 1'b0) begin
      fail($sformatf("slot %0d bus error valid after its clear", slot));
    end
  endtask

  task automatic clear_errors();
    @(negedge clk);
    err_clear_request = '1;
    repeat (3) @(negedge clk);
    if (bus_err[SlotBld].valid !== 1'b0 || bus_err[SlotSmp].valid !== 1'b0) begin
      fail("bus error valid after err_clear");
    end
  endtask

  function automatic void expect_no_bus_err(string what);
    for (int s = 0; s < Slots; s++) begin
      if (bus_err[s].valid !== 1'b0) begin
        fail($sformatf("%s: slot %0d captured %p", what, s, bus_err[s]));
      end
    end
  endfunction

  task automatic wait_held_read(int unsigned port);
    while (rd_rsp_valid[port] !== 1'b1) begin
      @(negedge clk);
    end
    repeat (4) @(negedge clk);
    if (rd_rsp_valid[port] !== 1'b1 || rd_rsp.resp[1] !== 1'b1) begin
      fail($sformatf("read port %0d: no error beat held", port));
    end
  endtask

  task automatic expect_bus_err(logic [2:0] client, logic [1:0] resp, addr_t addr);
    int slot;
    slot = slot_of(client);
    if (bus_err[slot].valid !== 1'b1 || 3'(bus_err[slot].client) !== client
        || bus_err[slot].resp !== resp || addr_t'(bus_err[slot].addr) !== addr) begin
      fail($sformatf(
           "slot %0d bus error %p, expected client %0d resp %0d address %h",
           slot,
           bus_err[slot],
           client,
           resp,
           addr
           ));
    end
  endtask

  function automatic void compare_memory();
    foreach (expected_mem[addr]) begin
      if (!u_slave.mem.exists(addr)) begin
        fail($sformatf("memory at %h never written", addr));
      end else if (u_slave.mem[addr] !== expected_mem[addr]) begin
        fail($sformatf("memory at %h: %h, expected %h", addr, u_slave.mem[addr], expected_mem[addr]
             ));
      end
      mem_beats_compared++;
    end
    foreach (u_slave.mem[addr]) begin
      if (!expected_mem.exists(addr)) begin
        fail($sformatf("memory at %h written by no client", addr));
      end
    end
  endfunction

  // the accepts of a stream from its entry skip on must fall in consecutive cycles
  function automatic void expect_stream(string name, longint cycles[$], int unsigned count,
                                        int unsigned skip);
    if (cycles.size() != count) begin
      fail($sformatf("%s: %0d requests taken, expected %0d", name, cycles.size(), count));
      return;
    end
    if (cycles[count-1] - cycles[skip] != longint'(count - 1 - skip)) begin
      fail($sformatf(
           "%s: %0d requests taken over %0d cycles",
           name,
           count - skip,
           cycles[count-1] - cycles[skip] + 1
           ));
    end
  endfunction

  function automatic void clear_accepts();
    foreach (rd_accept_cycles[p]) rd_accept_cycles[p].delete();
    foreach (wr_accept_cycles[p]) wr_accept_cycles[p].delete();
    foreach (wd_accept_cycles[p]) wd_accept_cycles[p].delete();
  endfunction

  // a client under discard keeps only the request it presents
  function automatic void discard_reads(int unsigned port);
    while (rd_todo[port].size() > (rd_req_valid[port] ? 1 : 0)) begin
      void'(rd_todo[port].pop_back());
    end
  endfunction

  // directed and random sequences
  task automatic run_basic();
    cmd_t cmd;

    // one burst per port
    set_knobs(100, 100, 2, 0);
    push_read(RdPortDesc, make_cmd(ReadBase, 0, 0, 1));
    push_read(RdPortIngest, make_cmd(ReadBase, 1, 3, 2));
    push_read(RdPortCache, make_cmd(ReadBase, 2, 15, 3));
    push_read(RdPortReadback, make_cmd(ReadBase, 3, 7, 4));
    drain("one read per port");
    push_write(WrPortBuild, make_cmd(WriteBase, 0, 0, 1));
    push_write(WrPortCache, make_cmd(WriteBase + RegionBytes, 0, 5, 2));
    push_write(WrPortOut, make_cmd(WriteBase + 2 * RegionBytes, 0, 15, 3));
    drain("one write per port");
    compare_memory();

    // page boundary: the last beats of a page
    push_read(RdPortIngest, '{page_addr(ReadBase, 3, PageBeats - 16), LenBits'(15), 0});
    push_write(WrPortOut,
               '{page_addr(WriteBase + 2 * RegionBytes, 3, PageBeats - 16), LenBits'(15), 0});
    drain("page end");

    // several local ids on two read ports with slave backpressure
    set_knobs(70, 60, 20, 60);
    for (int unsigned i = 0; i < 24; i++) begin
      random_read(RdPortIngest, 4, 0);
      random_read(RdPortCache, 4, 0);
      if (i % 4 == 0) begin
        random_read(RdPortDesc, 2, 0);
      end
    end
    drain("several local ids");
    if (u_slave.r_interleaves == 0) begin
      fail("no read data were interleaved");
    end

    // 32 outstanding reads: hold the data until the limit stops the requests
    set_knobs(100, 100, 0, 30);
    r_hold = 1'b1;
    for (int unsigned i = 0; i < 42; i++) begin
      push_read(i % RdPorts, make_cmd(ReadBase, i % 16, i % 4, i % 8));
    end
    repeat (200) @(negedge clk);
    if (u_slave.rd_outstanding != CFG.rd_outstanding) begin
      fail($sformatf(
           "%0d reads outstanding at the limit, expected %0d",
           u_slave.rd_outstanding,
           CFG.rd_outstanding
           ));
    end
    if (rd_arb_model != int'(CFG.rd_outstanding)) begin
      fail($sformatf("%0d read requests taken at the limit", rd_arb_model));
    end
    r_hold = 1'b0;
    drain("read limit");

    // 64 outstanding writes
    b_hold = 1'b1;
    for (int unsigned i = 0; i < 72; i++) begin
      push_write(i % WrPorts, make_cmd(
                 WriteBase + RegionBytes * (i % WrPorts), 4 + i % 8, i % 2, i % 4));
    end
    repeat (400) @(negedge clk);
    if (u_slave.wr_outstanding != CFG.wr_outstanding) begin
      fail($sformatf(
           "%0d writes outstanding at the limit, expected %0d",
           u_slave.wr_outstanding,
           CFG.wr_outstanding
           ));
    end
    b_hold = 1'b0;
    drain("write limit");

    // all three write ports at once, with reads alongside
    set_knobs(80, 70, 10, 50);
    for (int unsigned i = 0; i < 20; i++) begin
      for (int unsigned p = 0; p < WrPorts; p++) begin
        random_write(p, 3, 0);
      end
      random_read(i % RdPorts, 4, 0);
    end
    drain("all write ports");

    // a port whose data arrive long after the address
    set_knobs(100, 100, 5, 50);
    dat_pct = 5;
    for (int unsigned i = 0; i < 6; i++) begin
      random_write(WrPortCache, 2, 0);
    end
    drain("slow write data");
    compare_memory();
  endtask

  task automatic run_random();
    for (int unsigned phase = 0; phase < 8; phase++) begin
      int unsigned bursts;
      int unsigned lid_span;
      int unsigned err_pct;
      randomize_knobs();
      lid_span = 1 << $urandom_range(5);
      err_pct  = (phase % 2 == 1) ? 8 : 0;
      bursts   = 0;
      $display("phase %0d: client %0d/%0d/%0d slave %0d/%0d/%0d/%0d/%0d latency %0d ids %0d",
               phase, req_pct, dat_pct, rsp_ready_pct, ar_ready_pct, aw_ready_pct, w_ready_pct,
               r_valid_pct, b_valid_pct, latency_max, lid_span);
      if (phase == 2) begin
        r_hold = 1'b1;
      end
      if (phase == 5) begin
        b_hold = 1'b1;
        dat_pct = 100;
        w_ready_pct = 100;
      end
      while (bursts < 500) begin
        @(negedge clk);
        if (chance(40)) begin
          // the phase that holds write responses issues mostly writes
          if (chance((phase == 5) ? 10 : 50)) begin
            random_read($urandom_range(RdPorts - 1), lid_span, err_pct);
          end else begin
            random_write($urandom_range(WrPorts - 1), lid_span, err_pct);
          end
          bursts++;
        end
        if (err_pct != 0 && chance(1)) begin
          err_clear_request[$urandom_range(Slots-1)] = 1'b1;
        end
        // the sample slot's priority comes and goes within the phase
        if (chance(1)) begin
          smp_active_request = (phase % 3 != 0) && chance(60);
        end
        // hold responses until the limit is reached or half the phase is issued
        if (u_slave.rd_outstanding == CFG.rd_outstanding || (phase != 2 && bursts >= 250)) begin
          r_hold = 1'b0;
        end
        if (u_slave.wr_outstanding == CFG.wr_outstanding || (phase != 5 && bursts >= 250)) begin
          b_hold = 1'b0;
        end
      end
      r_hold = 1'b0;
      b_hold = 1'b0;
      if (phase % 4 == 3) begin
        drain($sformatf("phase %0d", phase));
      end
    end
    drain("random");
    compare_memory();
    if (u_slave.rd_outstanding_max != CFG.rd_outstanding) begin
      fail($sformatf("read outstanding peaked at %0d", u_slave.rd_outstanding_max));
    end
    if (u_slave.wr_outstanding_max != CFG.wr_outstanding) begin
      fail($sformatf("write outstanding peaked at %0d", u_slave.wr_outstanding_max));
    end
  endtask

  task automatic run_errors();
    cmd_t       cmd;
    cmd_t       chain  [4];
    logic [2:0] client;

    set_knobs(100, 100, 3, 50);

    // an error in the middle of a read burst, every beat still delivered
    cmd = '{page_addr(ReadBase, int'(PageMidSlvErr), 8), LenBits'(7), 4};
    push_read(RdPortIngest, cmd);
    drain("read error mid burst");
    expect_bus_err(3'(ClientIngest), SlvErr, cmd.addr);

    // a second error leaves the first in place
    push_write(WrPortOut,
               '{page_addr(WriteBase + 2 * RegionBytes, int'(PageDecErr), 0), LenBits'(2), 1});
    drain("second error");
    expect_bus_err(3'(ClientIngest), SlvErr, cmd.addr);

    // after a clear the next error is taken
    clear_errors();
    cmd = '{page_addr(WriteBase + 2 * RegionBytes, int'(PageDecErr), 16), LenBits'(3), 6};
    push_write(WrPortOut, cmd);
    drain("write error after clear");
    expect_bus_err(3'(ClientOut), DecErr, cmd.addr);

    // several reads of one id: the failing one is the third
    clear_errors();
    set_knobs(100, 100, 30, 50);
    for (int unsigned i = 0; i < 4; i++) begin
      chain[i] = '{
          page_addr(ReadBase, (i == 2) ? int'(PageSlvErr) : 5 + i, 4 * i),
          LenBits'(3 + i),
          5
      };
      push_read(RdPortCache, chain[i]);
      random_read(RdPortCache, 4, 0);
      random_read(RdPortIngest, 8, 0);
    end
    drain("read chain");
    expect_bus_err(3'(ClientCacheFill), SlvErr, chain[2].addr);

    // several writes of one id: the failing one is the second
    clear_errors();
    for (int unsigned i = 0; i < 4; i++) begin
      int unsigned page;
      page = (i == 1) ? int'(PageMidDecErr) : (i == 3) ? int'(PageSlvErr) : 6 + i;
      chain[i] = '{page_addr(WriteBase, page, 0), LenBits'(10 + i), 2};
      push_write(WrPortBuild, chain[i]);
      random_write(WrPortCache, 2, 0);
    end
    drain("write chain");
    expect_bus_err(3'(ClientBuild), DecErr, chain[1].addr);

    // every client code
    clear_errors();
    cmd = '{page_addr(ReadBase, int'(PageDecErr), 32), LenBits'(0), 0};
    push_read(RdPortDesc, cmd);
    drain("descriptor error");
    expect_no_bus_err("descriptor error");
    clear_errors();
    cmd = '{page_addr(WriteBase + RegionBytes, int'(PageMidSlvErr), 0), LenBits'(15), 9};
    push_write(WrPortCache, cmd);
    drain("write-back error");
    expect_bus_err(3'(ClientCacheWb), SlvErr, cmd.addr);
    clear_errors();
    cmd = '{page_addr(ReadBase, int'(PageMidDecErr), 0), LenBits'(15), 31};
    push_read(RdPortCache, cmd);
    drain("fill error");
    expect_bus_err(3'(ClientCacheFill), DecErr, cmd.addr);

    // a first error held in the read skid buffer across a clear is left out of the capture
    clear_errors();
    set_knobs(100, 100, 0, 0);
    rsp_ready_pct = 0;
    cmd = '{page_addr(ReadBase, int'(PageSlvErr), 0), LenBits'(0), 3};
    push_read(RdPortCache, cmd);
    wait_held_read(RdPortCache);
    clear_errors();
    rsp_ready_pct = 100;
    drain("first error held across a clear");
    expect_no_bus_err("error taken from the bus before the clear");
    cmd = '{page_addr(WriteBase + 2 * RegionBytes, int'(PageDecErr), 8), LenBits'(1), 5};
    push_write(WrPortOut, cmd);
    drain("write error after a held read error");
    expect_bus_err(3'(ClientOut), DecErr, cmd.addr);

    // so is a later error held there while the first is captured
    rsp_ready_pct = 0;
    push_read(RdPortIngest, '{page_addr(ReadBase, int'(PageDecErr), 4), LenBits'(0), 2});
    wait_held_read(RdPortIngest);
    clear_errors();
    rsp_ready_pct = 100;
    drain("second error held across a clear");
    expect_no_bus_err("error taken from the bus before the clear");

    // clear while errors keep arriving
    for (int unsigned phase = 0; phase < 3; phase++) begin
      int unsigned bursts;
      randomize_knobs();
      bursts = 0;
      while (bursts < 200) begin
        @(negedge clk);
        if (chance(50)) begin
          if (chance(50)) begin
            random_read($urandom_range(RdPorts - 1), 4, 25);
          end else begin
            random_write($urandom_range(WrPorts - 1), 4, 25);
          end
          bursts++;
        end
        if (chance(2)) begin
          err_clear_request[$urandom_range(Slots-1)] = 1'b1;
        end
        if (chance(1)) begin
          smp_active_request = !smp_active_request;
        end
      end
      drain($sformatf("error phase %0d", phase));
    end
    compare_memory();
    if (bus_err_captures < 10) begin
      fail($sformatf("only %0d errors captured", bus_err_captures));
    end
  endtask

  // the sample slot's priority and the ingest cap
  task automatic run_priority();
    // the ingest port alone stops at its cap while the sample slot holds a job
    set_knobs(100, 100, 0, 30);
    smp_active_request = 1'b1;
    repeat (3) @(negedge clk);
    r_hold = 1'b1;
    for (int unsigned i = 0; i < 12; i++) begin
      push_read(RdPortIngest, make_cmd(ReadBase, i % 16, i % 4, i % 8));
    end
    repeat (100) @(negedge clk);
    if (rd_port_arb[RdPortIngest] != int'(IngestLimit)) begin
      fail($sformatf(
           "%0d ingest bursts outstanding, expected the cap of %0d",
           rd_port_arb[RdPortIngest],
           IngestLimit
           ));
    end

    // the other ports still reach the read limit
    for (int unsigned i = 0; i < 36; i++) begin
      push_read((i % 3 == 0) ? RdPortDesc : (i % 3 == 1) ? RdPortCache : RdPortReadback, make_cmd(
                ReadBase, i % 16, i % 8, i % 4));
    end
    repeat (200) @(negedge clk);
    if (rd_arb_model != int'(CFG.rd_outstanding) || rd_port_arb[RdPortIngest] != int'(IngestLimit))
    begin
      fail($sformatf(
           "%0d reads and %0d ingest reads outstanding at the limit",
           rd_arb_model,
           rd_port_arb[RdPortIngest]
           ));
    end
    r_hold = 1'b0;
    drain("ingest cap");

    // without the sample slot the ingest port goes past four
    smp_active_request = 1'b0;
    r_hold = 1'b1;
    for (int unsigned i = 0; i < 10; i++) begin
      push_read(RdPortIngest, make_cmd(ReadBase, i % 16, 1, i % 8));
    end
    repeat (100) @(negedge clk);
    if (rd_port_arb[RdPortIngest] != 10) begin
      fail($sformatf(
           "%0d ingest bursts outstanding without the sample slot, expected 10",
           rd_port_arb[RdPortIngest]
           ));
    end

    // over the cap when the sample slot starts, so no new ingest burst until it drops below
    smp_active_request = 1'b1;
    repeat (3) @(negedge clk);
    for (int unsigned i = 0; i < 6; i++) begin
      push_read(RdPortIngest, make_cmd(ReadBase, i % 16, 1, i % 8));
    end
    repeat (100) @(negedge clk);
    if (rd_port_arb[RdPortIngest] != 10) begin
      fail($sformatf(
           "%0d ingest bursts outstanding, the cap let new ones through", rd_port_arb[RdPortIngest]
           ));
    end
    r_hold = 1'b0;
    drain("ingest over the cap");

    // every port requests while the bus is slow, and the sample ports go first
    set_knobs(100, 25, 10, 50);
    for (int unsigned i = 0; i < 50; i++) begin
      for (int unsigned p = 0; p < RdPorts; p++) begin
        random_read(p, 4, 0);
      end
      for (int unsigned p = 0; p < WrPorts; p++) begin
        random_write(p, 3, 0);
      end
    end
    drain("sample slot first");

    // priority switched on and off under random traffic
    for (int unsigned phase = 0; phase < 4; phase++) begin
      int unsigned bursts;
      randomize_knobs();
      bursts = 0;
      while (bursts < 300) begin
        @(negedge clk);
        if (chance(50)) begin
          if (chance(50)) begin
            random_read($urandom_range(RdPorts - 1), 8, 0);
          end else begin
            random_write($urandom_range(WrPorts - 1), 8, 0);
          end
          bursts++;
        end
        if (chance(2)) begin
          smp_active_request = !smp_active_request;
        end
      end
      drain($sformatf("priority phase %0d", phase));
    end
    smp_active_request = 1'b0;
    compare_memory();
    if (priority_checks == 0 || cap_checks == 0) begin
      fail($sformatf("priority met %0d times and the cap %0d times", priority_checks, cap_checks));
    end
  endtask

  // error capture and idle of each slot
  task automatic run_slices();
    int unsigned streams;

    // a client that presents a request every cycle gets one taken every cycle
    streams = 24;
    set_knobs(100, 100, 0, 0);
    drain("start");
    for (int unsigned port = 0; port < RdPorts; port++) begin
      clear_accepts();
      for (int unsigned i = 0; i < streams; i++) begin
        push_read(port, make_cmd(ReadBase, i % 16, 0, i % 4));
      end
      drain($sformatf("read stream on port %0d", port));
      expect_stream($sformatf("read port %0d", port), rd_accept_cycles[port], streams, 0);
    end
    for (int unsigned port = 0; port < WrPorts; port++) begin
      clear_accepts();
      for (int unsigned i = 0; i < streams; i++) begin
        push_write(port, make_cmd(WriteBase + RegionBytes * port, i % 16, 0, i % 4));
      end
      drain($sformatf("write stream on port %0d", port));
      expect_stream($sformatf("write port %0d", port), wr_accept_cycles[port], streams, 0);
      // the first beats fill the slice while their address passes the arbiter and the write
      // data order, so the data stream is checked from its third beat
      expect_stream($sformatf("write data port %0d", port), wd_accept_cycles[port], streams, 2);
    end

    // a stalled bus fills every slice, and ready stays low until a slice entry leaves
    set_knobs(100, 0, 0, 0);
    for (int unsigned i = 0; i < 24; i++) begin
      push_read(i % RdPorts, make_cmd(ReadBase, i % 16, i % 4, i % 8));
    end
    for (int unsigned i = 0; i < 18; i++) begin
      push_write(i % WrPorts, make_cmd(WriteBase + RegionBytes * (i % WrPorts), i % 16, i % 3, i % 4
                 ));
    end
    repeat (60) @(negedge clk);
    for (int unsigned p = 0; p < RdPorts; p++) begin
      if (rd_slice_count[p] != 2 || rd_req_ready[p] !== 1'b0 || rd_req_valid[p] !== 1'b1) begin
        fail($sformatf(
             "read port %0d: slice holds %0d with ready %b under a stalled bus",
             p,
             rd_slice_count[p],
             rd_req_ready[p]
             ));
      end
    end
    for (int unsigned p = 0; p < WrPorts; p++) begin
      if (wr_slice_count[p] != 2 || wr_req_ready[p] !== 1'b0 || wr_req_valid[p] !== 1'b1) begin
        fail($sformatf(
             "write port %0d: slice holds %0d with ready %b under a stalled bus",
             p,
             wr_slice_count[p],
             wr_req_ready[p]
             ));
      end
    end
    if (wd_slice_count[WrPortBuild] != 2 || wr_dat_ready[WrPortBuild] !== 1'b0) begin
      fail($sformatf(
           "write data port %0d: slice holds %0d with ready %b under a stalled bus",
           WrPortBuild,
           wd_slice_count[WrPortBuild],
           wr_dat_ready[WrPortBuild]
           ));
    end
    set_knobs(100, 100, 0, 0);
    drain("stalled bus");

    // a discard while requests wait in the ingest slice behind the cap: the slot stays busy
    // until they have gone out and returned
    smp_active_request = 1'b1;
    repeat (3) @(negedge clk);
    r_hold = 1'b1;
    for (int unsigned i = 0; i < IngestLimit + 6; i++) begin
      push_read(RdPortIngest, make_cmd(ReadBase, i % 16, 1, i % 8));
    end
    repeat (40) @(negedge clk);
    discard_reads(RdPortIngest);
    if (rd_port_arb[RdPortIngest] != int'(IngestLimit) || rd_slice_count[RdPortIngest] != 2) begin
      fail($sformatf(
           "ingest port: %0d bursts out and %0d in the slice at the cap",
           rd_port_arb[RdPortIngest],
           rd_slice_count[RdPortIngest]
           ));
    end
    repeat (20) @(negedge clk);
    if (slot_idle[SlotBld] !== 1'b0 || idle !== 1'b0 || rd_pending !== 1'b1) begin
      fail($sformatf(
           "idle %b, build slot idle %b, rd_pending %b with requests waiting in the ingest slice",
           idle,
           slot_idle[SlotBld],
           rd_pending
           ));
    end
    err_clear_request[SlotBld] = 1'b1;
    repeat (20) @(negedge clk);
    if (rd_slice_count[RdPortIngest] != 2 || slot_idle[SlotBld] !== 1'b0) begin
      fail("the slot's clear emptied the ingest slice or raised the slot's idle");
    end
    r_hold = 1'b0;
    drain("discard behind the cap");
    if (rd_slice_count[RdPortIngest] != 0 || slot_idle[SlotBld] !== 1'b1) begin
      fail($sformatf(
           "ingest slice holds %0d and build slot idle %b after the drain",
           rd_slice_count[RdPortIngest],
           slot_idle[SlotBld]
           ));
    end
    smp_active_request = 1'b0;

    // random traffic for the slice checks
    for (int unsigned phase = 0; phase < 3; phase++) begin
      randomize_knobs();
      for (int unsigned i = 0; i < 120; i++) begin
        random_read($urandom_range(RdPorts - 1), 4, 0);
        random_write($urandom_range(WrPorts - 1), 4, 0);
      end
      drain($sformatf("slice phase %0d", phase));
    end
    compare_memory();
    if (slice_full_checks == 0) begin
      fail("no slice was ever full");
    end
  endtask

  task automatic run_slots();
    cmd_t bld_cmd;
    cmd_t smp_cmd;
    cmd_t cmd;

    set_knobs(100, 100, 3, 50);
    clear_errors();

    // an error of each slot lands in its own capture
    bld_cmd = '{page_addr(ReadBase, int'(PageSlvErr), 4), LenBits'(2), 1};
    push_read(RdPortIngest, bld_cmd);
    drain("build read error");
    expect_bus_err(3'(ClientIngest), SlvErr, bld_cmd.addr);
    if (bus_err[SlotSmp].valid !== 1'b0) begin
      fail($sformatf("ingest error captured by the sample slot: %p", bus_err[SlotSmp]));
    end
    smp_cmd = '{page_addr(WriteBase + 2 * RegionBytes, int'(PageDecErr), 0), LenBits'(1), 2};
    push_write(WrPortOut, smp_cmd);
    drain("sample write error");
    expect_bus_err(3'(ClientOut), DecErr, smp_cmd.addr);
    expect_bus_err(3'(ClientIngest), SlvErr, bld_cmd.addr);

    // the clear of one slot leaves the other's capture
    clear_slot(SlotSmp);
    expect_bus_err(3'(ClientIngest), SlvErr, bld_cmd.addr);
    cmd = '{page_addr(ReadBase, int'(PageMidDecErr), 0), LenBits'(15), 3};
    push_read(RdPortReadback, cmd);
    drain("readback error");
    expect_bus_err(3'(ClientReadback), DecErr, cmd.addr);
    clear_slot(SlotBld);
    expect_bus_err(3'(ClientReadback), DecErr, cmd.addr);
    bld_cmd = '{page_addr(WriteBase, int'(PageSlvErr), 8), LenBits'(3), 0};
    push_write(WrPortBuild, bld_cmd);
    drain("build write error");
    expect_bus_err(3'(ClientBuild), SlvErr, bld_cmd.addr);
    expect_bus_err(3'(ClientReadback), DecErr, cmd.addr);

    // errors of both slots in flight together, each slot keeps its own first
    clear_errors();
    set_knobs(100, 100, 20, 80);
    bld_cmd = '{page_addr(ReadBase, int'(PageMidSlvErr), 0), LenBits'(7), 2};
    smp_cmd = '{page_addr(ReadBase, int'(PageDecErr), 16), LenBits'(5), 7};
    push_read(RdPortIngest, bld_cmd);
    push_read(RdPortCache, smp_cmd);
    push_write(WrPortCache, '{page_addr(WriteBase + RegionBytes, 9, 0), LenBits'(4), 1});
    drain("errors of both slots");
    expect_bus_err(3'(ClientIngest), SlvErr, bld_cmd.addr);
    expect_bus_err(3'(ClientCacheFill), DecErr, smp_cmd.addr);

    // client 0 in neither
    clear_errors();
    push_read(RdPortDesc, '{page_addr(ReadBase, int'(PageDecErr), 0), LenBits'(0), 0});
    drain("descriptor error");
    expect_no_bus_err("descriptor error");

    // idle of each slot
    set_knobs(100, 100, 0, 0);
    r_hold = 1'b1;
    push_read(RdPortIngest, make_cmd(ReadBase, 3, 2, 0));
    repeat (20) @(negedge clk);
    if (slot_idle !== 2'b10 || idle !== 1'b0) begin
      fail($sformatf("idle %b/%b with an ingest read outstanding", idle, slot_idle));
    end
    push_read(RdPortReadback, make_cmd(ReadBase, 4, 2, 0));
    repeat (20) @(negedge clk);
    if (slot_idle !== 2'b00) begin
      fail($sformatf("slot idle %b with reads of both slots outstanding", slot_idle));
    end
    r_hold = 1'b0;
    drain("reads of both slots");
    b_hold = 1'b1;
    push_write(WrPortCache, make_cmd(WriteBase + RegionBytes, 5, 3, 0));
    repeat (30) @(negedge clk);
    if (slot_idle !== 2'b01) begin
      fail($sformatf("slot idle %b with a write-back outstanding", slot_idle));
    end
    b_hold = 1'b0;
    drain("write-back");
    r_hold = 1'b1;
    push_read(RdPortDesc, make_cmd(ReadBase, 6, 0, 0));
    repeat (20) @(negedge clk);
    if (slot_idle !== 2'b11 || idle !== 1'b0) begin
      fail($sformatf("idle %b/%b with a descriptor read outstanding", idle, slot_idle));
    end
    r_hold = 1'b0;
    drain("descriptor read");

    // random traffic with errors and clears of either slot
    for (int unsigned phase = 0; phase < 4; phase++) begin
      int unsigned bursts;
      randomize_knobs();
      bursts = 0;
      while (bursts < 250) begin
        @(negedge clk);
        if (chance(50)) begin
          if (chance(50)) begin
            random_read($urandom_range(RdPorts - 1), 4, 20);
          end else begin
            random_write($urandom_range(WrPorts - 1), 4, 20);
          end
          bursts++;
        end
        if (chance(3)) begin
          err_clear_request[$urandom_range(Slots-1)] = 1'b1;
        end
        if (chance(1)) begin
          smp_active_request = !smp_active_request;
        end
      end
      drain($sformatf("slot phase %0d", phase));
    end
    compare_memory();
    if (slot_idle_checks[SlotBld] == 0 || slot_idle_checks[SlotSmp] == 0) begin
      fail("the idle of a slot was never checked with bursts outstanding");
    end
  endtask

  initial begin
    rst_n = 1'b0;
    r_hold = 1'b0;
    b_hold = 1'b0;
    smp_active_request = 1'b0;
    set_knobs(100, 100, 0, 0);
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "basic";
    end
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    case (test_name)
      "basic": run_basic();
      "random": run_random();
      "errors": run_errors();
      "priority": run_priority();
      "slots": run_slots();
      "slices": run_slices();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    for (int s = 0; s < Slots; s++) begin
      if (rd_beat_pulses[s] != r_slot_beats[s]) begin
        fail($sformatf(
             "slot %0d: %0d rd_beat pulses for %0d R beats", s, rd_beat_pulses[s], r_slot_beats[s]
             ));
      end
      if (wr_bytes_sum[s] != client_slot_bytes[s]) begin
        fail($sformatf(
             "slot %0d: wr_bytes sum %0d, clients %0d", s, wr_bytes_sum[s], client_slot_bytes[s]));
      end
    end
    if (wr_bytes_sum[SlotBld] + wr_bytes_sum[SlotSmp] != w_handshake_bytes
        || w_handshake_bytes != client_bytes) begin
      fail($sformatf(
           "wr_bytes sum %0d, bus %0d, clients %0d",
           wr_bytes_sum[SlotBld] + wr_bytes_sum[SlotSmp],
           w_handshake_bytes,
           client_bytes
           ));
    end
    if (rd_beats_checked == 0 || wr_rsps_checked == 0 || mem_beats_compared == 0) begin
      fail("nothing was checked");
    end
    if (idle_checks == 0) begin
      fail("idle never checked in a cycle that took a burst");
    end
    $display("%s: %0d read beats, %0d write responses, %0d memory beats compared", test_name,
             rd_beats_checked, wr_rsps_checked, mem_beats_compared);
    $display("errors seen: %0d read beats, %0d write responses, %0d captured, %0d clears",
             rd_err_beats, wr_err_rsps, bus_err_captures, err_clears);
    $display("peak outstanding: %0d reads, %0d writes, %0d interleaved beats",
             u_slave.rd_outstanding_max, u_slave.wr_outstanding_max, u_slave.r_interleaves);
    $display("clock gated in %0d of %0d cycles", gated_cycles, cycle);
    $display("priority held in %0d grants, ingest cap met in %0d cycles, peak %0d",
             priority_checks, cap_checks, ingest_peak);
    if (gated_cycles == 0) begin
      fail("the unit's clock was never gated");
    end
    if (errors == 0 && u_slave.errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
/* verilator coverage_on */
